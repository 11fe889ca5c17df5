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
    input logic [MAX_QUEUES-1:0] below_target_i,

    output logic         grant_settled_o,
    output logic         grantless_valid_o,
    output queue_t       grantless_queue_o,
    output block_cells_t grantless_cells_o,
    output logic         grantless_next_valid_o,
    output queue_t       grantless_next_queue_o,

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
  localparam int unsigned COPY_CELLS = 128;
  localparam int unsigned RING_ENTRIES = 64;
  localparam int unsigned RING_RESERVE = MAX_BLOCK_CELLS;
  localparam int unsigned TRANSFER_ENTRIES = 32;
  localparam int unsigned WRITE_ENTRIES = 8;
  localparam int unsigned DECISION_ENTRIES = 4;
  localparam int unsigned APPEND_ENTRIES = 4;
  localparam int unsigned TAG_ENTRIES = 8;
  localparam int unsigned BACKOFF_CYCLES = 16;
  localparam int unsigned WRITE_AHEAD = 4;
  // Credit exists only while a queue has nothing in DRAM, so it never
  // exceeds the queue's tail cells plus one grant.
  localparam int unsigned CREDIT_BITS = SLOT_COUNT_BITS;
  localparam int unsigned UNACKED_BITS = 6;

  localparam int unsigned RING_BITS = $clog2(RING_ENTRIES);

  typedef logic [WRITE_INDEX_BITS-1:0] record_t;
  typedef logic [RING_BITS-1:0] ring_index_t;
  typedef logic [RING_BITS:0] ring_count_t;
  typedef logic [CREDIT_BITS-1:0] credit_t;

  // Configuration
  block_cells_t block_cells;
  logic grantless;
  logic lazy_active_q;
  logic above_high_q;
  logic above_hold_q;

  // Per-queue state
  logic [MAX_QUEUES-1:0] writeback_ready;
  logic [MAX_QUEUES-1:0] transfer_ready;
  logic writeback_read_full;
  logic writeback_read_free;
  slot_count_t transfer_read_unwritten;
  credit_t transfer_read_credit;
  logic transfer_read_dram;
  logic transfer_read_busy;
  logic decision_read_acked;
  logic decision_read_unacked;

  // Picks
  queue_t writeback_pick_queue;
  queue_t transfer_pick_queue;
  logic pick_go;
  queue_t pick_queue;
  logic write_start;
  logic transfer_go;
  queue_t transfer_queue;
  ring_count_t transfer_count;
  logic transfer_credit;
  logic grantless_next;
  ring_count_t ring_available;
  logic pick_match;
  logic pick_idle;

  // Decisions
  queue_t claim_query_queue;
  logic decide_valid;
  queue_t decide_queue;
  record_t decide_record;
  page_t decide_page;
  page_block_t decide_block;
  record_t decide_candidate;
  logic grant_deciding;
  logic done_block;
  logic done_claim;
  logic done_retire;
  logic abort_retire;
  logic take_credit;
  logic grant_settled;
  logic poison;
  logic decision_event;
  logic acked_clear;
  logic decision_match;
  logic decision_idle;

  // Write table
  logic table_alloc_ready;
  record_t table_alloc_index;
  logic [WRITE_RECORDS-1:0] filled;
  record_t write_cmd_record;
  logic record_free;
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
  logic claim_done_valid;
  record_t claim_done_index;
  logic table_match;
  logic table_empty;

  // Tail reads
  logic transfer_job_ready;
  logic fill_valid;
  record_t fill_index;
  logic write_data_valid;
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

  // Copy buffer
  logic copy_alloc_ready;
  logic write_buffer_empty;
  logic copy_valid;
  record_t copy_record;
  beat_t copy_beat;
  logic copy_ready;
  logic copy_hold;
  tag_t copy_tag;
  cell_data_t copy_data;

  // Append buffer
  logic ring_alloc_valid;
  append_kind_e ring_alloc_kind;
  queue_t ring_alloc_queue;
  ring_count_t ring_alloc_cells;
  ring_index_t ring_base;
  ring_count_t ring_free;
  ring_index_t append_index;
  logic append_copy;
  record_t append_record;
  beat_t append_beat;
  logic grantless_done_valid;
  queue_t grantless_done_queue;
  logic append_match;
  logic append_empty;

  // Page requests
  logic append_request_ready;
  logic decision_room;
  logic decision_room_two;
  queue_t rsp_queue;
  record_t rsp_record;
  ring_index_t rsp_index;
  logic rsp_append;
  logic append_ok;
  logic append_fail;
  logic rsp_block;
  logic request_match;
  logic request_idle;

  // Flush and idle
  logic busy_for_flush;
  logic flush_quiet_q;
  logic idle_q;
  logic unused_cfg;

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
      above_hold_q  <= 1'b0;
    end else begin
      lazy_active_q <= tail_occupancy_i >= cfg_i.lazy_threshold;
      above_high_q <= tail_occupancy_i > cfg_i.high_watermark;
      above_hold_q  <= tail_occupancy_i > cfg_i.high_watermark
          && tail_occupancy_i > cfg_i.mode_cfg.partial_cells;
    end
  end

  // Report grant outcomes and grantless transfers to the replenisher
  // Registered, so each arrives one cycle after the event. The next
  // grantless transfer is shown from the picks' own flops.
  logic grant_settled_q;
  logic grantless_valid_q;
  queue_t grantless_queue_q;
  block_cells_t grantless_cells_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_settled_q   <= 1'b0;
      grantless_valid_q <= 1'b0;
      grantless_queue_q <= '0;
      grantless_cells_q <= '0;
    end else begin
      grant_settled_q   <= grant_settled && !clear_i;
      grantless_valid_q <= transfer_go && !transfer_credit && !clear_i;
      grantless_queue_q <= transfer_queue;
      grantless_cells_q <= block_cells_t'(transfer_count);
    end
  end

  assign grant_settled_o = grant_settled_q;
  assign grantless_valid_o = grantless_valid_q;
  assign grantless_queue_o = grantless_queue_q;
  assign grantless_cells_o = grantless_cells_q;
  assign grantless_next_valid_o = grantless_next;
  assign grantless_next_queue_o = transfer_queue;

  // Per-queue counters
  pbm_tail_queue_state #(
      .CREDIT_BITS (CREDIT_BITS),
      .UNACKED_BITS(UNACKED_BITS)
  ) u_queue_state (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .clear_i                  (clear_i),
      .block_cells_i            (block_cells),
      .block_shift_i            (cfg_i.mode_cfg.block_shift),
      .grantless_i              (grantless),
      .writeback_active_i       (lazy_active_q),
      .above_hold_i             (above_hold_q),
      .flush_i                  (flush_i),
      .uncovered_i              (uncovered_i),
      .head_short_i             (head_short_i),
      .below_target_i           (below_target_i),
      .commit_valid_i           (commit_valid_i),
      .commit_queue_i           (commit_i.queue),
      .pick_valid_i             (pick_go),
      .pick_queue_i             (pick_queue),
      .restore_valid_i          (append_fail),
      .restore_queue_i          (rsp_queue),
      .transfer_valid_i         (transfer_go),
      .transfer_queue_i         (transfer_queue),
      .transfer_cells_i         (credit_t'(transfer_count)),
      .transfer_grantless_i     (!transfer_credit),
      .decision_valid_i         (decision_event),
      .decision_queue_i         (decide_queue),
      .decision_credit_i        (take_credit),
      .decision_unacked_i       (done_claim || done_retire),
      .decision_acked_set_i     (done_retire),
      .decision_acked_clear_i   (acked_clear),
      .grantless_done_valid_i   (grantless_done_valid),
      .grantless_done_queue_i   (grantless_done_queue),
      .detach_valid_i           (flush_detach_i),
      .detach_queue_i           (flush_i.queue),
      .writeback_read_queue_i   (writeback_pick_queue),
      .writeback_read_full_o    (writeback_read_full),
      .writeback_read_free_o    (writeback_read_free),
      .transfer_read_queue_i    (transfer_pick_queue),
      .transfer_read_unwritten_o(transfer_read_unwritten),
      .transfer_read_credit_o   (transfer_read_credit),
      .transfer_read_dram_o     (transfer_read_dram),
      .transfer_read_busy_o     (transfer_read_busy),
      .decision_read_queue_i    (decide_queue),
      .decision_read_acked_o    (decision_read_acked),
      .decision_read_unacked_o  (decision_read_unacked),
      .writeback_ready_o        (writeback_ready),
      .transfer_ready_o         (transfer_ready)
  );

  // Writeback and transfer picks
  pbm_tail_picks #(
      .CREDIT_BITS   (CREDIT_BITS),
      .RING_ENTRIES  (RING_ENTRIES),
      .BACKOFF_CYCLES(BACKOFF_CYCLES),
      .WRITE_AHEAD   (WRITE_AHEAD)
  ) u_picks (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .clear_i                  (clear_i),
      .block_cells_i            (block_cells),
      .grantless_i              (grantless),
      .writeback_active_i       (lazy_active_q),
      .above_high_i             (above_high_q),
      .flush_i                  (flush_i),
      .writeback_ready_i        (writeback_ready),
      .transfer_ready_i         (transfer_ready),
      .head_short_i             (head_short_i),
      .below_target_i           (below_target_i),
      .grant_valid_i            (grant_valid_i),
      .grant_queue_i            (grant_queue_i),
      .writeback_read_queue_o   (writeback_pick_queue),
      .writeback_read_full_i    (writeback_read_full),
      .writeback_read_free_i    (writeback_read_free),
      .transfer_read_queue_o    (transfer_pick_queue),
      .transfer_read_unwritten_i(transfer_read_unwritten),
      .transfer_read_credit_i   (transfer_read_credit),
      .transfer_read_dram_i     (transfer_read_dram),
      .transfer_read_busy_i     (transfer_read_busy),
      .decide_valid_i           (decide_valid),
      .decide_queue_i           (decide_queue),
      .credit_valid_i           (take_credit),
      .grant_deciding_i         (grant_deciding),
      .table_ready_i            (table_alloc_ready && copy_alloc_ready),
      .request_ready_i          (append_request_ready),
      .writes_stopped_i         (writes_stopped),
      .write_start_i            (write_start),
      .append_fail_i            (append_fail),
      .cell_job_ready_i         (transfer_job_ready),
      .cell_job_valid_i         (transfer_go),
      .cell_job_cells_i         (transfer_count),
      .cell_data_valid_i        (cell_data_valid),
      .ring_available_i         (ring_available),
      .pick_go_o                (pick_go),
      .pick_queue_o             (pick_queue),
      .transfer_go_o            (transfer_go),
      .transfer_queue_o         (transfer_queue),
      .transfer_count_o         (transfer_count),
      .transfer_credit_o        (transfer_credit),
      .grantless_next_o         (grantless_next),
      .match_o                  (pick_match),
      .idle_o                   (pick_idle)
  );

  // Grant and retirement decisions
  pbm_tail_decision #(
      .GRANT_ENTRIES(GRANT_ENTRIES),
      .RING_ENTRIES (RING_ENTRIES)
  ) u_decision (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .block_cells_i      (block_cells),
      .flush_i            (flush_i),
      .grant_valid_i      (grant_valid_i),
      .grant_queue_i      (grant_queue_i),
      .retire_valid_i     (retire_valid),
      .retire_ready_o     (retire_ready),
      .retire_index_i     (retire_index),
      .retire_queue_i     (retire_queue),
      .retire_page_i      (retire_page),
      .retire_block_i     (retire_block),
      .retire_error_i     (retire_error),
      .claim_query_queue_o(claim_query_queue),
      .claim_found_i      (claim_found),
      .claim_found_index_i(claim_found_index),
      .claim_check_ok_i   (claim_check_ok),
      .claimed_query_i    (claimed_query),
      .queue_acked_i      (decision_read_acked),
      .queue_unacked_i    (decision_read_unacked),
      .transfer_queue_i   (transfer_queue),
      .decision_room_i    (decision_room),
      .decision_room_two_i(decision_room_two),
      .ring_free_i        (ring_free),
      .decide_valid_o     (decide_valid),
      .decide_queue_o     (decide_queue),
      .decide_record_o    (decide_record),
      .decide_page_o      (decide_page),
      .decide_block_o     (decide_block),
      .decide_candidate_o (decide_candidate),
      .grant_deciding_o   (grant_deciding),
      .done_block_o       (done_block),
      .done_claim_o       (done_claim),
      .done_retire_o      (done_retire),
      .abort_retire_o     (abort_retire),
      .take_credit_o      (take_credit),
      .grant_settled_o    (grant_settled),
      .poison_o           (poison),
      .event_o            (decision_event),
      .acked_clear_o      (acked_clear),
      .match_o            (decision_match),
      .idle_o             (decision_idle)
  );

  // Write table
  pbm_write_table u_table (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (clear_i),
      .alloc_valid_i        (pick_go),
      .alloc_queue_i        (pick_queue),
      .alloc_ready_o        (table_alloc_ready),
      .alloc_index_o        (table_alloc_index),
      .append_valid_i       (rsp_append),
      .append_index_i       (rsp_record),
      .append_ok_i          (page_rsp_i.ok),
      .append_page_i        (page_rsp_i.page),
      .append_block_i       (page_rsp_i.block),
      .fill_valid_i         (fill_valid),
      .fill_index_i         (fill_index),
      .filled_o             (filled),
      .claim_query_queue_i  (claim_query_queue),
      .claim_found_o        (claim_found),
      .claim_found_index_o  (claim_found_index),
      .claim_check_index_i  (decide_candidate),
      .claim_check_queue_i  (decide_queue),
      .claim_check_ok_o     (claim_check_ok),
      .claim_valid_i        (done_claim),
      .claim_index_i        (decide_candidate),
      .claim_done_valid_i   (claim_done_valid),
      .claim_done_index_i   (claim_done_index),
      .claimed_query_index_i(decide_record),
      .claimed_query_o      (claimed_query),
      .write_cmd_valid_o    (write_cmd_valid_o),
      .write_cmd_ready_i    (write_cmd_ready_i),
      .write_cmd_o          (write_cmd_o),
      .write_cmd_record_o   (write_cmd_record),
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
      .retire_result_index_i(decide_record),
      .retire_result_acked_i(done_retire),
      .free_valid_o         (record_free),
      .detach_valid_i       (flush_detach_i),
      .detach_queue_i       (flush_i.queue),
      .match_queue_i        (flush_i.queue),
      .match_o              (table_match),
      .empty_o              (table_empty)
  );

  // Tail reads
  pbm_tail_reader #(
      .RING_ENTRIES    (RING_ENTRIES),
      .TRANSFER_ENTRIES(TRANSFER_ENTRIES),
      .WRITE_ENTRIES   (WRITE_ENTRIES)
  ) u_reader (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .block_cells_i      (block_cells),
      .write_job_valid_i  (append_ok),
      .write_job_record_i (rsp_record),
      .write_job_queue_i  (rsp_queue),
      .transfer_valid_i   (transfer_go),
      .transfer_ready_o   (transfer_job_ready),
      .transfer_queue_i   (transfer_queue),
      .transfer_base_i    (ring_base),
      .transfer_cells_i   (transfer_count),
      .write_start_o      (write_start),
      .tail_read_valid_o  (tail_read_valid_o),
      .tail_read_o        (tail_read_o),
      .tail_data_valid_i  (tail_data_valid_i),
      .tail_data_i        (tail_data_i),
      .fill_valid_o       (fill_valid),
      .fill_index_o       (fill_index),
      .write_data_valid_o (write_data_valid),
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

  // Every tail slot is freed by its pop
  assign tail_free_valid_o = 1'b0;
  assign tail_free_slot_o  = '0;

  // Block copies and write beats
  pbm_write_buffer #(
      .CELLS(COPY_CELLS)
  ) u_write_buffer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .block_cells_i     (block_cells),
      .alloc_valid_i     (pick_go),
      .alloc_record_i    (table_alloc_index),
      .alloc_ready_o     (copy_alloc_ready),
      .free_valid_i      (record_free),
      .push_valid_i      (write_data_valid),
      .push_record_i     (write_data_record),
      .push_beat_i       (write_data_beat),
      .push_tag_i        (write_data_tag),
      .push_data_i       (write_data),
      .filled_i          (filled),
      .command_valid_i   (write_cmd_valid_o && write_cmd_ready_i),
      .command_record_i  (write_cmd_record),
      .write_beat_valid_o(write_beat_valid_o),
      .write_beat_ready_i(write_beat_ready_i),
      .write_beat_o      (write_beat_o),
      .copy_valid_i      (copy_valid),
      .copy_record_i     (copy_record),
      .copy_beat_i       (copy_beat),
      .copy_ready_o      (copy_ready),
      .copy_hold_i       (copy_hold),
      .copy_tag_o        (copy_tag),
      .copy_data_o       (copy_data),
      .empty_o           (write_buffer_empty)
  );

  // Head appends
  assign ring_alloc_valid = done_block || done_claim || transfer_go;
  assign ring_alloc_kind = done_block ? APPEND_BLOCK : APPEND_CELL;
  assign ring_alloc_queue = (done_block || done_claim) ? decide_queue : transfer_queue;
  assign ring_alloc_cells = done_block ? ring_count_t'(1)
      : (done_claim ? ring_count_t'(block_cells) : transfer_count);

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
      .alloc_grantless_i     (transfer_go && !transfer_credit),
      .alloc_copy_i          (done_claim),
      .alloc_record_i        (decide_candidate),
      .alloc_base_o          (ring_base),
      .free_o                (ring_free),
      .spare_o               (ring_available),
      .cell_valid_i          (cell_data_valid),
      .cell_index_i          (cell_data_index),
      .cell_tag_i            (cell_data_tag),
      .cell_data_i           (cell_data),
      .block_valid_i         (rsp_block),
      .block_index_i         (rsp_index),
      .block_page_i          (page_rsp_i.page),
      .block_block_i         (page_rsp_i.block),
      .block_poison_i        (page_rsp_i.poison),
      .record_filled_i       (filled),
      .copy_valid_o          (copy_valid),
      .copy_record_o         (copy_record),
      .copy_beat_o           (copy_beat),
      .copy_ready_i          (copy_ready),
      .copy_hold_o           (copy_hold),
      .copy_tag_i            (copy_tag),
      .copy_data_i           (copy_data),
      .append_valid_o        (append_valid_o),
      .append_ready_i        (append_ready_i),
      .append_o              (append_o),
      .append_index_o        (append_index),
      .append_copy_o         (append_copy),
      .append_record_o       (append_record),
      .append_beat_o         (append_beat),
      .grantless_done_valid_o(grantless_done_valid),
      .grantless_done_queue_o(grantless_done_queue),
      .claim_done_valid_o    (claim_done_valid),
      .claim_done_index_o    (claim_done_index),
      .match_queue_i         (flush_i.queue),
      .match_o               (append_match),
      .empty_o               (append_empty)
  );

  // Page requests
  pbm_tail_page_requests #(
      .RING_ENTRIES    (RING_ENTRIES),
      .APPEND_ENTRIES  (APPEND_ENTRIES),
      .DECISION_ENTRIES(DECISION_ENTRIES),
      .TAG_ENTRIES     (TAG_ENTRIES)
  ) u_page_requests (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .append_valid_i     (pick_go),
      .append_ready_o     (append_request_ready),
      .append_queue_i     (pick_queue),
      .append_record_i    (table_alloc_index),
      .block_valid_i      (done_block),
      .claim_valid_i      (done_claim),
      .poison_valid_i     (poison),
      .decision_queue_i   (decide_queue),
      .decision_record_i  (decide_candidate),
      .decision_index_i   (ring_base),
      .poison_page_i      (decide_page),
      .poison_block_i     (decide_block),
      .decision_room_o    (decision_room),
      .decision_room_two_o(decision_room_two),
      .page_req_valid_o   (page_req_valid_o),
      .page_req_ready_i   (page_req_ready_i),
      .page_req_o         (page_req_o),
      .page_rsp_valid_i   (page_rsp_valid_i),
      .page_rsp_i         (page_rsp_i),
      .rsp_queue_o        (rsp_queue),
      .rsp_record_o       (rsp_record),
      .rsp_index_o        (rsp_index),
      .rsp_append_o       (rsp_append),
      .rsp_append_ok_o    (append_ok),
      .rsp_append_fail_o  (append_fail),
      .rsp_block_o        (rsp_block),
      .match_queue_i      (flush_i.queue),
      .match_o            (request_match),
      .idle_o             (request_idle)
  );

  // Flush quiet
  assign busy_for_flush = decision_match || request_match || table_match || reader_match
      || append_match || pick_match;

  // Idle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_quiet_q <= 1'b1;
      idle_q        <= 1'b1;
    end else begin
      flush_quiet_q <= !busy_for_flush;
      idle_q <= decision_idle && pick_idle && request_idle && table_empty && reader_idle && append_empty
          && write_buffer_empty && writeback_ready == '0 && transfer_ready == '0;
    end
  end

  assign flush_quiet_o = flush_quiet_q;
  assign idle_o = idle_q;

  // Assertions
  `PBM_ASSERT_NEVER(ring_overlap_a, (done_block || done_claim) && transfer_go)
  `PBM_ASSERT_NEVER(detach_busy_a, flush_detach_i && !flush_quiet_q)
  `PBM_ASSERT_KNOWN(write_cmd_valid_known_a, write_cmd_valid_o)

`ifndef SYNTHESIS
  // Cell order
  pbm_tail_writer_checker #(
      .RING_ENTRIES(RING_ENTRIES)
  ) u_checker (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (clear_i),
      .block_cells_i       (block_cells),
      .commit_valid_i      (commit_valid_i),
      .commit_queue_i      (commit_i.queue),
      .tail_read_valid_i   (tail_read_valid_o),
      .tail_read_i         (tail_read_o),
      .data_queue_i        (tail_data_i.queue),
      .write_valid_i       (write_data_valid),
      .write_record_i      (write_data_record),
      .write_beat_i        (write_data_beat),
      .cell_valid_i        (cell_data_valid),
      .cell_index_i        (cell_data_index),
      .cell_queue_i        (cell_data_queue),
      .append_ok_i         (append_ok),
      .append_record_i     (rsp_record),
      .append_page_i       (page_rsp_i.page),
      .append_block_i      (page_rsp_i.block),
      .block_valid_i       (rsp_block),
      .block_index_i       (rsp_index),
      .beat_valid_i        (write_beat_valid_o),
      .beat_ready_i        (write_beat_ready_i),
      .beat_last_i         (write_beat_o.last),
      .append_valid_i      (append_valid_o),
      .append_ready_i      (append_ready_i),
      .append_kind_i       (append_o.kind),
      .append_queue_i      (append_o.queue),
      .append_index_i      (append_index),
      .append_copy_i       (append_copy),
      .append_copy_record_i(append_record),
      .append_copy_beat_i  (append_beat),
      .detach_valid_i      (flush_detach_i),
      .detach_queue_i      (flush_i.queue)
  );
`endif

endmodule
