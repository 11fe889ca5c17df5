// Cell intake and tail lists

`include "pbm_assert.svh"

module pbm_ingress
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbm_cfg_t cfg_i,
    input logic     hold_i,
    input logic     clear_i,

    input  logic       s_axis_tvalid_i,
    output logic       s_axis_tready_o,
    input  cell_data_t s_axis_tdata_i,
    input  queue_t     s_axis_tdest_i,
    input  tag_t       s_axis_tuser_i,

    output logic    commit_valid_o,
    output commit_t commit_o,

    input  logic           tail_read_valid_i,
    input  tail_read_req_t tail_read_i,
    output logic           tail_data_valid_o,
    output tail_read_rsp_t tail_data_o,
    input  logic           tail_free_valid_i,
    input  slot_t          tail_free_slot_i,

    output slot_count_t tail_occupancy_o,
    output slot_count_t tail_high_water_o,
    input  logic        pages_exhausted_i,

    input logic   depart_valid_i,
    input queue_t depart_queue_i,

    input  queue_t       occupancy_queue_i,
    output queue_count_t occupancy_o,

    input  flush_state_t flush_i,
    input  logic         flush_detach_i,
    output logic         flush_quiet_o,

    output ingress_events_t events_o,
    output logic            idle_o
);

  typedef struct packed {
    tag_t       tag;
    cell_data_t data;
  } cell_word_t;

  // Accepted beat
  logic                  beat_valid_q;
  logic                  beat_flushing_q;
  queue_t                beat_queue_q;
  tag_t                  beat_tag_q;
  cell_data_t            beat_data_q;
  logic                  handshake;

  // Classification
  logic                  beat_invalid;
  logic                  beat_flushing;
  logic                  beat_store;
  drop_cause_e           drop_cause;

  // Commit and events
  logic                  commit_valid_q;
  commit_t               commit_q;
  ingress_events_t       events_q;

  // Slot allocation
  logic                  slot_valid;
  slot_t                 slot;
  logic                  free_valid;
  slot_t                 free_slot;
  logic            [1:0] release_valid_q;
  slot_t           [1:0] release_slot_q;
  logic                  reclaim_valid;
  slot_t                 reclaim_slot;
  logic                  slots_idle;

  // Tail reads
  logic                  cell_read_en;
  slot_t                 cell_read_slot;
  cell_word_t            cell_read_word;
  logic                  read_valid;
  queue_t                read_queue;
  slot_t                 read_slot;
  logic                  read_free;
  logic                  lists_watch_busy;
  logic                  lists_reclaim_idle;
  logic                  lists_empty;
  logic                  lists_busy;

  // Occupancy
  queue_count_t          committed_count;
  queue_count_t          departed_count;
  queue_count_t          occupancy_q;
  logic                  committed_idle;
  logic                  departed_idle;

  // Accept a beat
  // TREADY is low only in reset and during a mode change, and never looks at
  // TVALID.
  assign s_axis_tready_o = rst_ni && !hold_i;
  assign handshake = s_axis_tvalid_i && s_axis_tready_o;

  // Classify the beat
  assign beat_invalid = {1'b0, beat_queue_q} >= cfg_i.mode_cfg.num_queues;
  assign beat_flushing = beat_flushing_q;
  assign beat_store = beat_valid_q && !beat_invalid && !beat_flushing && slot_valid;

  always_comb begin
    if (beat_invalid) begin
      drop_cause = DROP_INVALID;
    end else if (beat_flushing) begin
      drop_cause = DROP_FLUSHING;
    end else if (pages_exhausted_i) begin
      drop_cause = DROP_BUFFER_FULL;
    end else begin
      drop_cause = DROP_TAIL_OVERFLOW;
    end
  end

  // Store the cell
  pbm_ram_1r1w #(
      .DEPTH(CELL_SLOTS),
      .WIDTH($bits(cell_word_t))
  ) u_cell_ram (
      .clk_i       (clk_i),
      .write_en_i  (beat_store),
      .write_addr_i(slot),
      .write_data_i({beat_tag_q, beat_data_q}),
      .read_en_i   (cell_read_en),
      .read_addr_i (cell_read_slot),
      .read_data_o (cell_read_word)
  );

  // Link the cell into its queue
  pbm_tail_lists u_lists (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .lookup_valid_i  (beat_store),
      .lookup_queue_i  (beat_queue_q),
      .append_valid_i  (commit_valid_q),
      .append_queue_i  (commit_q.queue),
      .append_slot_i   (commit_q.slot),
      .read_valid_i    (tail_read_valid_i),
      .read_i          (tail_read_i),
      .cell_read_en_o  (cell_read_en),
      .cell_read_slot_o(cell_read_slot),
      .read_valid_o    (read_valid),
      .read_queue_o    (read_queue),
      .read_slot_o     (read_slot),
      .read_free_o     (read_free),
      .detach_valid_i  (flush_detach_i),
      .detach_queue_i  (flush_i.queue),
      .reclaim_valid_o (reclaim_valid),
      .reclaim_slot_o  (reclaim_slot),
      .watch_queue_i   (flush_i.queue),
      .watch_busy_o    (lists_watch_busy),
      .reclaim_idle_o  (lists_reclaim_idle),
      .empty_o         (lists_empty),
      .busy_o          (lists_busy)
  );

  // Return freed slots
  // A free by tail_free is delayed to line up with a free by a read, which
  // is known when the read completes. The tail writer never sends both in
  // one cycle, so the two never meet.
  assign free_valid = (read_valid && read_free) || release_valid_q[1];
  assign free_slot  = release_valid_q[1] ? release_slot_q[1] : read_slot;

  pbm_tail_slots u_slots (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .alloc_valid_o  (slot_valid),
      .alloc_slot_o   (slot),
      .alloc_take_i   (beat_store),
      .free_valid_i   (free_valid),
      .free_slot_i    (free_slot),
      .reclaim_valid_i(reclaim_valid),
      .reclaim_slot_i (reclaim_slot),
      .occupancy_o    (tail_occupancy_o),
      .high_water_o   (tail_high_water_o),
      .idle_o         (slots_idle)
  );

  // Count cells per queue
  pbm_occupancy_counter u_committed (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .count_valid_i(commit_valid_q),
      .count_queue_i(commit_q.queue),
      .zero_valid_i (flush_detach_i),
      .zero_queue_i (flush_i.queue),
      .read_queue_i (occupancy_queue_i),
      .read_count_o (committed_count),
      .idle_o       (committed_idle)
  );

  pbm_occupancy_counter u_departed (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .count_valid_i(depart_valid_i),
      .count_queue_i(depart_queue_i),
      .zero_valid_i (flush_detach_i),
      .zero_queue_i (flush_i.queue),
      .read_queue_i (occupancy_queue_i),
      .read_count_o (departed_count),
      .idle_o       (departed_idle)
  );

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q    <= 1'b0;
      beat_flushing_q <= 1'b0;
      commit_valid_q  <= 1'b0;
      commit_q        <= '0;
      events_q        <= '0;
      release_valid_q <= '0;
      release_slot_q  <= '0;
      occupancy_q     <= '0;
    end else begin
      // Mark a beat accepted while its queue is being flushed
      beat_valid_q <= handshake;
      if (handshake) begin
        beat_flushing_q <= flush_i.active && (flush_i.queue == s_axis_tdest_i);
      end

      // Commit or drop it
      commit_valid_q <= beat_store;
      if (beat_store) begin
        commit_q.queue <= beat_queue_q;
        commit_q.slot  <= slot;
      end
      events_q.accepted   <= beat_valid_q;
      events_q.dropped    <= beat_valid_q && !beat_store;
      events_q.drop_cause <= drop_cause;

      release_valid_q     <= {release_valid_q[0], tail_free_valid_i};
      release_slot_q      <= {release_slot_q[0], tail_free_slot_i};
      occupancy_q         <= committed_count - departed_count;
    end
  end

  // Beat payload
  // Loaded only on a handshake and qualified by beat_valid_q.
  always_ff @(posedge clk_i) begin
    if (handshake) begin
      beat_queue_q <= s_axis_tdest_i;
      beat_tag_q   <= s_axis_tuser_i;
      beat_data_q  <= s_axis_tdata_i;
    end
  end

  // Outputs
  assign commit_valid_o = commit_valid_q;
  assign commit_o = commit_q;
  assign events_o = events_q;
  assign occupancy_o = occupancy_q;

  assign tail_data_valid_o = read_valid;
  assign tail_data_o.queue = read_queue;
  assign tail_data_o.slot = read_slot;
  assign tail_data_o.tag = cell_read_word.tag;
  assign tail_data_o.data = cell_read_word.data;

  // Report quiet for the flushed queue
  // Its beats are dropped at classification, so only a commit, a tail read
  // and the reclaim of an earlier flush can still be under way. The reclaim
  // must finish first because the walker takes one chain at a time.
  assign flush_quiet_o = !(commit_valid_q && (commit_q.queue == flush_i.queue))
      && !lists_watch_busy && lists_reclaim_idle;

  // Report idle
  // Idle means no beat or commit in the intake pipeline, no tail read in
  // flight, no cell in any tail list, no reclaim chain being returned and no
  // count or slot refill under way. Retained copies of cells already popped
  // belong to the tail writer and do not hold this flag low.
  assign idle_o = !beat_valid_q && !commit_valid_q && lists_empty && !lists_busy
      && lists_reclaim_idle && slots_idle && committed_idle && departed_idle
      && (release_valid_q == '0);

  // Unused configuration
  pbm_cfg_t unused_cfg;
  assign unused_cfg = cfg_i;

  // Assertions
  `PBM_ASSERT_KNOWN(tvalid_known_a, s_axis_tvalid_i)
  `PBM_ASSERT_KNOWN(hold_known_a, hold_i)
  `PBM_ASSERT_KNOWN(clear_known_a, clear_i)
  `PBM_ASSERT_KNOWN(tail_read_known_a, tail_read_valid_i)
  `PBM_ASSERT_KNOWN(tail_free_known_a, tail_free_valid_i)
  `PBM_ASSERT_KNOWN(depart_known_a, depart_valid_i)
  `PBM_ASSERT_KNOWN(detach_known_a, flush_detach_i)
  `PBM_ASSERT_KNOWN(tdest_known_a, s_axis_tvalid_i ? s_axis_tdest_i : '0)
  `PBM_ASSERT_KNOWN(commit_known_a, commit_valid_o ? commit_o : '0)
  `PBM_ASSERT_STABLE(s_axis_stable_a, s_axis_tvalid_i, s_axis_tready_o, {
                     s_axis_tdest_i, s_axis_tuser_i, s_axis_tdata_i})
  `PBM_ASSERT_NEVER(free_pair_a, tail_free_valid_i && tail_read_valid_i && tail_read_i.free_slot)
  `PBM_ASSERT_NEVER(free_clash_a, read_valid && read_free && release_valid_q[1])
  `PBM_ASSERT_NEVER(read_allocated_slot_a, beat_store && cell_read_en && (cell_read_slot == slot))
  `PBM_ASSERT_NEVER(detach_inactive_a, flush_detach_i && !flush_i.active)
  `PBM_ASSERT_NEVER(detach_not_quiet_a, flush_detach_i && !$past(flush_quiet_o))
  `PBM_ASSERT_NEVER(clear_busy_a, clear_i && (beat_valid_q || commit_valid_q || lists_busy))
  `PBM_ASSERT(drop_counted_a, events_q.dropped |-> events_q.accepted)

endmodule
