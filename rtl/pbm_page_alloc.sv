// Page chains, page free list and flush sequencing

`include "pbm_assert.svh"

module pbm_page_alloc
  import pbm_pkg::*;
#(
    parameter int unsigned FLUSH_HOLD_CYCLES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input pbm_cfg_t cfg_i,
    input logic     clear_i,

    input  logic      page_req_valid_i,
    output logic      page_req_ready_o,
    input  page_req_t page_req_i,
    output logic      page_rsp_valid_o,
    output page_rsp_t page_rsp_o,

    input read_seq_t   read_retired_i,
    input unit_flags_t unit_idle_i,

    output page_count_t free_pages_o,
    output logic        pages_exhausted_o,

    input  logic         flush_start_i,
    input  queue_t       flush_queue_i,
    output flush_state_t flush_o,
    output logic         flush_detach_o,
    input  unit_flags_t  flush_quiet_i,
    output logic         flush_done_o,

    output logic idle_o
);

  localparam int unsigned PREFETCH_PAGES = 2;
  localparam int unsigned PREFETCH_COUNT_BITS = $clog2(PREFETCH_PAGES + 1);
  localparam page_count_t ALL_PAGES = page_count_t'(NUM_PAGES);

  // Pages wait here for the reads of their blocks. A release comes with at
  // most one request every other cycle, and the oldest read outstanding
  // retires within about 230 cycles of its CONSUME (the latency path with
  // its budgets, plus the read deadline and synthesized beats), so 128
  // entries cover every release made meanwhile. Past that, requests wait.
  localparam int unsigned RELEASE_ENTRIES = 128;
  localparam int unsigned RELEASE_COUNT_BITS = $clog2(RELEASE_ENTRIES + 1);

  typedef logic [PAGE_BLOCK_BITS:0] block_count_t;

  typedef struct packed {
    page_t       next;
    logic        poisoned;
    page_block_t first_bad;
  } page_link_t;

  // Blocks run from the head position up to, not including, the tail
  // position. A chain that is live holds at least one block.
  typedef struct packed {
    page_t        head_page;
    page_block_t  head_block;
    page_t        tail_page;
    block_count_t tail_block;
    page_count_t  pages;
  } chain_t;

  typedef struct packed {
    logic      valid;
    page_req_t req;
    read_seq_t reads;
  } lookup_stage_t;

  typedef struct packed {
    logic      valid;
    page_req_t req;
    read_seq_t reads;
    logic      live;
    chain_t    chain;
    logic      need_page;
    logic      allocated;
    page_t     new_page;
  } update_stage_t;

  typedef enum logic [2:0] {
    SPLICE_IDLE,
    SPLICE_DRAIN,
    SPLICE_READ,
    SPLICE_WRITE,
    SPLICE_SETTLE
  } splice_step_e;

  // Request pipeline
  logic                                    accept;
  lookup_stage_t                           lookup_q;
  update_stage_t                           update_q;
  logic                                    init_valid_q;
  queue_t                                  init_queue_q;
  page_t                                   init_page_q;
  logic                                    rsp_valid_q;
  queue_t                                  rsp_queue_q;
  page_rsp_t                               rsp_q;

  // Chain state
  logic          [         MAX_QUEUES-1:0] live_d;
  logic          [         MAX_QUEUES-1:0] live_q;
  chain_t                                  state_ram;
  logic                                    state_read;
  queue_t                                  state_read_queue;
  logic                                    state_write;
  logic                                    state_last_valid_q;
  queue_t                                  state_last_queue_q;
  chain_t                                  state_last_q;

  // Lookup stage
  chain_t                                  chain;
  logic                                    chain_live;
  logic                                    need_page;
  logic                                    below_limit;
  logic                                    page_source;
  logic                                    allocate;
  page_t                                   new_page;
  logic                                    lookup_link_read;
  page_t                                   lookup_link_page;
  page_count_t                             region_d;
  page_count_t                             region_q;

  // Update stage
  page_link_t                              link_word;
  block_count_t                            next_block;
  logic                                    drained;
  logic                                    page_done;
  logic                                    take_block;
  logic                                    release_page;
  logic                                    append_ok;
  logic                                    append_link;
  chain_t                                  chain_next;
  page_block_t                             poison_block;

  // Link RAM ports
  logic                                    link_read;
  page_t                                   link_read_page;
  page_link_t                              link_ram;
  logic                                    link_write;
  page_t                                   link_write_page;
  page_link_t                              link_write_data;
  logic                                    link_hit_q;
  page_link_t                              link_hit_word_q;

  // Free pages
  page_count_t                             never_used_d;
  page_count_t                             never_used_q;
  logic                                    fresh;
  page_t                                   free_head_d;
  page_t                                   free_head_q;
  page_count_t                             list_count_d;
  page_count_t                             list_count_q;
  page_count_t                             in_use_d;
  page_count_t                             in_use_q;
  logic                                    refill;
  logic                                    refill_pending_q;
  logic                                    prefetch_push;
  page_t                                   prefetch_push_page;
  logic                                    prefetch_ready;
  logic                                    prefetch_valid;
  page_t                                   prefetch_page;
  logic          [PREFETCH_COUNT_BITS-1:0] prefetch_count;
  logic                                    exhausted_q;
  page_count_t                             free_pages_q;
  page_count_t                             pages_taken;

  // Release queue
  logic                                    read_consume;
  read_seq_t                               read_issued_d;
  logic                                    read_window_full;
  logic                                    read_path_idle;
  logic                                    release_room;
  logic                                    release_valid;
  page_t                                   release_head_page;
  logic                                    release_reached;
  logic          [ RELEASE_COUNT_BITS-1:0] release_count;
  logic                                    link_write_busy;
  logic                                    recycle_ok;
  logic                                    recycle;
  logic                                    recycle_to_prefetch;
  logic                                    recycle_to_list;

  // Flush
  splice_step_e                            splice_d;
  splice_step_e                            splice_q;
  logic                                    splice_start;
  logic                                    splice_done;
  logic                                    splice_write;
  logic                                    flush_idle;
  logic                                    queue_busy;

  // Accept a request
  // Requests are taken at most every other cycle, which leaves each one two
  // link RAM cycles and keeps the chain RAM read-modify-write to one stage.
  // A request also waits for room in the release queue, counting the one
  // that the request in the update stage may take, and for the read window.
  assign page_req_ready_o = !lookup_q.valid && (splice_q == SPLICE_IDLE) && !splice_start
      && release_room && !read_window_full;
  assign accept = page_req_valid_i && page_req_ready_o;
  assign read_consume = accept && (page_req_i.op == PAGE_OP_CONSUME);

  assign state_read = accept || (splice_q == SPLICE_READ);
  assign state_read_queue = accept ? page_req_i.queue : flush_o.queue;

  // Look up the chain
  // The update of the request ahead writes the chain RAM in the cycle this
  // request reads it, so that chain comes from flops.
  assign chain = (state_last_valid_q && (state_last_queue_q == lookup_q.req.queue))
      ? state_last_q : state_ram;
  assign chain_live = live_q[lookup_q.req.queue];
  assign need_page = !chain_live || (chain.tail_block == cfg_i.mode_cfg.page_blocks);

  // Take the region at the clear
  // PAGE_LIMIT changes only through a clear, which also empties the list and
  // restarts the never-used count, so no page at or above the limit is ever
  // handed out.
  assign region_d = clear_i ? ((cfg_i.page_limit > ALL_PAGES) ? ALL_PAGES : cfg_i.page_limit)
      : region_q;

  // Pages on chains and pages waiting for reads are both taken
  assign pages_taken = in_use_q + page_count_t'(release_count);
  assign below_limit = pages_taken < region_q;
  assign fresh = never_used_q != region_q;
  assign page_source = fresh || prefetch_valid;
  assign allocate = lookup_q.valid && (lookup_q.req.op == PAGE_OP_APPEND) && need_page
      && below_limit && page_source;
  assign new_page = fresh ? page_t'(never_used_q) : prefetch_page;

  always_comb begin
    lookup_link_read = 1'b0;
    lookup_link_page = lookup_q.req.page;
    if (lookup_q.valid) begin
      case (lookup_q.req.op)
        PAGE_OP_APPEND: begin
          lookup_link_read = allocate && chain_live;
          lookup_link_page = chain.tail_page;
        end
        PAGE_OP_CONSUME, PAGE_OP_CLAIM: begin
          lookup_link_read = chain_live;
          lookup_link_page = chain.head_page;
        end
        default: begin
          lookup_link_read = 1'b1;
          lookup_link_page = lookup_q.req.page;
        end
      endcase
    end
  end

  // Complete the request
  // A link word read in the cycle it was written returns the old word, so the
  // written word is taken from flops instead.
  assign link_word = link_hit_q ? link_hit_word_q : link_ram;

  assign take_block = (update_q.req.op == PAGE_OP_CONSUME) || (update_q.req.op == PAGE_OP_CLAIM);
  assign next_block = {1'b0, update_q.chain.head_block} + 1'b1;
  assign drained = (update_q.chain.head_page == update_q.chain.tail_page)
      && (next_block == update_q.chain.tail_block);
  assign page_done = next_block == cfg_i.mode_cfg.page_blocks;
  assign append_ok = !update_q.need_page || update_q.allocated;
  assign append_link = update_q.allocated && update_q.live;
  assign poison_block = (link_word.poisoned && (link_word.first_bad < update_q.req.block))
      ? link_word.first_bad : update_q.req.block;

  always_comb begin
    release_page = 1'b0;
    chain_next   = update_q.chain;
    state_write  = 1'b0;
    if (update_q.valid) begin
      case (update_q.req.op)
        PAGE_OP_APPEND: begin
          state_write = append_ok;
          if (!update_q.live) begin
            chain_next.head_page  = update_q.new_page;
            chain_next.head_block = '0;
            chain_next.tail_page  = update_q.new_page;
            chain_next.tail_block = block_count_t'(1);
            chain_next.pages      = page_count_t'(1);
          end else if (update_q.need_page) begin
            chain_next.tail_page  = update_q.new_page;
            chain_next.tail_block = block_count_t'(1);
            chain_next.pages      = update_q.chain.pages + 1'b1;
          end else begin
            chain_next.tail_block = update_q.chain.tail_block + 1'b1;
          end
        end
        PAGE_OP_CONSUME, PAGE_OP_CLAIM: begin
          release_page = update_q.live && (drained || page_done);
          state_write  = update_q.live && !drained;
          if (page_done) begin
            chain_next.head_page  = link_word.next;
            chain_next.head_block = '0;
            chain_next.pages      = update_q.chain.pages - 1'b1;
          end else begin
            chain_next.head_block = next_block[PAGE_BLOCK_BITS-1:0];
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Answer the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_queue_q <= '0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= update_q.valid && (update_q.req.op != PAGE_OP_POISON) && !clear_i;
      if (update_q.valid) begin
        rsp_queue_q <= update_q.req.queue;
        rsp_q.op    <= update_q.req.op;
        rsp_q.poison <= 1'b0;
        if (update_q.req.op == PAGE_OP_APPEND) begin
          rsp_q.ok    <= append_ok;
          rsp_q.page  <= update_q.need_page ? update_q.new_page : update_q.chain.tail_page;
          rsp_q.block <= update_q.need_page
              ? '0 : update_q.chain.tail_block[PAGE_BLOCK_BITS-1:0];
        end else begin
          rsp_q.ok <= update_q.live;
          rsp_q.page <= update_q.chain.head_page;
          rsp_q.block <= update_q.chain.head_block;
          rsp_q.poison <= update_q.live && link_word.poisoned
              && (update_q.chain.head_block >= link_word.first_bad);
        end
      end
    end
  end

  assign page_rsp_valid_o = rsp_valid_q;
  assign page_rsp_o = rsp_q;

  // Write the chain
  always_comb begin
    live_d = live_q;
    if (update_q.valid && (update_q.req.op == PAGE_OP_APPEND) && append_ok) begin
      live_d[update_q.req.queue] = 1'b1;
    end
    if (update_q.valid && take_block && drained) begin
      live_d[update_q.req.queue] = 1'b0;
    end
    if (splice_write) begin
      live_d[flush_o.queue] = 1'b0;
    end
    if (clear_i) begin
      live_d = '0;
    end
  end

  pbm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH($bits(chain_t))
  ) u_chain_ram (
      .clk_i       (clk_i),
      .write_en_i  (state_write),
      .write_addr_i(update_q.req.queue),
      .write_data_i(chain_next),
      .read_en_i   (state_read),
      .read_addr_i (state_read_queue),
      .read_data_o (state_ram)
  );

  // Hold released pages until their reads retire
  assign read_path_idle = unit_idle_i.tail_writer && unit_idle_i.head_egress
      && unit_idle_i.mem_port && !lookup_q.valid && !update_q.valid && !rsp_valid_q;

  pbm_page_release #(
      .ENTRIES(RELEASE_ENTRIES)
  ) u_release (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .consume_i       (read_consume),
      .reads_issued_o  (read_issued_d),
      .window_full_o   (read_window_full),
      .read_retired_i  (read_retired_i),
      .read_path_idle_i(read_path_idle),
      .pending_i       (update_q.valid && take_block),
      .room_o          (release_room),
      .push_i          (release_page),
      .push_page_i     (update_q.chain.head_page),
      .push_tag_i      (update_q.reads),
      .head_valid_o    (release_valid),
      .head_page_o     (release_head_page),
      .head_reached_o  (release_reached),
      .pop_i           (recycle),
      .count_o         (release_count)
  );

  // Return waiting pages to the free list
  // A page whose reads are done goes to the prefetch while it has room, and
  // otherwise onto the list in a cycle with the link RAM write port free.
  // Neither touches the list head that a refill or the splice is using.
  assign link_write_busy = (update_q.valid && (update_q.req.op == PAGE_OP_APPEND) && append_link)
      || (update_q.valid && (update_q.req.op == PAGE_OP_POISON)) || init_valid_q;
  assign recycle_ok = release_valid && release_reached && (splice_q != SPLICE_READ)
      && (splice_q != SPLICE_WRITE) && !clear_i;
  assign recycle_to_prefetch = recycle_ok && prefetch_ready;
  assign recycle_to_list = recycle_ok && !prefetch_ready && !link_write_busy && !refill_pending_q;
  assign recycle = recycle_to_prefetch || recycle_to_list;

  // Refill the prefetch from the list
  // A refill pops the list head and reads its link to find the next one. It
  // takes a cycle in which no request reads the link RAM, no waiting page is
  // returned and no refill is pending, so the list head it reads is always in
  // flops.
  assign refill = (list_count_q != '0) && prefetch_ready && !lookup_link_read && !recycle
      && !refill_pending_q && (splice_q != SPLICE_READ) && (splice_q != SPLICE_WRITE) && !clear_i;
  assign prefetch_push = (refill || recycle_to_prefetch) && !clear_i;
  assign prefetch_push_page = recycle_to_prefetch ? release_head_page : free_head_q;

  pbm_fifo #(
      .T    (page_t),
      .DEPTH(PREFETCH_PAGES)
  ) u_prefetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(prefetch_push),
      .push_ready_o(prefetch_ready),
      .push_data_i (prefetch_push_page),
      .pop_valid_o (prefetch_valid),
      .pop_ready_i (allocate && !fresh && !clear_i),
      .pop_data_o  (prefetch_page),
      .count_o     (prefetch_count)
  );

  // Drive the link RAM
  // Request lookups and refills share the read port. Writes come from the
  // update stage, from the clear of a newly allocated page's word one cycle
  // later, which removes any poison left from its last use, from the
  // splice, which runs only with the request pipeline empty, and from a
  // waiting page returned to the list.
  assign link_read = lookup_link_read || refill;
  assign link_read_page = lookup_link_read ? lookup_link_page : free_head_q;

  always_comb begin
    link_write = 1'b0;
    link_write_page = update_q.chain.tail_page;
    link_write_data = '0;
    if (update_q.valid && (update_q.req.op == PAGE_OP_APPEND) && append_link) begin
      link_write = 1'b1;
      link_write_page = update_q.chain.tail_page;
      link_write_data = '{
          next: update_q.new_page,
          poisoned: link_word.poisoned,
          first_bad: link_word.first_bad
      };
    end else if (update_q.valid && (update_q.req.op == PAGE_OP_POISON)) begin
      link_write = 1'b1;
      link_write_page = update_q.req.page;
      link_write_data = '{next: link_word.next, poisoned: 1'b1, first_bad: poison_block};
    end else if (init_valid_q) begin
      link_write = 1'b1;
      link_write_page = init_page_q;
      link_write_data = '0;
    end else if (splice_write && live_q[flush_o.queue]) begin
      link_write = 1'b1;
      link_write_page = state_ram.tail_page;
      link_write_data = '{next: free_head_q, poisoned: 1'b0, first_bad: '0};
    end else if (recycle_to_list) begin
      link_write = 1'b1;
      link_write_page = release_head_page;
      link_write_data = '{next: free_head_q, poisoned: 1'b0, first_bad: '0};
    end
  end

  pbm_ram_1r1w #(
      .DEPTH(NUM_PAGES),
      .WIDTH($bits(page_link_t))
  ) u_link_ram (
      .clk_i       (clk_i),
      .write_en_i  (link_write),
      .write_addr_i(link_write_page),
      .write_data_i(link_write_data),
      .read_en_i   (link_read),
      .read_addr_i (link_read_page),
      .read_data_o (link_ram)
  );

  // Count pages
  always_comb begin
    never_used_d = never_used_q;
    free_head_d = refill_pending_q ? link_word.next : free_head_q;
    list_count_d = list_count_q;
    in_use_d = in_use_q;
    if (allocate) begin
      in_use_d = in_use_d + 1'b1;
      if (fresh) begin
        never_used_d = never_used_q + 1'b1;
      end
    end
    if (release_page) begin
      in_use_d = in_use_d - 1'b1;
    end
    if (recycle_to_list) begin
      free_head_d  = release_head_page;
      list_count_d = list_count_d + 1'b1;
    end
    if (refill) begin
      list_count_d = list_count_d - 1'b1;
    end
    if (splice_write && live_q[flush_o.queue]) begin
      free_head_d  = state_ram.head_page;
      list_count_d = list_count_d + state_ram.pages;
      in_use_d     = in_use_d - state_ram.pages;
    end
    if (clear_i) begin
      never_used_d = '0;
      list_count_d = '0;
      in_use_d     = '0;
    end
  end

  // Splice a flushed chain
  // The splice waits for the request pipeline to drain, reads the chain,
  // links its tail to the list head with one write, and holds requests off
  // until the prefetch has been refilled from the longer list.
  assign splice_start = flush_detach_o;
  assign splice_write = splice_q == SPLICE_WRITE;
  assign splice_done = (splice_q == SPLICE_SETTLE) && (!prefetch_ready || (list_count_q == '0))
      && !refill_pending_q;

  always_comb begin
    splice_d = splice_q;
    case (splice_q)
      SPLICE_IDLE: begin
        if (splice_start) begin
          splice_d = SPLICE_DRAIN;
        end
      end
      SPLICE_DRAIN: begin
        if (!lookup_q.valid && !update_q.valid && !init_valid_q) begin
          splice_d = SPLICE_READ;
        end
      end
      SPLICE_READ: begin
        splice_d = SPLICE_WRITE;
      end
      SPLICE_WRITE: begin
        splice_d = SPLICE_SETTLE;
      end
      SPLICE_SETTLE: begin
        if (splice_done) begin
          splice_d = SPLICE_IDLE;
        end
      end
      default: begin
        splice_d = SPLICE_IDLE;
      end
    endcase
    if (clear_i) begin
      splice_d = SPLICE_IDLE;
    end
  end

  assign queue_busy = (lookup_q.valid && (lookup_q.req.queue == flush_o.queue))
      || (update_q.valid && (update_q.req.queue == flush_o.queue))
      || (init_valid_q && (init_queue_q == flush_o.queue))
      || (rsp_valid_q && (rsp_queue_q == flush_o.queue))
      || (accept && (page_req_i.queue == flush_o.queue));

  pbm_flush_seq #(
      .HOLD_CYCLES(FLUSH_HOLD_CYCLES)
  ) u_flush_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (flush_start_i),
      .queue_i      (flush_queue_i),
      .flush_o      (flush_o),
      .quiet_i      (flush_quiet_i),
      .queue_busy_i (queue_busy),
      .detach_o     (flush_detach_o),
      .splice_done_i(splice_done),
      .done_o       (flush_done_o),
      .idle_o       (flush_idle)
  );

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q           <= '0;
      update_q           <= '0;
      init_valid_q       <= 1'b0;
      init_queue_q       <= '0;
      init_page_q        <= '0;
      live_q             <= '0;
      state_last_valid_q <= 1'b0;
      state_last_queue_q <= '0;
      state_last_q       <= '0;
      link_hit_q         <= 1'b0;
      link_hit_word_q    <= '0;
      never_used_q       <= '0;
      free_head_q        <= '0;
      list_count_q       <= '0;
      in_use_q           <= '0;
      refill_pending_q   <= 1'b0;
      splice_q           <= SPLICE_IDLE;
      exhausted_q        <= 1'b0;
      free_pages_q       <= ALL_PAGES;
      region_q           <= ALL_PAGES;
    end else begin
      // Advance the request pipeline
      lookup_q.valid <= accept && !clear_i;
      if (accept) begin
        lookup_q.req   <= page_req_i;
        lookup_q.reads <= read_issued_d;
      end
      update_q.valid <= lookup_q.valid && !clear_i;
      if (lookup_q.valid) begin
        update_q.req       <= lookup_q.req;
        update_q.reads     <= lookup_q.reads;
        update_q.live      <= chain_live;
        update_q.chain     <= chain;
        update_q.need_page <= need_page;
        update_q.allocated <= allocate;
        update_q.new_page  <= new_page;
      end
      init_valid_q <= update_q.valid && update_q.allocated && !clear_i;
      if (update_q.valid) begin
        init_queue_q <= update_q.req.queue;
        init_page_q  <= update_q.new_page;
      end

      // Keep the last chain write for the next lookup
      live_q             <= live_d;
      state_last_valid_q <= state_write;
      if (state_write) begin
        state_last_queue_q <= update_q.req.queue;
        state_last_q       <= chain_next;
      end

      // Keep a link write that a read of the same page missed
      link_hit_q <= link_read && link_write && (link_read_page == link_write_page);
      if (link_write) begin
        link_hit_word_q <= link_write_data;
      end

      never_used_q     <= never_used_d;
      free_head_q      <= free_head_d;
      list_count_q     <= list_count_d;
      in_use_q         <= in_use_d;
      refill_pending_q <= refill;
      splice_q         <= splice_d;
      region_q         <= region_d;
      exhausted_q      <= pages_taken >= region_q;
      free_pages_q     <= region_q - pages_taken;
    end
  end

  assign free_pages_o = free_pages_q;
  assign pages_exhausted_o = exhausted_q;

  // Report idle
  // A page in use or waiting for release holds cells or reads in DRAM, so
  // the block is not idle while one is out.
  assign idle_o = !lookup_q.valid && !update_q.valid && !init_valid_q && !rsp_valid_q
      && !refill_pending_q && !release_valid && (splice_q == SPLICE_IDLE) && flush_idle
      && (in_use_q == '0) && (release_count == '0);

  // Unused configuration and idle flags
  pbm_cfg_t unused_cfg;
  unit_flags_t unused_idle;

  assign unused_cfg  = cfg_i;
  assign unused_idle = unit_idle_i;

  // Assertions
  `PBM_ASSERT_KNOWN(req_valid_known_a, page_req_valid_i)
  `PBM_ASSERT_KNOWN(req_known_a, page_req_valid_i ? page_req_i : '0)
  `PBM_ASSERT_KNOWN(rsp_known_a, page_rsp_valid_o ? page_rsp_o : '0)
  `PBM_ASSERT_STABLE(req_stable_a, page_req_valid_i, page_req_ready_o, page_req_i)
`ifndef SYNTHESIS
  // Decoded update stage
  logic update_append;
  logic update_consume;
  logic update_poison;
  logic update_writes_link;
  logic limit_reached_q;
  int unsigned pages_free;
  logic tail_past_page;

  assign update_append = update_q.valid && (update_q.req.op == PAGE_OP_APPEND);
  assign update_consume = update_q.valid && take_block;
  assign update_poison = update_q.valid && (update_q.req.op == PAGE_OP_POISON);
  assign update_writes_link = (update_append && append_link) || update_poison;
  assign tail_past_page = 32'(update_q.chain.tail_block) > 32'(cfg_i.mode_cfg.page_blocks);
  assign pages_free = 32'(region_q - never_used_q) + 32'(list_count_q) + 32'(prefetch_count);

  always_ff @(posedge clk_i) begin
    limit_reached_q <= pages_taken >= region_q;
  end

  // Page ownership
  pbm_page_alloc_checker u_checker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .alloc_valid_i     (allocate),
      .alloc_page_i      (new_page),
      .alloc_queue_i     (lookup_q.req.queue),
      .update_queue_i    (update_q.req.queue),
      .update_head_page_i(update_q.chain.head_page),
      .update_tail_page_i(update_q.chain.tail_page),
      .release_valid_i   (release_page),
      .consume_valid_i   (update_consume && update_q.live),
      .append_valid_i    (update_append && !update_q.need_page),
      .poison_valid_i    (update_poison),
      .poison_page_i     (update_q.req.page),
      .splice_valid_i    (splice_write),
      .splice_queue_i    (flush_o.queue),
      .splice_live_i     (live_q[flush_o.queue]),
      .splice_pages_i    (state_ram.pages),
      .splice_head_page_i(state_ram.head_page),
      .splice_tail_page_i(state_ram.tail_page),
      .recycle_valid_i   (recycle),
      .recycle_page_i    (release_head_page)
  );

  `PBM_ASSERT_NEVER(recycle_link_clash_a,
                    recycle_to_list && (update_writes_link || init_valid_q || splice_write))
  `PBM_ASSERT_NEVER(recycle_refill_clash_a, recycle && refill)

  `PBM_ASSERT_NEVER(consume_empty_a, update_consume && !update_q.live)
  `PBM_ASSERT_NEVER(append_refused_a,
                    update_append && update_q.need_page && !update_q.allocated && !limit_reached_q)
  `PBM_ASSERT_NEVER(poison_block_range_a,
                    update_poison && (32'(update_q.req.block) >= 32'(cfg_i.mode_cfg.page_blocks)))
  `PBM_ASSERT_NEVER(link_read_clash_a, lookup_link_read && refill)
  `PBM_ASSERT_NEVER(list_head_pending_a, refill_pending_q && (recycle_to_list || splice_write))
  `PBM_ASSERT_NEVER(link_word_clash_a,
                    refill_pending_q && update_q.valid && (!update_append || append_link))
  `PBM_ASSERT_NEVER(link_write_clash_a, init_valid_q && update_writes_link)
  `PBM_ASSERT_NEVER(splice_write_clash_a, splice_write && (update_q.valid || init_valid_q))
  `PBM_ASSERT_NEVER(request_during_splice_a, accept && (splice_q != SPLICE_IDLE))
  `PBM_ASSERT(in_use_range_a, in_use_q <= ALL_PAGES)
  `PBM_ASSERT(pages_conserved_a, 32'(in_use_q) + 32'(release_count) + pages_free == 32'(region_q))
  `PBM_ASSERT(region_range_a, region_q <= ALL_PAGES)
  `PBM_ASSERT_NEVER(page_outside_region_a, allocate && (32'(new_page) >= 32'(region_q)))
  `PBM_ASSERT_NEVER(tail_block_range_a, update_q.valid && update_q.live && tail_past_page)
`endif

endmodule
