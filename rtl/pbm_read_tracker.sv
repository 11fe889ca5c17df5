// DRAM read channels, landing records and read deadlines

`include "pbm_assert.svh"

module pbm_read_tracker
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input block_cells_t       block_cells_i,
    input logic         [2:0] block_shift_i,
    input dram_base_t         dram_base_i,
    input logic               quarantine_i,

    output logic            m_axi_arvalid_o,
    input  logic            m_axi_arready_i,
    output axi_id_t         m_axi_arid_o,
    output axi_addr_t       m_axi_araddr_o,
    output logic      [7:0] m_axi_arlen_o,
    output logic      [2:0] m_axi_arsize_o,
    output logic      [1:0] m_axi_arburst_o,

    input  logic                        m_axi_rvalid_i,
    output logic                        m_axi_rready_o,
    input  axi_id_t                     m_axi_rid_i,
    input  logic    [AXI_DATA_BITS-1:0] m_axi_rdata_i,
    input  logic    [              1:0] m_axi_rresp_i,
    input  logic                        m_axi_rlast_i,
    input  logic    [AXI_USER_BITS-1:0] m_axi_ruser_i,

    input  logic      read_cmd_valid_i,
    output logic      read_cmd_ready_o,
    input  read_cmd_t read_cmd_i,
    output id_count_t read_ids_free_o,
    output logic      read_taken_o,

    output logic     landing_valid_o,
    output landing_t landing_o,

    output read_seq_t read_retired_o,

    input  time_base_t now_i,
    output logic       timing_o,

    input  queue_t         flush_queue_i,
    output logic           flush_quiet_o,
    output memory_events_t events_o,
    output logic           idle_o
);

  // Geometry and timing
  // A burst whose last beat is taken 144 cycles after ARVALID still lands,
  // and the record expires in the cycle after, when that beat would have
  // been processed.
  localparam int unsigned EXPIRE_AGE = READ_DEADLINE + READ_DEADLINE_GRACE + 1;
  localparam int unsigned STAMP_BITS = $clog2(EXPIRE_AGE + 1);
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_COUNT_BITS = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned RING_DEPTH = 2 * READ_IDS;
  localparam int unsigned POSITION_BITS = $clog2(RING_DEPTH);
  localparam int unsigned RING_COUNT_BITS = $clog2(RING_DEPTH + 1);

  typedef logic [STAMP_BITS-1:0] stamp_t;
  typedef logic [FIFO_COUNT_BITS-1:0] fifo_count_t;
  typedef logic [POSITION_BITS-1:0] position_t;

  // Captured R beat
  logic r_valid_q;
  logic r_late_q;
  axi_id_t r_id_q;
  axi_resp_e r_resp_q;
  logic r_last_q;

  // Record states
  // SHOWN records have ARVALID on the bus, and their deadline runs from
  // then. BROKEN bursts broke the contract and land nothing more. EXPIRED
  // records have their missing beats synthesized. HELD records only keep
  // their ID until a late burst with it ends.
  typedef enum logic [2:0] {
    RECORD_FREE    = 3'd0,
    RECORD_QUEUED  = 3'd1,
    RECORD_SHOWN   = 3'd2,
    RECORD_ACTIVE  = 3'd3,
    RECORD_BROKEN  = 3'd4,
    RECORD_EXPIRED = 3'd5,
    RECORD_HELD    = 3'd6
  } record_state_e;

  // Mode geometry
  beat_t last_beat;

  assign last_beat = beat_t'(block_cells_i - 1'b1);

  // Time base
  stamp_t now;

  assign now = stamp_t'(now_i);

  // Data ready
  // Responses are taken from the first cycle after reset, so one still in
  // flight from before the reset is seen and counted as late.
  assign m_axi_rready_o = rst_ni;

  // Records
  record_state_e state_q[READ_IDS];
  record_state_e state_d[READ_IDS];
  beat_t beats_q[READ_IDS];
  beat_t beats_d[READ_IDS];
  stamp_t start_q[READ_IDS];
  stamp_t start_d[READ_IDS];
  queue_t queue_q[READ_IDS];
  queue_t queue_d[READ_IDS];
  logic [READ_IDS-1:0] poison_q;
  logic [READ_IDS-1:0] poison_d;
  logic [READ_IDS-1:0] closed_q;
  logic [READ_IDS-1:0] closed_d;
  position_t position_q[READ_IDS];
  position_t position_d[READ_IDS];

  logic [READ_IDS-1:0] free;
  logic [READ_IDS-1:0] finishing;
  logic [READ_IDS-1:0] available;
  logic [READ_IDS-1:0] expired;
  logic [READ_IDS-1:0] pending;
  logic [READ_IDS-1:0] timing;
  logic [READ_IDS-1:0] r_select;
  logic r_live;

  // Release an ID with its last beat
  // The record whose last beat is being checked is offered again in the
  // same cycle. The check uses only that record's own flops and the decoded
  // beat ID, so no wide multiplexer lies on the path to the ready output.
  always_comb begin
    for (int unsigned i = 0; i < READ_IDS; i++) begin
      free[i] = state_q[i] == RECORD_FREE;
      r_select[i] = r_live && r_last_q && (r_id_q == axi_id_t'(i));
      finishing[i] = r_select[i] && (state_q[i] == RECORD_ACTIVE) && (beats_q[i] == last_beat);
      available[i] = free[i] || finishing[i];
      expired[i] = state_q[i] == RECORD_EXPIRED;
      pending[i] = !(state_q[i] inside {RECORD_FREE, RECORD_HELD});
      timing[i] = state_q[i] inside {RECORD_SHOWN, RECORD_ACTIVE, RECORD_BROKEN};
    end
  end

  // Deadlines run only while a record is pending
  assign timing_o = |pending;

  // Pick a free record
  axi_id_t alloc_id;

  always_comb begin
    alloc_id = '0;
    for (int i = READ_IDS - 1; i >= 0; i--) begin
      if (available[i]) begin
        alloc_id = axi_id_t'(i);
      end
    end
  end

  // Command intake
  logic address_push_ready;
  logic ring_room;
  logic id_available;
  position_t ring_position;
  logic cmd_fire;

  assign id_available = !quarantine_i && ring_room && (|available);
  assign read_cmd_ready_o = id_available && address_push_ready;
  assign cmd_fire = read_cmd_valid_i && read_cmd_ready_o;

  // Count the IDs free by the time a new decision's read arrives
  // An ID whose ARVALID has been shown for at least SOON_AGE cycles will
  // have its last beat checked within READ_ID_LEAD cycles of the next cycle,
  // when the memory keeps its contract. The count and the take pulse are
  // registered together, so both describe the same cycle.
  localparam stamp_t SOON_AGE = stamp_t'(READ_DEADLINE - READ_ID_LEAD);

  logic [READ_IDS-1:0] soon_free;
  id_count_t soon_count;
  id_count_t free_count_q;
  logic taken_q;

  always_comb begin
    soon_count = '0;
    for (int unsigned i = 0; i < READ_IDS; i++) begin
      soon_free[i] = free[i] ||
          ((state_q[i] inside {RECORD_SHOWN, RECORD_ACTIVE}) && ((now - start_q[i]) >= SOON_AGE));
      soon_count = soon_count + id_count_t'(soon_free[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= id_count_t'(READ_IDS);
      taken_q <= 1'b0;
    end else begin
      free_count_q <= soon_count;
      taken_q <= cmd_fire;
    end
  end

  assign read_ids_free_o = free_count_q;
  assign read_taken_o = taken_q;

  // Address channel
  fifo_count_t address_count;
  logic ar_show;
  logic ar_fire;

  pbm_read_address #(
      .DEPTH(FIFO_DEPTH)
  ) u_address (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .block_cells_i  (block_cells_i),
      .block_shift_i  (block_shift_i),
      .dram_base_i    (dram_base_i),
      .push_valid_i   (cmd_fire),
      .push_ready_o   (address_push_ready),
      .push_id_i      (alloc_id),
      .push_page_i    (read_cmd_i.page),
      .push_block_i   (read_cmd_i.block),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .show_o         (ar_show),
      .fire_o         (ar_fire),
      .count_o        (address_count)
  );

  // Capture each R beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_late_q  <= 1'b0;
      r_id_q    <= '0;
      r_resp_q  <= RESP_OKAY;
      r_last_q  <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid_i && m_axi_rready_o;
      r_late_q  <= quarantine_i;
      r_id_q    <= m_axi_rid_i;
      r_resp_q  <= axi_resp_e'(m_axi_rresp_i);
      r_last_q  <= m_axi_rlast_i;
    end
  end

  // Check the beat against its record
  record_state_e r_state;
  beat_t r_beat;
  logic r_final;
  logic r_keep;
  logic r_stray;
  logic r_late;

  assign r_state = state_q[r_id_q];
  assign r_beat  = beats_q[r_id_q];
  assign r_final = r_beat == last_beat;
  assign r_live  = r_valid_q && !r_late_q;
  assign r_keep  = r_live && (r_state == RECORD_ACTIVE) && (r_last_q == r_final);
  assign r_stray = r_live && !r_keep && !(r_state inside {RECORD_EXPIRED, RECORD_HELD});
  assign r_late  = r_valid_q && (r_late_q || (r_state inside {RECORD_EXPIRED, RECORD_HELD}));

  // Synthesize missing beats
  // Beats from R take the table read port first, so synthesis only
  // uses cycles in which no beat lands.
  axi_id_t synth_id;
  beat_t synth_beat;
  logic synth_go;
  logic synth_final;

  always_comb begin
    synth_id = '0;
    for (int i = READ_IDS - 1; i >= 0; i--) begin
      if (expired[i]) begin
        synth_id = axi_id_t'(i);
      end
    end
  end

  assign synth_go = (|expired) && !r_keep;
  assign synth_beat = beats_q[synth_id];
  assign synth_final = synth_beat == last_beat;

  // Record updates
  logic [READ_IDS-1:0] expire;

  always_comb begin
    state_d = state_q;
    beats_d = beats_q;
    start_d = start_q;
    queue_d = queue_q;
    poison_d = poison_q;
    closed_d = closed_q;
    position_d = position_q;
    expire = '0;

    for (int unsigned i = 0; i < READ_IDS; i++) begin
      // Start the deadline and accept the address
      if (ar_show && (m_axi_arid_o == axi_id_t'(i))) begin
        start_d[i] = now;
        if (state_q[i] == RECORD_QUEUED) begin
          state_d[i] = RECORD_SHOWN;
        end
      end
      if (ar_fire && (m_axi_arid_o == axi_id_t'(i)) &&
          (state_q[i] inside {RECORD_QUEUED, RECORD_SHOWN})) begin
        state_d[i] = RECORD_ACTIVE;
      end

      // Apply a beat from R
      if (r_live && (r_id_q == axi_id_t'(i))) begin
        case (state_q[i])
          RECORD_ACTIVE: begin
            if (r_keep && r_final) begin
              state_d[i] = RECORD_FREE;
            end else if (r_keep) begin
              beats_d[i] = beats_q[i] + 1'b1;
            end else begin
              state_d[i]  = RECORD_BROKEN;
              closed_d[i] = r_last_q;
            end
          end
          RECORD_BROKEN, RECORD_EXPIRED: begin
            closed_d[i] = closed_q[i] || r_last_q;
          end
          RECORD_HELD: begin
            if (r_last_q) begin
              state_d[i] = RECORD_FREE;
            end
          end
          default: begin
          end
        endcase
      end

      // Apply a synthesized beat
      if (synth_go && (synth_id == axi_id_t'(i))) begin
        beats_d[i] = beats_q[i] + 1'b1;
        if (synth_final) begin
          state_d[i] = closed_d[i] ? RECORD_FREE : RECORD_HELD;
        end
      end

      // Expire at the deadline
      if (timing[i] && ((now - start_q[i]) == stamp_t'(EXPIRE_AGE)) &&
          (state_d[i] inside {RECORD_SHOWN, RECORD_ACTIVE, RECORD_BROKEN})) begin
        state_d[i] = RECORD_EXPIRED;
        expire[i]  = 1'b1;
      end

      // Take a record, possibly the one whose last beat lands now
      if (cmd_fire && (alloc_id == axi_id_t'(i))) begin
        state_d[i]    = RECORD_QUEUED;
        beats_d[i]    = '0;
        queue_d[i]    = read_cmd_i.queue;
        poison_d[i]   = read_cmd_i.poison;
        closed_d[i]   = 1'b0;
        position_d[i] = ring_position;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < READ_IDS; i++) begin
        state_q[i] <= RECORD_FREE;
        beats_q[i] <= '0;
        start_q[i] <= '0;
        queue_q[i] <= '0;
        position_q[i] <= '0;
      end
      poison_q <= '0;
      closed_q <= '0;
    end else begin
      state_q    <= state_d;
      beats_q    <= beats_d;
      start_q    <= start_d;
      queue_q    <= queue_d;
      poison_q   <= poison_d;
      closed_q   <= closed_d;
      position_q <= position_d;
    end
  end

  // Landing
  logic table_read;
  axi_id_t table_read_id;

  assign table_read = r_keep || synth_go;
  assign table_read_id = r_keep ? r_id_q : synth_id;

  pbm_read_landing u_landing (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .capture_i      (m_axi_rvalid_i && m_axi_rready_o),
      .capture_data_i (m_axi_rdata_i),
      .capture_tag_i  (m_axi_ruser_i),
      .captured_i     (r_valid_q),
      .write_en_i     (cmd_fire),
      .write_id_i     (alloc_id),
      .write_slots_i  (read_cmd_i.slots),
      .lookup_valid_i (table_read),
      .lookup_id_i    (table_read_id),
      .lookup_synth_i (!r_keep),
      .lookup_beat_i  (r_keep ? r_beat : synth_beat),
      .lookup_poison_i(!r_keep || r_resp_q[1] || poison_q[r_id_q]),
      .landing_valid_o(landing_valid_o),
      .landing_o      (landing_o)
  );

  // Retire reads in acceptance order
  logic complete;
  logic ring_busy;
  logic [RING_COUNT_BITS-1:0] ring_count;

  assign complete = (r_keep && r_final) || (synth_go && synth_final);

  pbm_read_retire #(
      .DEPTH(RING_DEPTH)
  ) u_retire (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .accept_i           (cmd_fire),
      .accept_position_o  (ring_position),
      .room_o             (ring_room),
      .complete_i         (complete),
      .complete_position_i(position_q[table_read_id]),
      .busy_o             (ring_busy),
      .count_o            (ring_count),
      .read_retired_o     (read_retired_o)
  );

  // Events
  always_comb begin
    events_o = '0;
    events_o.read_burst = ar_fire;
    events_o.read_slverr = r_keep && (r_resp_q == RESP_SLVERR);
    events_o.read_decerr = r_keep && (r_resp_q == RESP_DECERR);
    events_o.contract_violation = r_stray;
    events_o.late_response = r_late;
    events_o.read_timeout = |expire;
  end

  // Flush and idle reports
  logic [READ_IDS-1:0] queue_match;
  logic queue_busy;
  logic quiet_q;
  logic idle_q;
  logic idle_d;

  always_comb begin
    for (int unsigned i = 0; i < READ_IDS; i++) begin
      queue_match[i] = pending[i] && (queue_q[i] == flush_queue_i);
    end
  end

  assign queue_busy = (|queue_match) || (read_cmd_valid_i && (read_cmd_i.queue == flush_queue_i));
  assign idle_d = !(|pending) && !m_axi_arvalid_o && !r_valid_q && !landing_valid_o &&
      !read_cmd_valid_i && !ring_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= 1'b1;
      idle_q  <= 1'b1;
    end else begin
      quiet_q <= !queue_busy;
      idle_q  <= idle_d;
    end
  end

  assign flush_quiet_o = quiet_q;
  assign idle_o = idle_q;

  // Assertion helpers
  logic [READ_IDS-1:0] queued;
  logic [READ_IDS-1:0] beats_over;
  logic complete_open;
  logic reused_now;

  always_comb begin
    for (int unsigned i = 0; i < READ_IDS; i++) begin
      queued[i] = state_q[i] inside {RECORD_QUEUED, RECORD_SHOWN};
      beats_over[i] = pending[i] && (beats_q[i] > last_beat);
    end
  end

  assign reused_now = cmd_fire && (alloc_id == table_read_id);
  assign complete_open = !reused_now && !(state_d[table_read_id] inside {RECORD_FREE, RECORD_HELD});

  // Assertions
  if (STAMP_BITS > TIME_BASE_BITS) begin : g_time_base_check
    $error("pbm_read_tracker: the time base is narrower than the read deadline");
  end

  `PBM_ASSERT_KNOWN(rvalid_known_a, m_axi_rvalid_i)
  `PBM_ASSERT_KNOWN(cmd_valid_known_a, read_cmd_valid_i)
  `PBM_ASSERT_NEVER(ar_quarantine_a, quarantine_i && m_axi_arvalid_o)
  `PBM_ASSERT(alloc_free_a, cmd_fire |-> available[alloc_id])
  `PBM_ASSERT(taken_after_command_a, read_taken_o |-> $past(cmd_fire))
  `PBM_ASSERT(alloc_reuse_a, cmd_fire && !free[alloc_id] |-> complete && r_keep && reused_now)
  `PBM_ASSERT(pending_in_ring_a, $countones(pending) <= int'(ring_count))
  `PBM_ASSERT_NEVER(complete_open_a, complete && complete_open)
  `PBM_ASSERT(ar_unique_a, ar_show |-> state_q[m_axi_arid_o] == RECORD_QUEUED)
  `PBM_ASSERT(address_fifo_count_a, $countones(queued) <= int'(address_count))
  `PBM_ASSERT(landing_owner_a,
              table_read |-> state_q[table_read_id] == (r_keep ? RECORD_ACTIVE : RECORD_EXPIRED))
  `PBM_ASSERT(expire_one_a, $onehot0(expire))
  `PBM_ASSERT_NEVER(beats_range_a, |beats_over)
  `PBM_ASSERT(geometry_stable_a, !idle_q |=> $stable(block_cells_i) && $stable(block_shift_i))
  `PBM_COVER(all_records_busy_c, !(|free))
  `PBM_COVER(reuse_at_last_beat_c, cmd_fire && !free[alloc_id])
  `PBM_COVER(ring_full_c, !ring_room && (|available))
  `PBM_COVER(read_expire_c, |expire)
  `PBM_COVER(held_released_c, r_live && (r_state == RECORD_HELD) && r_last_q)
  `PBM_COVER(synth_behind_r_c, (|expired) && r_keep)

endmodule
