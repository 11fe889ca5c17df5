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
    output logic      read_id_available_o,

    output logic     landing_valid_o,
    output landing_t landing_o,

    output read_seq_t read_retired_o,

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
  localparam int unsigned OFFSET_BITS = $clog2(PAGE_BYTES);
  localparam int unsigned CELL_SHIFT = $clog2(CELL_BYTES);
  localparam int unsigned TABLE_BITS = MAX_BLOCK_CELLS * SLOT_BITS;
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_COUNT_BITS = $clog2(FIFO_DEPTH + 1);

  typedef logic [STAMP_BITS-1:0] stamp_t;
  typedef logic [FIFO_COUNT_BITS-1:0] fifo_count_t;
  typedef slot_t [MAX_BLOCK_CELLS-1:0] slot_list_t;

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

  typedef struct packed {
    axi_id_t    id;
    axi_addr_t  addr;
    logic [7:0] len;
  } address_entry_t;

  // Mode geometry
  beat_t last_beat;
  logic [7:0] burst_len;

  assign last_beat = beat_t'(block_cells_i - 1'b1);
  assign burst_len = 8'(block_cells_i - 1'b1);

  // Cycle stamp
  stamp_t now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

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

  logic [READ_IDS-1:0] free;
  logic [READ_IDS-1:0] available;
  logic [READ_IDS-1:0] retiring_q;
  logic [READ_IDS-1:0] expired;
  logic [READ_IDS-1:0] pending;
  logic [READ_IDS-1:0] timing;

  always_comb begin
    for (int unsigned i = 0; i < READ_IDS; i++) begin
      free[i] = state_q[i] == RECORD_FREE;
      available[i] = free[i] && !retiring_q[i];
      expired[i] = state_q[i] == RECORD_EXPIRED;
      pending[i] = !(state_q[i] inside {RECORD_FREE, RECORD_HELD});
      timing[i] = state_q[i] inside {RECORD_SHOWN, RECORD_ACTIVE, RECORD_BROKEN};
    end
  end

  // Pick a free record
  // A record is taken again only once its read has retired, so the
  // retirement ring never holds an ID twice.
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
  logic address_pop_valid;
  logic cmd_fire;
  address_entry_t address_entry;
  logic [OFFSET_BITS-1:0] block_offset;
  logic [DRAM_SPAN_BITS-1:0] span;

  assign read_id_available_o = !quarantine_i && (|available);
  assign read_cmd_ready_o = read_id_available_o && address_push_ready;
  assign cmd_fire = read_cmd_valid_i && read_cmd_ready_o;

  // Form the block address by shifts
  assign block_offset = OFFSET_BITS'(read_cmd_i.block) << (CELL_SHIFT + 32'(block_shift_i));
  assign span = (DRAM_SPAN_BITS'(read_cmd_i.page) << OFFSET_BITS) | DRAM_SPAN_BITS'(block_offset);
  assign address_entry.id = alloc_id;
  assign address_entry.addr = {dram_base_i, span};
  assign address_entry.len = burst_len;

  // Address channel
  address_entry_t address_head;
  fifo_count_t address_count;
  logic ar_shown_q;
  logic ar_show;
  logic ar_fire;

  assign m_axi_arvalid_o = address_pop_valid;
  assign ar_fire = m_axi_arvalid_o && m_axi_arready_i;
  assign ar_show = m_axi_arvalid_o && !ar_shown_q;

  pbm_fifo #(
      .T    (address_entry_t),
      .DEPTH(FIFO_DEPTH)
  ) u_address_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(cmd_fire),
      .push_ready_o(address_push_ready),
      .push_data_i (address_entry),
      .pop_valid_o (address_pop_valid),
      .pop_ready_i (m_axi_arready_i),
      .pop_data_o  (address_head),
      .count_o     (address_count)
  );

  assign m_axi_arid_o = address_head.id;
  assign m_axi_araddr_o = address_head.addr;
  assign m_axi_arlen_o = address_head.len;
  assign m_axi_arsize_o = AXI_SIZE_CELL;
  assign m_axi_arburst_o = AXI_BURST_INCR;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_shown_q <= 1'b0;
    end else begin
      ar_shown_q <= m_axi_arvalid_o && !m_axi_arready_i;
    end
  end

  // Beat capture
  logic r_valid_q;
  logic r_late_q;
  axi_id_t r_id_q;
  axi_resp_e r_resp_q;
  logic r_last_q;
  tag_t r_tag_q;
  cell_data_t r_data_q;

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

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i && m_axi_rready_o) begin
      r_tag_q  <= m_axi_ruser_i;
      r_data_q <= m_axi_rdata_i;
    end
  end

  // Check the beat against its record
  record_state_e r_state;
  beat_t r_beat;
  logic r_final;
  logic r_live;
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
    state_d  = state_q;
    beats_d  = beats_q;
    start_d  = start_q;
    queue_d  = queue_q;
    poison_d = poison_q;
    closed_d = closed_q;
    expire   = '0;

    for (int unsigned i = 0; i < READ_IDS; i++) begin
      // Take a record
      if (cmd_fire && (alloc_id == axi_id_t'(i))) begin
        state_d[i]  = RECORD_QUEUED;
        beats_d[i]  = '0;
        queue_d[i]  = read_cmd_i.queue;
        poison_d[i] = read_cmd_i.poison;
        closed_d[i] = 1'b0;
      end

      // Start the deadline and accept the address
      if (ar_show && (address_head.id == axi_id_t'(i))) begin
        start_d[i] = now_q;
        if (state_q[i] == RECORD_QUEUED) begin
          state_d[i] = RECORD_SHOWN;
        end
      end
      if (ar_fire && (address_head.id == axi_id_t'(i)) &&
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
      if (timing[i] && ((now_q - start_q[i]) == stamp_t'(EXPIRE_AGE)) &&
          (state_d[i] inside {RECORD_SHOWN, RECORD_ACTIVE, RECORD_BROKEN})) begin
        state_d[i] = RECORD_EXPIRED;
        expire[i]  = 1'b1;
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
      end
      poison_q <= '0;
      closed_q <= '0;
    end else begin
      state_q  <= state_d;
      beats_q  <= beats_d;
      start_q  <= start_d;
      queue_q  <= queue_d;
      poison_q <= poison_d;
      closed_q <= closed_d;
    end
  end

  // Landing table
  logic table_read;
  axi_id_t table_read_id;
  logic [TABLE_BITS-1:0] table_word;
  slot_list_t table_slots;

  assign table_read = r_keep || synth_go;
  assign table_read_id = r_keep ? r_id_q : synth_id;

  pbm_ram_1r1w #(
      .DEPTH(READ_IDS),
      .WIDTH(TABLE_BITS)
  ) u_landing_table (
      .clk_i       (clk_i),
      .write_en_i  (cmd_fire),
      .write_addr_i(alloc_id),
      .write_data_i(read_cmd_i.slots),
      .read_en_i   (table_read),
      .read_addr_i (table_read_id),
      .read_data_o (table_word)
  );

  assign table_slots = slot_list_t'(table_word);

  // Landing stage
  // Data and tag follow every captured beat, so their load enable comes from
  // a flop. A synthesized beat zeroes them at the output instead.
  logic land_valid_q;
  logic land_synth_q;
  beat_t land_beat_q;
  logic land_poison_q;
  tag_t land_tag_q;
  cell_data_t land_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q  <= 1'b0;
      land_synth_q  <= 1'b0;
      land_beat_q   <= '0;
      land_poison_q <= 1'b0;
    end else begin
      land_valid_q <= table_read;
      land_synth_q <= !r_keep;
      if (table_read) begin
        land_beat_q   <= r_keep ? r_beat : synth_beat;
        land_poison_q <= !r_keep || r_resp_q[1] || poison_q[r_id_q];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      land_tag_q  <= r_tag_q;
      land_data_q <= r_data_q;
    end
  end

  assign landing_valid_o = land_valid_q;
  assign landing_o.slot = table_slots[land_beat_q];
  assign landing_o.poison = land_poison_q;
  assign landing_o.tag = land_synth_q ? '0 : land_tag_q;
  assign landing_o.data = land_synth_q ? '0 : land_data_q;

  // Retire reads in acceptance order
  // A read completes with its last beat, from R or synthesized, in the cycle
  // the beat is looked up. Completions come in any order, at most one per
  // cycle. The ring head retires one cycle after its own completion at the
  // earliest, so the retired count moves only after the last beat has landed.
  localparam int unsigned RING_COUNT_BITS = $clog2(READ_IDS + 1);

  logic complete;
  axi_id_t complete_id;
  logic [READ_IDS-1:0] done_q;
  logic [READ_IDS-1:0] done_d;
  logic [READ_IDS-1:0] retiring_d;
  logic ring_ready;
  logic ring_valid;
  axi_id_t ring_head;
  logic [RING_COUNT_BITS-1:0] ring_count;
  logic retire;
  read_seq_t retired_q;

  assign complete = (r_keep && r_final) || (synth_go && synth_final);
  assign complete_id = table_read_id;
  assign retire = ring_valid && done_q[ring_head];

  pbm_fifo #(
      .T    (axi_id_t),
      .DEPTH(READ_IDS)
  ) u_retire_ring (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(cmd_fire),
      .push_ready_o(ring_ready),
      .push_data_i (alloc_id),
      .pop_valid_o (ring_valid),
      .pop_ready_i (retire),
      .pop_data_o  (ring_head),
      .count_o     (ring_count)
  );

  always_comb begin
    done_d = done_q;
    retiring_d = retiring_q;
    if (retire) begin
      done_d[ring_head] = 1'b0;
      retiring_d[ring_head] = 1'b0;
    end
    if (complete) begin
      done_d[complete_id] = 1'b1;
    end
    if (cmd_fire) begin
      retiring_d[alloc_id] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q     <= '0;
      retiring_q <= '0;
      retired_q  <= '0;
    end else begin
      done_q     <= done_d;
      retiring_q <= retiring_d;
      retired_q  <= retired_q + read_seq_t'(retire);
    end
  end

  assign read_retired_o = retired_q;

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
  assign idle_d = !(|pending) && !address_pop_valid && !r_valid_q && !land_valid_q &&
      !read_cmd_valid_i && !ring_valid;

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
  logic [READ_IDS-1:0] pending_outside;
  logic complete_open;
  logic unused_ring_ready;

  always_comb begin
    for (int unsigned i = 0; i < READ_IDS; i++) begin
      queued[i] = state_q[i] inside {RECORD_QUEUED, RECORD_SHOWN};
      beats_over[i] = pending[i] && (beats_q[i] > last_beat);
      pending_outside[i] = pending[i] && (!retiring_q[i] || done_q[i]);
    end
  end

  assign complete_open = !(state_d[complete_id] inside {RECORD_FREE, RECORD_HELD});
  assign unused_ring_ready = ring_ready;

  // Assertions
  `PBM_ASSERT_KNOWN(arvalid_known_a, m_axi_arvalid_o)
  `PBM_ASSERT_KNOWN(rvalid_known_a, m_axi_rvalid_i)
  `PBM_ASSERT_KNOWN(cmd_valid_known_a, read_cmd_valid_i)
  `PBM_ASSERT_KNOWN(landing_valid_known_a, landing_valid_o)
  `PBM_ASSERT_STABLE(ar_stable_a, m_axi_arvalid_o, m_axi_arready_i, {
                     m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o})
  `PBM_ASSERT_NEVER(ar_quarantine_a, quarantine_i && m_axi_arvalid_o)
  `PBM_ASSERT(alloc_free_a, cmd_fire |-> free[alloc_id])
  `PBM_ASSERT(alloc_retired_a, cmd_fire |-> !retiring_q[alloc_id])
  `PBM_ASSERT_NEVER(ring_overflow_a, cmd_fire && !ring_ready)
  `PBM_ASSERT(ring_count_a, 32'(ring_count) == $countones(retiring_q))
  `PBM_ASSERT(ring_head_member_a, ring_valid |-> retiring_q[ring_head])
  `PBM_ASSERT_NEVER(done_outside_a, |(done_q & ~retiring_q))
  `PBM_ASSERT_NEVER(pending_outside_a, |pending_outside)
  `PBM_ASSERT(complete_once_a, complete |-> retiring_q[complete_id] && !done_q[complete_id])
  `PBM_ASSERT_NEVER(complete_open_a, complete && complete_open)
  `PBM_ASSERT(retired_step_a, retired_q != $past(retired_q) |-> $past(retire))
  `PBM_ASSERT_KNOWN(retired_known_a, read_retired_o)
  `PBM_ASSERT(ar_unique_a, ar_show |-> state_q[m_axi_arid_o] == RECORD_QUEUED)
  `PBM_ASSERT(address_fifo_count_a, $countones(queued) <= int'(address_count))
  `PBM_ASSERT(landing_owner_a,
              table_read |-> state_q[table_read_id] == (r_keep ? RECORD_ACTIVE : RECORD_EXPIRED))
  `PBM_ASSERT_NEVER(table_collision_a, cmd_fire && table_read && (alloc_id == table_read_id))
  `PBM_ASSERT(expire_one_a, $onehot0(expire))
  `PBM_ASSERT_NEVER(beats_range_a, |beats_over)
  `PBM_ASSERT(geometry_stable_a, !idle_q |=> $stable(block_cells_i) && $stable(block_shift_i))
  `PBM_COVER(all_records_busy_c, !(|free))
  `PBM_COVER(read_expire_c, |expire)
  `PBM_COVER(held_released_c, r_live && (r_state == RECORD_HELD) && r_last_q)
  `PBM_COVER(synth_behind_r_c, (|expired) && r_keep)
  `PBM_COVER(retire_waits_c, ring_valid && !done_q[ring_head] && (|(done_q & retiring_q)))
  `PBM_COVER(ring_full_c, 32'(ring_count) == READ_IDS)

endmodule
