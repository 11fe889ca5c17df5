// Writeback and tail-to-head routing

`include "pbm_assert.svh"

module pbm_tail_writer
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbm_cfg_t cfg_i,
    input logic     clear_i,

    input logic    commit_valid_i,
    input commit_t commit_i,

    input slot_count_t tail_occupancy_i,

    input logic   grant_valid_i,
    input queue_t grant_queue_i,

    input logic [MAX_QUEUES-1:0] uncovered_i,
    input logic [MAX_QUEUES-1:0] head_short_i,

    output logic           tail_read_valid_o,
    output tail_read_req_t tail_read_o,
    input  logic           tail_data_valid_i,
    input  tail_read_rsp_t tail_data_i,
    output logic           tail_free_valid_o,
    output slot_t          tail_free_slot_o,

    output logic      page_req_valid_o,
    input  logic      page_req_ready_i,
    output page_req_t page_req_o,
    input  logic      page_rsp_valid_i,
    input  page_rsp_t page_rsp_i,

    output logic        write_cmd_valid_o,
    input  logic        write_cmd_ready_i,
    output write_cmd_t  write_cmd_o,
    output logic        write_beat_valid_o,
    input  logic        write_beat_ready_i,
    output write_beat_t write_beat_o,
    input  logic        write_rsp_valid_i,
    input  write_rsp_t  write_rsp_i,

    output logic         append_valid_o,
    input  logic         append_ready_i,
    output head_append_t append_o,

    input  flush_state_t flush_i,
    input  logic         flush_detach_i,
    output logic         flush_quiet_o,

    output logic idle_o
);

  // Sizes
  localparam int unsigned GRANT_ENTRIES = 8;
  localparam int unsigned WRITE_BUFFER_CELLS = 32;
  localparam int unsigned RING_ENTRIES = 64;
  localparam int unsigned RING_RESERVE = MAX_BLOCK_CELLS;
  localparam int unsigned JOB_ENTRIES = 64;
  localparam int unsigned CELL_JOB_LIMIT = 32;
  localparam int unsigned DECISION_ENTRIES = 4;
  localparam int unsigned APPEND_ENTRIES = 4;
  localparam int unsigned TAG_ENTRIES = 8;
  localparam int unsigned BACKOFF_CYCLES = 16;
  localparam int unsigned WRITE_AHEAD = 4;
  // Positive credit exists only while a queue has nothing in DRAM, so it
  // never exceeds the queue's tail cells plus one grant. The sign bit holds
  // cells moved ahead of grants in low-latency mode.
  localparam int unsigned CREDIT_BITS = SLOT_COUNT_BITS + 1;
  localparam int unsigned UNACKED_BITS = 6;
  localparam int unsigned ACKED_BITS = PAGE_BITS + PAGE_BLOCK_BITS + 1;
  localparam int unsigned FIND_GROUP = (MAX_QUEUES >= 64) ? 32 : MAX_QUEUES / 2;

  localparam int unsigned RING_BITS = $clog2(RING_ENTRIES);
  localparam int unsigned GRANT_BITS = $clog2(GRANT_ENTRIES);
  localparam int unsigned DECISION_BITS = $clog2(DECISION_ENTRIES);
  localparam int unsigned BACKOFF_BITS = $clog2(BACKOFF_CYCLES + 1);
  localparam int unsigned AHEAD_BITS = $clog2(WRITE_AHEAD + 1);

  typedef logic [WRITE_INDEX_BITS-1:0] record_t;
  typedef logic [RING_BITS-1:0] ring_index_t;
  typedef logic [RING_BITS:0] ring_count_t;
  typedef logic [CREDIT_BITS-1:0] credit_t;
  typedef logic [ACKED_BITS-1:0] acked_t;
  typedef logic [GRANT_BITS-1:0] grant_index_t;
  typedef logic [GRANT_BITS:0] grant_count_t;
  typedef logic [DECISION_BITS-1:0] decision_index_t;
  typedef logic [DECISION_BITS:0] decision_count_t;
  typedef logic [BACKOFF_BITS-1:0] backoff_t;
  typedef logic [AHEAD_BITS-1:0] ahead_t;

  typedef enum logic [1:0] {
    TAG_NONE,
    TAG_APPEND,
    TAG_BLOCK,
    TAG_CLAIM
  } page_tag_e;

  // A page request and what its response is for
  typedef struct packed {
    page_req_t   request;
    page_tag_e   tag;
    record_t     record;
    ring_index_t index;
  } page_entry_t;

  typedef struct packed {
    page_tag_e   tag;
    queue_t      queue;
    record_t     record;
    ring_index_t index;
  } page_tag_t;

  typedef enum logic {
    OP_GRANT,
    OP_RETIRE
  } op_kind_e;

  // An operation of the block-rate decision pipeline
  typedef struct packed {
    op_kind_e    kind;
    queue_t      queue;
    record_t     record;
    page_t       page;
    page_block_t block;
    logic        error;
  } op_t;

  // Configuration
  block_cells_t block_cells;
  logic grantless;
  logic lazy_active_q;
  logic above_high_q;

  // Per-queue state
  logic [MAX_QUEUES-1:0] writeback_ready;
  logic [MAX_QUEUES-1:0] transfer_ready;
  slot_count_t writeback_read_unwritten;
  credit_t writeback_read_credit;
  slot_count_t transfer_read_unwritten;
  credit_t transfer_read_credit;
  logic transfer_read_dram;
  logic transfer_read_busy;
  logic decision_read_acked;
  logic decision_read_unacked;

  // Writeback picks
  logic writeback_pick_valid;
  queue_t writeback_pick_queue;
  logic pick1_valid_q;
  queue_t pick1_queue_q;
  logic pick1_full_q;
  logic pick1_credit_q;
  logic pick_conflict;
  logic pick_flushing;
  logic pick_room;
  logic pick_go;
  backoff_t backoff_q;
  ahead_t ahead_q;
  logic write_start;

  // Transfer picks
  logic transfer_pick_valid;
  queue_t transfer_pick_queue;
  credit_t transfer_cells;
  logic transfer_uses_credit;
  logic transfer1_valid_q;
  queue_t transfer1_queue_q;
  ring_count_t transfer1_cells_q;
  logic transfer1_credit_q;
  ring_count_t ring_available;
  ring_count_t transfer_count;
  logic transfer_conflict;
  logic transfer_flushing;
  logic grant_deciding;
  logic transfer_go;

  // Same-queue events of the last cycle
  logic last_pick_valid_q;
  queue_t last_pick_queue_q;
  logic last_transfer_valid_q;
  queue_t last_transfer_queue_q;
  logic last_credit_valid_q;
  queue_t last_credit_queue_q;

  // Grant queue
  queue_t grant_queue_q[GRANT_ENTRIES];
  logic [GRANT_ENTRIES-1:0] grant_live_q;
  grant_index_t grant_write_q;
  grant_index_t grant_read_q;
  grant_count_t grant_count_q;
  logic grant_push;
  logic grant_pop;

  // Decision pipeline
  op_t select_op;
  logic select_valid;
  queue_t claim_query_queue;
  logic replay_valid_q;
  op_t replay_q;
  logic decide_valid_q;
  op_t decide_q;
  logic decide_found_q;
  record_t decide_candidate_q;
  acked_t acked_read_data;
  acked_t acked_raw;
  acked_t acked_count;
  acked_t acked_write_data;
  logic acked_write;
  logic forward_valid_q;
  queue_t forward_queue_q;
  acked_t forward_count_q;
  logic is_grant;
  logic is_retire;
  logic discard;
  logic take_block;
  logic take_claim;
  logic take_credit;
  logic block_ok;
  logic claim_ok;
  logic done_block;
  logic done_claim;
  logic done_retire;
  logic abort_retire;
  logic complete;
  logic replay;
  logic decision_event;

  // Write table
  logic table_alloc_ready;
  record_t table_alloc_index;
  logic [WRITE_RECORDS-1:0] filled;
  logic [WRITE_RECORDS-1:0] issued;
  logic claim_found;
  record_t claim_found_index;
  logic claim_check_ok;
  logic claimed_query;
  logic writes_stopped;
  logic retire_valid;
  logic retire_ready;
  record_t retire_index;
  queue_t retire_queue;
  page_t retire_page;
  page_block_t retire_block;
  logic retire_error;
  logic retire_room;
  logic release_valid;
  record_t release_index;
  logic release_done;
  logic claim_done_valid;
  record_t claim_done_index;
  logic table_match;
  logic table_empty;

  // Tail reads
  logic cell_job_ready;
  logic cell_job_valid;
  logic cell_job_claim;
  queue_t cell_job_queue;
  record_t cell_job_record;
  ring_count_t cell_job_cells;
  logic fill_valid;
  record_t fill_index;
  logic write_data_valid;
  logic write_data_buffer;
  logic write_data_shared;
  record_t write_data_record;
  beat_t write_data_beat;
  tag_t write_data_tag;
  cell_data_t write_data;
  logic cell_data_valid;
  ring_index_t cell_data_index;
  queue_t cell_data_queue;
  tag_t cell_data_tag;
  cell_data_t cell_data;
  logic reader_match;
  logic reader_idle;

  // Write buffer
  logic write_buffer_empty;
  logic beat_fire;

  // Append buffer
  logic ring_alloc_valid;
  append_kind_e ring_alloc_kind;
  queue_t ring_alloc_queue;
  ring_count_t ring_alloc_cells;
  ring_index_t ring_base;
  ring_count_t ring_free;
  ring_index_t append_index;
  logic grantless_done_valid;
  queue_t grantless_done_queue;
  logic append_match;
  logic append_empty;

  // Page requests
  page_entry_t pick_entry;
  page_entry_t decision_entry;
  logic append_fifo_ready;
  logic append_fifo_valid;
  page_entry_t append_fifo_head;
  page_entry_t decision_q[DECISION_ENTRIES];
  logic [DECISION_ENTRIES-1:0] decision_live_q;
  decision_index_t decision_write_q;
  decision_index_t decision_read_q;
  decision_count_t decision_count_q;
  logic decision_push;
  logic decision_ready;
  logic page_out_valid_q;
  page_req_t page_out_q;
  logic prefer_append_q;
  logic page_fire;
  logic take_decision;
  logic take_append;
  page_entry_t page_next;
  logic page_load;
  logic tag_ready;
  logic tag_valid;
  page_tag_t tag_head;
  logic tag_empty;
  logic rsp_append;
  logic append_ok;
  logic append_fail;
  logic rsp_block;

  // Flush and idle
  logic [GRANT_ENTRIES-1:0] grant_match;
  logic [DECISION_ENTRIES-1:0] decision_match;
  logic busy_for_flush;
  logic flush_quiet_q;
  logic idle_q;
  logic append_fifo_empty;
  logic [$clog2(APPEND_ENTRIES+1)-1:0] append_fifo_count;
  logic [$clog2(TAG_ENTRIES+1)-1:0] tag_count;
  logic unused_cfg;

  function automatic logic flushing(queue_t target);
    return flush_i.active && flush_i.queue == target;
  endfunction

  // Configuration
  // The remaining fields serve other units, and a commit's slot is found
  // again by its pop.
  assign unused_cfg = ^{
          commit_i.slot,
          cfg_i.mode,
          cfg_i.mode_cfg.num_queues,
          cfg_i.mode_cfg.page_blocks,
          cfg_i.mode_cfg.delay_entries,
          cfg_i.mode_cfg.head_target,
          cfg_i.dram_base,
          cfg_i.page_limit
      };
  assign block_cells = cfg_i.mode_cfg.block_cells;
  assign grantless = cfg_i.mode_cfg.policy == POLICY_MDQF;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lazy_active_q <= 1'b0;
      above_high_q  <= 1'b0;
    end else begin
      lazy_active_q <= tail_occupancy_i >= cfg_i.lazy_threshold;
      above_high_q  <= tail_occupancy_i > cfg_i.high_watermark;
    end
  end

  // Per-queue counters
  pbm_tail_queue_state #(
      .CREDIT_BITS (CREDIT_BITS),
      .UNACKED_BITS(UNACKED_BITS)
  ) u_queue_state (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .clear_i                   (clear_i),
      .block_cells_i             (block_cells),
      .block_shift_i             (cfg_i.mode_cfg.block_shift),
      .grantless_i               (grantless),
      .writeback_active_i        (lazy_active_q),
      .above_high_i              (above_high_q),
      .flush_i                   (flush_i),
      .uncovered_i               (uncovered_i),
      .head_short_i              (head_short_i),
      .commit_valid_i            (commit_valid_i),
      .commit_queue_i            (commit_i.queue),
      .pick_valid_i              (pick_go),
      .pick_queue_i              (pick1_queue_q),
      .restore_valid_i           (append_fail),
      .restore_queue_i           (tag_head.queue),
      .transfer_valid_i          (transfer_go),
      .transfer_queue_i          (transfer1_queue_q),
      .transfer_cells_i          (credit_t'(transfer_count)),
      .transfer_grantless_i      (!transfer1_credit_q),
      .decision_valid_i          (decision_event),
      .decision_queue_i          (decide_q.queue),
      .decision_credit_i         (take_credit),
      .decision_unacked_i        (done_claim || done_retire),
      .decision_acked_set_i      (done_retire),
      .decision_acked_clear_i    (done_block && acked_count == acked_t'(1)),
      .grantless_done_valid_i    (grantless_done_valid),
      .grantless_done_queue_i    (grantless_done_queue),
      .detach_valid_i            (flush_detach_i),
      .detach_queue_i            (flush_i.queue),
      .writeback_read_queue_i    (writeback_pick_queue),
      .writeback_read_unwritten_o(writeback_read_unwritten),
      .writeback_read_credit_o   (writeback_read_credit),
      .transfer_read_queue_i     (transfer_pick_queue),
      .transfer_read_unwritten_o (transfer_read_unwritten),
      .transfer_read_credit_o    (transfer_read_credit),
      .transfer_read_dram_o      (transfer_read_dram),
      .transfer_read_busy_o      (transfer_read_busy),
      .decision_read_queue_i     (decide_q.queue),
      .decision_read_acked_o     (decision_read_acked),
      .decision_read_unacked_o   (decision_read_unacked),
      .writeback_ready_o         (writeback_ready),
      .transfer_ready_o          (transfer_ready)
  );

  // Writeback pick
  pbm_find_first #(
      .WIDTH(MAX_QUEUES),
      .GROUP(FIND_GROUP)
  ) u_writeback_find (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .request_i   (writeback_ready),
      .pick_valid_o(writeback_pick_valid),
      .pick_index_o(writeback_pick_queue)
  );

  // Check the pick against the counters read one cycle earlier
  // The read misses updates made in that cycle, so a pick is dropped when
  // the same queue was picked, transferred or given credit then, or is in
  // the other pipelines now. A dropped queue stays ready and comes round
  // again.
  assign pick_conflict = (decide_valid_q && decide_q.queue == pick1_queue_q)
      || (transfer1_valid_q && transfer1_queue_q == pick1_queue_q)
      || (last_pick_valid_q && last_pick_queue_q == pick1_queue_q)
      || (last_transfer_valid_q && last_transfer_queue_q == pick1_queue_q)
      || (last_credit_valid_q && last_credit_queue_q == pick1_queue_q);
  assign pick_flushing = flushing(pick1_queue_q);

  // Writeback runs at most WRITE_AHEAD blocks ahead of its pops, so the
  // ordered read queue never holds more than a few blocks of writeback in
  // front of a transfer.
  assign pick_room = table_alloc_ready && append_fifo_ready && ahead_q != ahead_t'(WRITE_AHEAD)
      && backoff_q == '0 && !writes_stopped;
  assign pick_go = pick1_valid_q && pick1_full_q && pick1_credit_q && !pick_conflict
      && !pick_flushing && lazy_active_q && pick_room && !clear_i;

  // Transfer pick
  pbm_find_first #(
      .WIDTH(MAX_QUEUES),
      .GROUP(FIND_GROUP)
  ) u_transfer_find (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .request_i   (transfer_ready),
      .pick_valid_o(transfer_pick_valid),
      .pick_index_o(transfer_pick_queue)
  );

  // Size the transfer from the counters
  // Credit moves as many cells as it covers. A low-latency queue with
  // nothing in DRAM and a short head moves up to one block without credit.
  always_comb begin
    transfer_uses_credit = !transfer_read_credit[CREDIT_BITS-1] && transfer_read_credit != '0;
    transfer_cells = '0;
    if (transfer_uses_credit) begin
      transfer_cells = transfer_read_credit;
      if (transfer_read_unwritten < slot_count_t'(transfer_read_credit)) begin
        transfer_cells = credit_t'(transfer_read_unwritten);
      end
    end else if (grantless && !transfer_read_dram && !transfer_read_busy
                 && head_short_i[transfer_pick_queue]) begin
      transfer_cells = credit_t'(block_cells);
      if (transfer_read_unwritten < slot_count_t'(block_cells)) begin
        transfer_cells = credit_t'(transfer_read_unwritten);
      end
    end
  end

  // Keep room in the append ring for one claimed block, so transfers never
  // lock grants out of it.
  assign transfer_count = (transfer1_cells_q > ring_available) ? ring_available : transfer1_cells_q;
  assign transfer_conflict = (last_pick_valid_q && last_pick_queue_q == transfer1_queue_q)
      || (last_transfer_valid_q && last_transfer_queue_q == transfer1_queue_q)
      || (last_credit_valid_q && last_credit_queue_q == transfer1_queue_q);
  assign transfer_flushing = flushing(transfer1_queue_q);

  // Transfers also wait while a grant that can take ring entries is decided
  // or replayed, so that a claim waiting for b free entries is not starved by
  // transfers refilling the ring, and so that the two never allocate in one
  // cycle. A grant that only gives credit to another queue lets the transfer
  // go, because low-latency mode grants every b cycles and would otherwise
  // lose a quarter of its transfer picks.
  assign grant_deciding = (is_grant && (!take_credit || decide_q.queue == transfer1_queue_q))
      || (replay_valid_q && replay_q.kind == OP_GRANT);
  assign transfer_go = transfer1_valid_q && transfer1_cells_q != '0 && ring_available != '0
      && !transfer_conflict
      && !transfer_flushing && !grant_deciding && cell_job_ready && !clear_i;

  // Pick pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick1_valid_q         <= 1'b0;
      pick1_queue_q         <= '0;
      pick1_full_q          <= 1'b0;
      pick1_credit_q        <= 1'b0;
      transfer1_valid_q     <= 1'b0;
      transfer1_queue_q     <= '0;
      transfer1_cells_q     <= '0;
      transfer1_credit_q    <= 1'b0;
      last_pick_valid_q     <= 1'b0;
      last_pick_queue_q     <= '0;
      last_transfer_valid_q <= 1'b0;
      last_transfer_queue_q <= '0;
      last_credit_valid_q   <= 1'b0;
      last_credit_queue_q   <= '0;
      backoff_q             <= '0;
      ahead_q               <= '0;
    end else begin
      pick1_valid_q <= writeback_pick_valid && !clear_i;
      pick1_queue_q <= writeback_pick_queue;
      pick1_full_q <= writeback_read_unwritten >= slot_count_t'(block_cells);
      pick1_credit_q <= writeback_read_credit[CREDIT_BITS-1] || writeback_read_credit == '0;
      transfer1_valid_q <= transfer_pick_valid && !clear_i;
      transfer1_queue_q <= transfer_pick_queue;
      transfer1_cells_q     <= (transfer_cells > credit_t'(RING_ENTRIES))
          ? ring_count_t'(RING_ENTRIES) : ring_count_t'(transfer_cells);
      transfer1_credit_q <= transfer_uses_credit;
      last_pick_valid_q <= pick_go;
      last_pick_queue_q <= pick1_queue_q;
      last_transfer_valid_q <= transfer_go;
      last_transfer_queue_q <= transfer1_queue_q;
      last_credit_valid_q <= decision_event && take_credit;
      last_credit_queue_q <= decide_q.queue;
      if (clear_i) begin
        ahead_q <= '0;
      end else begin
        ahead_q <= ahead_q + ahead_t'(pick_go) - ahead_t'(write_start) - ahead_t'(append_fail);
      end
      // A failed append means no page was free, so picks pause for a while
      // rather than repeat the request at once.
      if (append_fail) begin
        backoff_q <= backoff_t'(BACKOFF_CYCLES);
      end else if (backoff_q != '0) begin
        backoff_q <= backoff_q - 1'b1;
      end
    end
  end

  // Grant queue
  assign grant_push = grant_valid_i && !flushing(grant_queue_i) && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_live_q  <= '0;
      grant_write_q <= '0;
      grant_read_q  <= '0;
      grant_count_q <= '0;
    end else if (clear_i) begin
      grant_live_q  <= '0;
      grant_write_q <= '0;
      grant_read_q  <= '0;
      grant_count_q <= '0;
    end else begin
      if (grant_push) begin
        grant_live_q[grant_write_q] <= 1'b1;
      end
      if (grant_pop) begin
        grant_live_q[grant_read_q] <= 1'b0;
      end
      grant_write_q <= grant_write_q + grant_index_t'(grant_push);
      grant_read_q  <= grant_read_q + grant_index_t'(grant_pop);
      grant_count_q <= grant_count_q + grant_count_t'(grant_push) - grant_count_t'(grant_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_push) begin
      grant_queue_q[grant_write_q] <= grant_queue_i;
    end
  end

  // Select the next decision
  // A replayed operation goes first, then grants, then write retirements.
  // Retirements follow each other in consecutive cycles and must stay in
  // order, so one that will poison a page is taken only while the decision
  // FIFO has room for it and for the operation ahead of it, and never
  // replays.
  assign retire_room = !retire_error || decision_count_q <= decision_count_t'(DECISION_ENTRIES - 2);

  always_comb begin
    select_op    = replay_q;
    select_valid = replay_valid_q;
    grant_pop    = 1'b0;
    retire_ready = 1'b0;
    if (!replay_valid_q && grant_count_q != '0) begin
      select_op = '{
          kind: OP_GRANT,
          queue: grant_queue_q[grant_read_q],
          record: '0,
          page: '0,
          block: '0,
          error: 1'b0
      };
      select_valid = 1'b1;
      grant_pop = 1'b1;
    end else if (!replay_valid_q && retire_valid && retire_room) begin
      select_op = '{
          kind: OP_RETIRE,
          queue: retire_queue,
          record: retire_index,
          page: retire_page,
          block: retire_block,
          error: retire_error
      };
      select_valid = 1'b1;
      retire_ready = 1'b1;
    end
    if (clear_i) begin
      select_valid = 1'b0;
      grant_pop    = 1'b0;
      retire_ready = 1'b0;
    end
  end

  // Only a grant needs a claim candidate, so the search takes its queue
  // from the replay register or the grant queue head, not from a retirement.
  assign claim_query_queue = replay_valid_q ? replay_q.queue : grant_queue_q[grant_read_q];

  // Acknowledged block counts
  pbm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH(ACKED_BITS)
  ) u_acked (
      .clk_i       (clk_i),
      .write_en_i  (acked_write),
      .write_addr_i(decide_q.queue),
      .write_data_i(acked_write_data),
      .read_en_i   (select_valid),
      .read_addr_i (select_op.queue),
      .read_data_o (acked_read_data)
  );

  // Decide
  // The count is forwarded from the write of the last cycle, which the RAM
  // read missed, and is zero while the queue's flag says so because a flush
  // or clear resets only the flag.
  assign acked_raw = (forward_valid_q && forward_queue_q == decide_q.queue)
      ? forward_count_q : acked_read_data;
  assign acked_count = decision_read_acked ? acked_raw : '0;

  assign is_grant = decide_valid_q && decide_q.kind == OP_GRANT;
  assign is_retire = decide_valid_q && decide_q.kind == OP_RETIRE;
  assign discard = is_grant && flushing(decide_q.queue);
  assign take_block = is_grant && !discard && decision_read_acked;
  assign take_claim = is_grant && !discard && !decision_read_acked && decision_read_unacked;
  assign take_credit = is_grant && !discard && !decision_read_acked && !decision_read_unacked;
  assign block_ok = decision_ready && ring_free != '0;
  assign claim_ok = decide_found_q && claim_check_ok && decision_ready && cell_job_ready
      && ring_free >= ring_count_t'(block_cells);
  assign done_block = take_block && block_ok;
  assign done_claim = take_claim && claim_ok;
  assign abort_retire = is_retire && claimed_query;
  assign done_retire = is_retire && !claimed_query && (!decide_q.error || decision_ready);
  assign complete = discard || take_credit || done_block || done_claim || done_retire
      || abort_retire;
  assign replay = decide_valid_q && !complete && !clear_i;
  assign decision_event = take_credit || done_block || done_claim || done_retire;

  assign acked_write = done_block || done_retire;
  assign acked_write_data = done_retire ? acked_count + 1'b1 : acked_count - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_valid_q     <= 1'b0;
      replay_q           <= '0;
      decide_valid_q     <= 1'b0;
      decide_q           <= '0;
      decide_found_q     <= 1'b0;
      decide_candidate_q <= '0;
      forward_valid_q    <= 1'b0;
      forward_queue_q    <= '0;
      forward_count_q    <= '0;
    end else begin
      replay_valid_q  <= replay;
      decide_valid_q  <= select_valid;
      forward_valid_q <= acked_write;
      if (replay) begin
        replay_q <= decide_q;
      end
      if (select_valid) begin
        decide_q           <= select_op;
        decide_found_q     <= claim_found;
        decide_candidate_q <= claim_found_index;
      end
      if (acked_write) begin
        forward_queue_q <= decide_q.queue;
        forward_count_q <= acked_write_data;
      end
    end
  end

  // Write table
  pbm_write_table u_table (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (clear_i),
      .alloc_valid_i        (pick_go),
      .alloc_queue_i        (pick1_queue_q),
      .alloc_ready_o        (table_alloc_ready),
      .alloc_index_o        (table_alloc_index),
      .append_valid_i       (rsp_append),
      .append_index_i       (tag_head.record),
      .append_ok_i          (page_rsp_i.ok),
      .append_page_i        (page_rsp_i.page),
      .append_block_i       (page_rsp_i.block),
      .fill_valid_i         (fill_valid),
      .fill_index_i         (fill_index),
      .filled_o             (filled),
      .issued_o             (issued),
      .claim_query_queue_i  (claim_query_queue),
      .claim_found_o        (claim_found),
      .claim_found_index_o  (claim_found_index),
      .claim_check_index_i  (decide_candidate_q),
      .claim_check_queue_i  (decide_q.queue),
      .claim_check_ok_o     (claim_check_ok),
      .claim_valid_i        (done_claim),
      .claim_index_i        (decide_candidate_q),
      .claim_done_valid_i   (claim_done_valid),
      .claim_done_index_i   (claim_done_index),
      .claimed_query_index_i(decide_q.record),
      .claimed_query_o      (claimed_query),
      .write_cmd_valid_o    (write_cmd_valid_o),
      .write_cmd_ready_i    (write_cmd_ready_i),
      .write_cmd_o          (write_cmd_o),
      .write_rsp_valid_i    (write_rsp_valid_i),
      .write_rsp_i          (write_rsp_i),
      .writes_stopped_o     (writes_stopped),
      .retire_valid_o       (retire_valid),
      .retire_ready_i       (retire_ready),
      .retire_index_o       (retire_index),
      .retire_queue_o       (retire_queue),
      .retire_page_o        (retire_page),
      .retire_block_o       (retire_block),
      .retire_error_o       (retire_error),
      .retire_result_valid_i(done_retire || abort_retire),
      .retire_result_index_i(decide_q.record),
      .retire_result_acked_i(done_retire),
      .release_valid_o      (release_valid),
      .release_index_o      (release_index),
      .release_done_i       (release_done),
      .match_queue_i        (flush_i.queue),
      .match_o              (table_match),
      .empty_o              (table_empty)
  );

  // Tail reads
  assign cell_job_valid  = done_claim || transfer_go;
  assign cell_job_claim  = done_claim;
  assign cell_job_queue  = done_claim ? decide_q.queue : transfer1_queue_q;
  assign cell_job_record = decide_candidate_q;
  assign cell_job_cells  = done_claim ? ring_count_t'(block_cells) : transfer_count;

  pbm_tail_reader #(
      .RING_ENTRIES  (RING_ENTRIES),
      .JOB_ENTRIES   (JOB_ENTRIES),
      .CELL_JOB_LIMIT(CELL_JOB_LIMIT),
      .WRITE_CELLS   (WRITE_BUFFER_CELLS)
  ) u_reader (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .block_cells_i      (block_cells),
      .write_job_valid_i  (append_ok),
      .write_job_record_i (tag_head.record),
      .write_job_queue_i  (tag_head.queue),
      .cell_job_valid_i   (cell_job_valid),
      .cell_job_ready_o   (cell_job_ready),
      .cell_job_claim_i   (cell_job_claim),
      .cell_job_queue_i   (cell_job_queue),
      .cell_job_record_i  (cell_job_record),
      .cell_job_base_i    (ring_base),
      .cell_job_cells_i   (cell_job_cells),
      .filled_i           (filled),
      .issued_i           (issued),
      .writes_stopped_i   (writes_stopped),
      .write_sent_i       (beat_fire),
      .release_valid_i    (release_valid),
      .release_index_i    (release_index),
      .release_done_o     (release_done),
      .write_start_o      (write_start),
      .claim_done_valid_o (claim_done_valid),
      .claim_done_index_o (claim_done_index),
      .tail_read_valid_o  (tail_read_valid_o),
      .tail_read_o        (tail_read_o),
      .tail_data_valid_i  (tail_data_valid_i),
      .tail_data_i        (tail_data_i),
      .tail_free_valid_o  (tail_free_valid_o),
      .tail_free_slot_o   (tail_free_slot_o),
      .fill_valid_o       (fill_valid),
      .fill_index_o       (fill_index),
      .write_data_valid_o (write_data_valid),
      .write_data_buffer_o(write_data_buffer),
      .write_data_shared_o(write_data_shared),
      .write_data_record_o(write_data_record),
      .write_data_beat_o  (write_data_beat),
      .write_data_tag_o   (write_data_tag),
      .write_data_o       (write_data),
      .cell_data_valid_o  (cell_data_valid),
      .cell_data_index_o  (cell_data_index),
      .cell_data_queue_o  (cell_data_queue),
      .cell_data_tag_o    (cell_data_tag),
      .cell_data_o        (cell_data),
      .match_queue_i      (flush_i.queue),
      .match_o            (reader_match),
      .idle_o             (reader_idle)
  );

  // Write beats
  assign beat_fire = write_beat_valid_o && write_beat_ready_i;

  pbm_write_buffer #(
      .CELLS(WRITE_BUFFER_CELLS)
  ) u_write_buffer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .block_cells_i     (block_cells),
      .push_valid_i      (write_data_buffer),
      .push_tag_i        (write_data_tag),
      .push_data_i       (write_data),
      .command_valid_i   (write_cmd_valid_o && write_cmd_ready_i),
      .write_beat_valid_o(write_beat_valid_o),
      .write_beat_ready_i(write_beat_ready_i),
      .write_beat_o      (write_beat_o),
      .empty_o           (write_buffer_empty)
  );

  // Head appends
  assign ring_alloc_valid = done_block || done_claim || transfer_go;
  assign ring_alloc_kind  = done_block ? APPEND_BLOCK : APPEND_CELL;
  assign ring_alloc_queue = (done_block || done_claim) ? decide_q.queue : transfer1_queue_q;
  assign ring_alloc_cells = done_block ? ring_count_t'(1) : cell_job_cells;

  pbm_append_buffer #(
      .ENTRIES(RING_ENTRIES),
      .RESERVE(RING_RESERVE)
  ) u_append_buffer (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .clear_i               (clear_i),
      .alloc_valid_i         (ring_alloc_valid),
      .alloc_kind_i          (ring_alloc_kind),
      .alloc_queue_i         (ring_alloc_queue),
      .alloc_cells_i         (ring_alloc_cells),
      .alloc_grantless_i     (transfer_go && !transfer1_credit_q),
      .alloc_base_o          (ring_base),
      .free_o                (ring_free),
      .spare_o               (ring_available),
      .cell_valid_i          (cell_data_valid),
      .cell_index_i          (cell_data_index),
      .cell_tag_i            (cell_data_tag),
      .cell_data_i           (cell_data),
      .block_valid_i         (rsp_block),
      .block_index_i         (tag_head.index),
      .block_page_i          (page_rsp_i.page),
      .block_block_i         (page_rsp_i.block),
      .block_poison_i        (page_rsp_i.poison),
      .append_valid_o        (append_valid_o),
      .append_ready_i        (append_ready_i),
      .append_o              (append_o),
      .append_index_o        (append_index),
      .grantless_done_valid_o(grantless_done_valid),
      .grantless_done_queue_o(grantless_done_queue),
      .match_queue_i         (flush_i.queue),
      .match_o               (append_match),
      .empty_o               (append_empty)
  );

  // Page requests from picks
  assign pick_entry = '{
          request: '{op: PAGE_OP_APPEND, queue: pick1_queue_q, page: '0, block: '0},
          tag: TAG_APPEND,
          record: table_alloc_index,
          index: '0
      };

  pbm_fifo #(
      .T    (page_entry_t),
      .DEPTH(APPEND_ENTRIES)
  ) u_append_requests (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(pick_go),
      .push_ready_o(append_fifo_ready),
      .push_data_i (pick_entry),
      .pop_valid_o (append_fifo_valid),
      .pop_ready_i (page_load && take_append),
      .pop_data_o  (append_fifo_head),
      .count_o     (append_fifo_count)
  );

  // Page requests from decisions
  always_comb begin
    decision_push = done_block || done_claim || (done_retire && decide_q.error);
    decision_entry = '{
        request: '{
            op: done_block ? PAGE_OP_CONSUME : PAGE_OP_CLAIM,
            queue: decide_q.queue,
            page: '0,
            block: '0
        },
        tag: done_block ? TAG_BLOCK : TAG_CLAIM,
        record: decide_candidate_q,
        index: ring_base
    };
    if (is_retire) begin
      decision_entry = '{
          request: '{
              op: PAGE_OP_POISON,
              queue: decide_q.queue,
              page: decide_q.page,
              block: decide_q.block
          },
          tag: TAG_NONE,
          record: decide_q.record,
          index: '0
      };
    end
  end

  assign decision_ready = decision_count_q != decision_count_t'(DECISION_ENTRIES);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_live_q  <= '0;
      decision_write_q <= '0;
      decision_read_q  <= '0;
      decision_count_q <= '0;
    end else if (clear_i) begin
      decision_live_q  <= '0;
      decision_write_q <= '0;
      decision_read_q  <= '0;
      decision_count_q <= '0;
    end else begin
      if (decision_push) begin
        decision_live_q[decision_write_q] <= 1'b1;
      end
      if (page_load && take_decision) begin
        decision_live_q[decision_read_q] <= 1'b0;
      end
      decision_write_q <= decision_write_q + decision_index_t'(decision_push);
      decision_read_q <= decision_read_q + decision_index_t'(page_load && take_decision);
      decision_count_q <= decision_count_q + decision_count_t'(decision_push)
          - decision_count_t'(page_load && take_decision);
    end
  end

  always_ff @(posedge clk_i) begin
    if (decision_push) begin
      decision_q[decision_write_q] <= decision_entry;
    end
  end

  // Send page requests
  // Decisions go first unless appends lost the last contest. The response
  // tag is queued as the request is loaded, so it is in place before any
  // response.
  assign page_fire = page_out_valid_q && page_req_ready_i;
  assign take_decision = decision_count_q != '0 && (!append_fifo_valid || !prefer_append_q);
  assign take_append = append_fifo_valid && !take_decision;
  assign page_next = take_decision ? decision_q[decision_read_q] : append_fifo_head;
  assign page_load = (!page_out_valid_q || page_fire) && (take_decision || take_append)
      && (page_next.tag == TAG_NONE || tag_ready) && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_out_valid_q <= 1'b0;
      page_out_q       <= '0;
      prefer_append_q  <= 1'b0;
    end else if (clear_i) begin
      page_out_valid_q <= 1'b0;
      prefer_append_q  <= 1'b0;
    end else begin
      if (page_load) begin
        page_out_valid_q <= 1'b1;
        page_out_q       <= page_next.request;
        prefer_append_q  <= take_decision;
      end else if (page_fire) begin
        page_out_valid_q <= 1'b0;
      end
    end
  end

  assign page_req_valid_o = page_out_valid_q;
  assign page_req_o = page_out_q;

  pbm_fifo #(
      .T    (page_tag_t),
      .DEPTH(TAG_ENTRIES)
  ) u_tags (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_i),
      .push_valid_i(page_load && page_next.tag != TAG_NONE),
      .push_ready_o(tag_ready),
      .push_data_i(
      '{
          tag: page_next.tag,
          queue: page_next.request.queue,
          record: page_next.record,
          index: page_next.index
      }
      ),
      .pop_valid_o(tag_valid),
      .pop_ready_i(page_rsp_valid_i),
      .pop_data_o(tag_head),
      .count_o(tag_count)
  );

  // Route page responses
  assign rsp_append  = page_rsp_valid_i && tag_head.tag == TAG_APPEND;
  assign append_ok   = rsp_append && page_rsp_i.ok;
  assign append_fail = rsp_append && !page_rsp_i.ok;
  assign rsp_block   = page_rsp_valid_i && tag_head.tag == TAG_BLOCK;
  assign tag_empty   = !tag_valid;

  // Flush quiet
  always_comb begin
    for (int unsigned i = 0; i < GRANT_ENTRIES; i++) begin
      grant_match[i] = grant_live_q[i] && grant_queue_q[i] == flush_i.queue;
    end
    for (int unsigned i = 0; i < DECISION_ENTRIES; i++) begin
      decision_match[i] = decision_live_q[i] && decision_q[i].request.queue == flush_i.queue;
    end
  end

  assign busy_for_flush = |grant_match || |decision_match || table_match || reader_match
      || append_match || (replay_valid_q && replay_q.queue == flush_i.queue)
      || (decide_valid_q && decide_q.queue == flush_i.queue)
      || (pick1_valid_q && pick1_queue_q == flush_i.queue)
      || (transfer1_valid_q && transfer1_queue_q == flush_i.queue)
      || (page_out_valid_q && page_out_q.queue == flush_i.queue);

  // Idle
  assign append_fifo_empty = !append_fifo_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_quiet_q <= 1'b0;
      idle_q        <= 1'b0;
    end else begin
      flush_quiet_q <= !busy_for_flush;
      idle_q <= grant_count_q == '0 && !replay_valid_q && !decide_valid_q && !pick1_valid_q
          && !transfer1_valid_q && !writeback_pick_valid && !transfer_pick_valid
          && append_fifo_empty && decision_count_q == '0 && !page_out_valid_q && tag_empty
          && table_empty && reader_idle && append_empty && write_buffer_empty
          && writeback_ready == '0 && transfer_ready == '0;
    end
  end

  assign flush_quiet_o = flush_quiet_q;
  assign idle_o = idle_q;

  // Assertions
  logic page_rsp_mismatch;

  assign page_rsp_mismatch = page_rsp_valid_i && tag_valid
      && (tag_head.tag == TAG_APPEND) != (page_rsp_i.op == PAGE_OP_APPEND);

  `PBM_ASSERT_NEVER(grant_overflow_a,
                    grant_push && !grant_pop && grant_count_q == grant_count_t'(GRANT_ENTRIES))
  `PBM_ASSERT(append_fifo_range_a, append_fifo_count <= ($bits(append_fifo_count))'(APPEND_ENTRIES))
  `PBM_ASSERT(tag_range_a, tag_count <= ($bits(tag_count))'(TAG_ENTRIES))
  `PBM_ASSERT_NEVER(page_rsp_unexpected_a, page_rsp_valid_i && !tag_valid)
  `PBM_ASSERT_NEVER(page_rsp_op_a, page_rsp_mismatch)
  `PBM_ASSERT_NEVER(
      consume_failed_a,
      page_rsp_valid_i && !page_rsp_i.ok && (page_rsp_i.op == PAGE_OP_CONSUME || page_rsp_i.op == PAGE_OP_CLAIM))
  `PBM_ASSERT(ahead_range_a, ahead_q <= ahead_t'(WRITE_AHEAD))
  `PBM_ASSERT_NEVER(ahead_underflow_a, ahead_q < ahead_t'(write_start) + ahead_t'(append_fail))
  `PBM_ASSERT_NEVER(ring_overlap_a, (done_block || done_claim) && transfer_go)
  `PBM_ASSERT_NEVER(acked_overflow_a, done_retire && acked_count == '1)
  `PBM_ASSERT_NEVER(retire_replay_a, replay && is_retire)
  `PBM_ASSERT_NEVER(detach_busy_a, flush_detach_i && !flush_quiet_q)
  `PBM_ASSERT_STABLE(page_req_stable_a, page_req_valid_o, page_req_ready_i, page_req_o)
  `PBM_ASSERT_KNOWN(page_req_valid_known_a, page_req_valid_o)
  `PBM_ASSERT_KNOWN(write_cmd_valid_known_a, write_cmd_valid_o)
  `PBM_COVER(claim_c, done_claim)
  `PBM_COVER(append_fail_c, append_fail)
  `PBM_COVER(replay_c, replay)
  `PBM_COVER(grantless_c, transfer_go && !transfer1_credit_q)

`ifndef SYNTHESIS
  // Replay progress
  // A replayed decision waits only for an append response or buffer room,
  // so a long streak means a lost record.
  int unsigned replay_streak_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_streak_q <= 0;
    end else if (replay) begin
      replay_streak_q <= replay_streak_q + 1;
    end else if (decide_valid_q) begin
      replay_streak_q <= 0;
    end
  end

  `PBM_ASSERT(replay_progress_a, replay_streak_q < 1024)

  // Cell order and slot ownership
  pbm_tail_writer_checker #(
      .RING_ENTRIES(RING_ENTRIES)
  ) u_checker (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .block_cells_i    (block_cells),
      .commit_valid_i   (commit_valid_i),
      .commit_queue_i   (commit_i.queue),
      .tail_read_valid_i(tail_read_valid_o),
      .tail_read_i      (tail_read_o),
      .data_slot_i      (tail_data_i.slot),
      .data_queue_i     (tail_data_i.queue),
      .tail_free_valid_i(tail_free_valid_o),
      .tail_free_slot_i (tail_free_slot_o),
      .write_valid_i    (write_data_valid),
      .write_shared_i   (write_data_shared),
      .write_record_i   (write_data_record),
      .write_beat_i     (write_data_beat),
      .cell_valid_i     (cell_data_valid),
      .cell_index_i     (cell_data_index),
      .cell_queue_i     (cell_data_queue),
      .append_ok_i      (append_ok),
      .append_record_i  (tag_head.record),
      .append_page_i    (page_rsp_i.page),
      .append_block_i   (page_rsp_i.block),
      .block_valid_i    (rsp_block),
      .block_index_i    (tag_head.index),
      .beat_valid_i     (write_beat_valid_o),
      .beat_ready_i     (write_beat_ready_i),
      .beat_last_i      (write_beat_o.last),
      .append_valid_i   (append_valid_o),
      .append_ready_i   (append_ready_i),
      .append_kind_i    (append_o.kind),
      .append_queue_i   (append_o.queue),
      .append_index_i   (append_index),
      .detach_valid_i   (flush_detach_i),
      .detach_queue_i   (flush_i.queue)
  );
`endif

endmodule
