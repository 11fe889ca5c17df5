// Page chain request pipeline

`include "pbm_assert.svh"

module pbm_page_chains
  import pbm_pkg::*;
  import pbm_page_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input block_count_t page_blocks_i,
    input logic         clear_i,

    input  logic      page_req_valid_i,
    output logic      page_req_ready_o,
    input  page_req_t page_req_i,
    output logic      page_rsp_valid_o,
    output page_rsp_t page_rsp_o,

    input  logic      splice_busy_i,
    input  logic      release_room_i,
    input  logic      window_full_i,
    output logic      accept_o,
    output logic      consume_o,
    input  read_seq_t read_issued_i,

    input  queue_t      flush_queue_i,
    input  logic        splice_read_i,
    input  logic        splice_write_i,
    output page_t       flush_head_page_o,
    output page_t       flush_tail_page_o,
    output page_count_t flush_pages_o,
    output logic        flush_live_o,
    output logic        queue_busy_o,

    input  logic  limit_reached_i,
    input  logic  page_available_i,
    output logic  allocate_o,
    input  page_t new_page_i,

    output logic       lookup_link_read_o,
    output page_t      lookup_link_page_o,
    input  page_link_t link_word_i,
    output logic       update_link_write_o,
    output page_t      update_link_page_o,
    output page_link_t update_link_data_o,
    output logic       init_valid_o,
    output page_t      init_page_o,

    output logic      release_o,
    output page_t     release_page_o,
    output read_seq_t release_tag_o,
    output logic      take_pending_o,

    output logic lookup_valid_o,
    output logic update_valid_o,

    input logic  refill_pending_i,
    input logic  recycle_i,
    input page_t recycle_page_i
);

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

  // The chain RAM also keeps whether the tail page is full, so the page take
  // does not wait for a compare with the configured page size.
  typedef struct packed {
    chain_t chain;
    logic   tail_full;
  } chain_word_t;

  // Request pipeline
  logic                           accept;
  lookup_stage_t                  lookup_q;
  update_stage_t                  update_q;
  logic                           init_valid_q;
  queue_t                         init_queue_q;
  page_t                          init_page_q;
  logic                           rsp_valid_q;
  queue_t                         rsp_queue_q;
  page_rsp_t                      rsp_q;

  // Chain state
  logic          [MAX_QUEUES-1:0] live_d;
  logic          [MAX_QUEUES-1:0] live_q;
  chain_word_t                    state_word_ram;
  logic                           state_read;
  queue_t                         state_read_queue;
  logic                           state_write;
  logic                           state_last_valid_q;
  queue_t                         state_last_queue_q;
  chain_word_t                    state_last_q;
  chain_word_t                    chain_word;

  // Lookup stage
  chain_t                         chain;
  logic                           chain_live;
  logic                           need_page;
  logic                           allocate;

  // Update stage
  block_count_t                   next_block;
  logic                           drained;
  logic                           page_done;
  logic                           take_block;
  logic                           release_page;
  logic                           append_ok;
  logic                           append_link;
  chain_t                         chain_next;
  chain_word_t                    chain_next_word;
  page_block_t                    poison_block;

  // Accept a request
  // Requests are taken at most every other cycle, which leaves each one two
  // link RAM cycles and keeps the chain RAM read-modify-write to one stage.
  // A request also waits for room in the release queue, counting the one
  // that the request in the update stage may take, and for the read window.
  assign page_req_ready_o = !lookup_q.valid && !splice_busy_i && release_room_i && !window_full_i;
  assign accept = page_req_valid_i && page_req_ready_o;
  assign accept_o = accept;
  assign consume_o = accept && (page_req_i.op == PAGE_OP_CONSUME);

  assign state_read = accept || splice_read_i;
  assign state_read_queue = accept ? page_req_i.queue : flush_queue_i;

  // Look up the chain
  // The update of the request ahead writes the chain RAM in the cycle this
  // request reads it, so that chain comes from flops.
  assign chain_word = (state_last_valid_q && (state_last_queue_q == lookup_q.req.queue))
      ? state_last_q : state_word_ram;
  assign chain = chain_word.chain;
  assign chain_live = live_q[lookup_q.req.queue];
  assign need_page = !chain_live || chain_word.tail_full;

  // Take a page
  assign allocate = lookup_q.valid && (lookup_q.req.op == PAGE_OP_APPEND) && need_page
      && page_available_i;
  assign allocate_o = allocate;

  // Read the link of the chain end
  always_comb begin
    lookup_link_read_o = 1'b0;
    lookup_link_page_o = lookup_q.req.page;
    if (lookup_q.valid) begin
      case (lookup_q.req.op)
        PAGE_OP_APPEND: begin
          lookup_link_read_o = allocate && chain_live;
          lookup_link_page_o = chain.tail_page;
        end
        PAGE_OP_CONSUME, PAGE_OP_CLAIM: begin
          lookup_link_read_o = chain_live;
          lookup_link_page_o = chain.head_page;
        end
        default: begin
          lookup_link_read_o = 1'b1;
          lookup_link_page_o = lookup_q.req.page;
        end
      endcase
    end
  end

  // Complete the request
  assign take_block = (update_q.req.op == PAGE_OP_CONSUME) || (update_q.req.op == PAGE_OP_CLAIM);
  assign next_block = {1'b0, update_q.chain.head_block} + 1'b1;
  assign drained = (update_q.chain.head_page == update_q.chain.tail_page)
      && (next_block == update_q.chain.tail_block);
  assign page_done = next_block == page_blocks_i;
  assign append_ok = !update_q.need_page || update_q.allocated;
  assign append_link = update_q.allocated && update_q.live;
  assign poison_block = (link_word_i.poisoned && (link_word_i.first_bad < update_q.req.block))
      ? link_word_i.first_bad : update_q.req.block;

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
            chain_next.head_page  = link_word_i.next;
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

  assign release_o = release_page;
  assign release_page_o = update_q.chain.head_page;
  assign release_tag_o = update_q.reads;
  assign take_pending_o = update_q.valid && take_block;

  // Link a new page behind the tail, or poison a page from a block on
  always_comb begin
    update_link_write_o = 1'b0;
    update_link_page_o  = update_q.chain.tail_page;
    update_link_data_o  = '0;
    if (update_q.valid && (update_q.req.op == PAGE_OP_APPEND) && append_link) begin
      update_link_write_o = 1'b1;
      update_link_data_o = '{
          next: update_q.new_page,
          poisoned: link_word_i.poisoned,
          first_bad: link_word_i.first_bad
      };
    end else if (update_q.valid && (update_q.req.op == PAGE_OP_POISON)) begin
      update_link_write_o = 1'b1;
      update_link_page_o  = update_q.req.page;
      update_link_data_o  = '{next: link_word_i.next, poisoned: 1'b1, first_bad: poison_block};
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
        rsp_queue_q  <= update_q.req.queue;
        rsp_q.op     <= update_q.req.op;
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
          rsp_q.poison <= update_q.live && link_word_i.poisoned
              && (update_q.chain.head_block >= link_word_i.first_bad);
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
    if (splice_write_i) begin
      live_d[flush_queue_i] = 1'b0;
    end
    if (clear_i) begin
      live_d = '0;
    end
  end

  assign chain_next_word.chain = chain_next;
  assign chain_next_word.tail_full = chain_next.tail_block == page_blocks_i;

  pbm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH($bits(chain_word_t))
  ) u_chain_ram (
      .clk_i       (clk_i),
      .write_en_i  (state_write),
      .write_addr_i(update_q.req.queue),
      .write_data_i(chain_next_word),
      .read_en_i   (state_read),
      .read_addr_i (state_read_queue),
      .read_data_o (state_word_ram)
  );

  // Show the flushed chain to the splice
  assign flush_head_page_o = state_word_ram.chain.head_page;
  assign flush_tail_page_o = state_word_ram.chain.tail_page;
  assign flush_pages_o = state_word_ram.chain.pages;
  assign flush_live_o = live_q[flush_queue_i];
  assign queue_busy_o = (lookup_q.valid && (lookup_q.req.queue == flush_queue_i))
      || (update_q.valid && (update_q.req.queue == flush_queue_i))
      || (init_valid_q && (init_queue_q == flush_queue_i))
      || (rsp_valid_q && (rsp_queue_q == flush_queue_i))
      || (accept && (page_req_i.queue == flush_queue_i));

  assign init_valid_o = init_valid_q;
  assign init_page_o = init_page_q;
  assign lookup_valid_o = lookup_q.valid;
  assign update_valid_o = update_q.valid;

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
    end else begin
      // Advance the request pipeline
      lookup_q.valid <= accept && !clear_i;
      if (accept) begin
        lookup_q.req   <= page_req_i;
        lookup_q.reads <= read_issued_i;
      end
      update_q.valid <= lookup_q.valid && !clear_i;
      if (lookup_q.valid) begin
        update_q.req       <= lookup_q.req;
        update_q.reads     <= lookup_q.reads;
        update_q.live      <= chain_live;
        update_q.chain     <= chain;
        update_q.need_page <= need_page;
        update_q.allocated <= allocate;
        update_q.new_page  <= new_page_i;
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
        state_last_q       <= chain_next_word;
      end
    end
  end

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
  logic limit_reached_q;
  logic tail_past_page;

  assign update_append  = update_q.valid && (update_q.req.op == PAGE_OP_APPEND);
  assign update_consume = update_q.valid && take_block;
  assign update_poison  = update_q.valid && (update_q.req.op == PAGE_OP_POISON);
  assign tail_past_page = 32'(update_q.chain.tail_block) > 32'(page_blocks_i);

  always_ff @(posedge clk_i) begin
    limit_reached_q <= limit_reached_i;
  end

  // Page ownership
  pbm_page_alloc_checker u_checker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .alloc_valid_i     (allocate),
      .alloc_page_i      (new_page_i),
      .alloc_queue_i     (lookup_q.req.queue),
      .update_queue_i    (update_q.req.queue),
      .update_head_page_i(update_q.chain.head_page),
      .update_tail_page_i(update_q.chain.tail_page),
      .release_valid_i   (release_page),
      .consume_valid_i   (update_consume && update_q.live),
      .append_valid_i    (update_append && !update_q.need_page),
      .poison_valid_i    (update_poison),
      .poison_page_i     (update_q.req.page),
      .splice_valid_i    (splice_write_i),
      .splice_queue_i    (flush_queue_i),
      .splice_live_i     (live_q[flush_queue_i]),
      .splice_pages_i    (state_word_ram.chain.pages),
      .splice_head_page_i(state_word_ram.chain.head_page),
      .splice_tail_page_i(state_word_ram.chain.tail_page),
      .recycle_valid_i   (recycle_i),
      .recycle_page_i    (recycle_page_i)
  );

  `PBM_ASSERT_NEVER(consume_empty_a, update_consume && !update_q.live)
  `PBM_ASSERT_NEVER(append_refused_a,
                    update_append && update_q.need_page && !update_q.allocated && !limit_reached_q)
  `PBM_ASSERT_NEVER(poison_block_range_a,
                    update_poison && (32'(update_q.req.block) >= 32'(page_blocks_i)))
  `PBM_ASSERT_NEVER(link_word_clash_a,
                    refill_pending_i && update_q.valid && (!update_append || append_link))
  `PBM_ASSERT_NEVER(tail_block_range_a, update_q.valid && update_q.live && tail_past_page)
  `PBM_ASSERT_NEVER(
      tail_full_stale_a,
      lookup_q.valid && chain_live && (chain_word.tail_full != (chain.tail_block == page_blocks_i)))
`endif

endmodule
