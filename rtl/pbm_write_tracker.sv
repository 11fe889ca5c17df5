// DRAM write channels and write table

`include "pbm_assert.svh"

module pbm_write_tracker
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input block_cells_t       block_cells_i,
    input logic         [2:0] block_shift_i,
    input dram_base_t         dram_base_i,
    input logic               quarantine_i,

    output logic            m_axi_awvalid_o,
    input  logic            m_axi_awready_i,
    output axi_id_t         m_axi_awid_o,
    output axi_addr_t       m_axi_awaddr_o,
    output logic      [7:0] m_axi_awlen_o,
    output logic      [2:0] m_axi_awsize_o,
    output logic      [1:0] m_axi_awburst_o,

    output logic                     m_axi_wvalid_o,
    input  logic                     m_axi_wready_i,
    output logic [AXI_DATA_BITS-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_BITS-1:0] m_axi_wstrb_o,
    output logic                     m_axi_wlast_o,
    output logic [AXI_USER_BITS-1:0] m_axi_wuser_o,

    input  logic          m_axi_bvalid_i,
    output logic          m_axi_bready_o,
    input  axi_id_t       m_axi_bid_i,
    input  logic    [1:0] m_axi_bresp_i,

    input  logic        write_cmd_valid_i,
    output logic        write_cmd_ready_o,
    input  write_cmd_t  write_cmd_i,
    input  logic        write_beat_valid_i,
    output logic        write_beat_ready_o,
    input  write_beat_t write_beat_i,
    output logic        write_rsp_valid_o,
    output write_rsp_t  write_rsp_o,

    input  time_base_t now_i,
    output logic       timing_o,

    input  queue_t         flush_queue_i,
    output logic           flush_quiet_o,
    output memory_events_t events_o,
    output logic           idle_o
);

  // Geometry and timing
  localparam int unsigned TIMEOUT_AGE = WRITE_RESP_DEADLINE + WRITE_RESP_GRACE + 1;
  localparam int unsigned STAMP_BITS = $clog2(TIMEOUT_AGE + 2);
  localparam int unsigned OFFSET_BITS = $clog2(PAGE_BYTES);
  localparam int unsigned CELL_SHIFT = $clog2(CELL_BYTES);
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_COUNT_BITS = $clog2(FIFO_DEPTH + 1);

  typedef logic [STAMP_BITS-1:0] stamp_t;
  typedef logic [WRITE_INDEX_BITS-1:0] record_t;
  typedef logic [WRITE_INDEX_BITS:0] pointer_t;
  typedef logic [FIFO_COUNT_BITS-1:0] fifo_count_t;

  typedef struct packed {
    axi_addr_t  addr;
    logic [7:0] len;
  } address_entry_t;

  typedef struct packed {
    page_t       page;
    page_block_t block;
  } block_key_t;

  localparam pointer_t RECORD_LIMIT = pointer_t'(WRITE_RECORDS);

  // Mode geometry
  beat_t last_beat;
  logic [7:0] burst_len;

  assign last_beat = beat_t'(block_cells_i - 1'b1);
  assign burst_len = 8'(block_cells_i - 1'b1);

  // Time base
  // The response deadline needs fewer bits than the shared count.
  stamp_t now;
  logic   unused_now;

  assign now = stamp_t'(now_i);
  assign unused_now = ^now_i[TIME_BASE_BITS-1:STAMP_BITS];

  // Response ready
  // Responses are taken from the first cycle after reset, so one still in
  // flight from before the reset is seen and counted as late.
  assign m_axi_bready_o = rst_ni;

  // Table pointers
  // Records are taken at tail_q, receive their beats at beat_q, leave on AW
  // at aw_q and on W at wlast_q, and retire at head_q. A record's ring index
  // is its AWID.
  pointer_t tail_q;
  pointer_t tail_d;
  pointer_t beat_q;
  pointer_t beat_d;
  pointer_t aw_q;
  pointer_t aw_d;
  pointer_t wlast_q;
  pointer_t wlast_d;
  pointer_t head_q;
  pointer_t head_d;
  pointer_t record_count;
  logic stopped_q;
  logic stopped_d;

  assign record_count = tail_q - head_q;

  record_t tail_index;
  record_t aw_index;
  record_t wlast_index;
  record_t head_index;

  assign tail_index = record_t'(tail_q);
  assign aw_index = record_t'(aw_q);
  assign wlast_index = record_t'(wlast_q);
  assign head_index = record_t'(head_q);

  // Command intake
  // A command is taken no earlier than its second cycle on offer, once the
  // registered block compare has seen it. The compare then knows every
  // earlier record, because none can be taken in between.
  logic address_push_ready;
  logic address_pop_valid;
  logic cmd_fire;
  logic cmd_held_q;
  logic block_busy_q;
  address_entry_t address_entry;
  logic [OFFSET_BITS-1:0] block_offset;
  logic [DRAM_SPAN_BITS-1:0] span;
  block_key_t cmd_key;

  assign write_cmd_ready_o = !quarantine_i && !stopped_q && (record_count != RECORD_LIMIT) &&
      address_push_ready && cmd_held_q && !block_busy_q;
  assign cmd_fire = write_cmd_valid_i && write_cmd_ready_o;

  // Form the block address by shifts
  assign block_offset = OFFSET_BITS'(write_cmd_i.block) << (CELL_SHIFT + 32'(block_shift_i));
  assign span = (DRAM_SPAN_BITS'(write_cmd_i.page) << OFFSET_BITS) | DRAM_SPAN_BITS'(block_offset);
  assign address_entry.addr = {dram_base_i, span};
  assign address_entry.len = burst_len;
  assign cmd_key.page = write_cmd_i.page;
  assign cmd_key.block = write_cmd_i.block;

  // Address channel
  address_entry_t address_head;
  fifo_count_t address_count;
  logic aw_fire;

  assign m_axi_awvalid_o = address_pop_valid;
  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;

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
      .pop_ready_i (m_axi_awready_i),
      .pop_data_o  (address_head),
      .count_o     (address_count)
  );

  assign m_axi_awid_o = axi_id_t'(aw_index);
  assign m_axi_awaddr_o = address_head.addr;
  assign m_axi_awlen_o = address_head.len;
  assign m_axi_awsize_o = AXI_SIZE_CELL;
  assign m_axi_awburst_o = AXI_BURST_INCR;

  // Beat intake
  // Beats are taken only for commands already accepted, and the burst
  // boundary comes from the mode, so W always matches AWLEN.
  beat_t beat_index_q;
  beat_t beat_index_d;
  logic beat_push_ready;
  logic beat_pop_valid;
  logic beat_fire;
  logic beat_final;
  write_beat_t beat_entry;

  assign write_beat_ready_o = !quarantine_i && (beat_q != tail_q) && beat_push_ready;
  assign beat_fire = write_beat_valid_i && write_beat_ready_o;
  assign beat_final = beat_index_q == last_beat;
  assign beat_entry.last = beat_final;
  assign beat_entry.tag = write_beat_i.tag;
  assign beat_entry.data = write_beat_i.data;

  always_comb begin
    beat_index_d = beat_index_q;
    beat_d = beat_q;
    if (beat_fire) begin
      if (beat_final) begin
        beat_index_d = '0;
        beat_d = beat_q + 1'b1;
      end else begin
        beat_index_d = beat_index_q + 1'b1;
      end
    end
  end

  // Data channel
  write_beat_t beat_head;
  fifo_count_t beat_count;
  logic w_fire;
  logic wlast_fire;

  assign m_axi_wvalid_o = beat_pop_valid;
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign wlast_fire = w_fire && beat_head.last;

  pbm_fifo #(
      .T    (write_beat_t),
      .DEPTH(FIFO_DEPTH)
  ) u_beat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(beat_fire),
      .push_ready_o(beat_push_ready),
      .push_data_i (beat_entry),
      .pop_valid_o (beat_pop_valid),
      .pop_ready_i (m_axi_wready_i),
      .pop_data_o  (beat_head),
      .count_o     (beat_count)
  );

  assign m_axi_wdata_o = beat_head.data;
  assign m_axi_wstrb_o = '1;
  assign m_axi_wlast_o = beat_head.last;
  assign m_axi_wuser_o = beat_head.tag;

  // Records
  logic [WRITE_RECORDS-1:0] live_q;
  logic [WRITE_RECORDS-1:0] live_d;
  logic [WRITE_RECORDS-1:0] aw_done_q;
  logic [WRITE_RECORDS-1:0] aw_done_d;
  logic [WRITE_RECORDS-1:0] w_done_q;
  logic [WRITE_RECORDS-1:0] w_done_d;
  logic [WRITE_RECORDS-1:0] responded_q;
  logic [WRITE_RECORDS-1:0] responded_d;
  logic [WRITE_RECORDS-1:0] late_owed_q;
  logic [WRITE_RECORDS-1:0] late_owed_d;
  axi_resp_e resp_q[WRITE_RECORDS];
  axi_resp_e resp_d[WRITE_RECORDS];
  queue_t queue_q[WRITE_RECORDS];
  queue_t queue_d[WRITE_RECORDS];
  block_key_t key_q[WRITE_RECORDS];
  block_key_t key_d[WRITE_RECORDS];
  stamp_t stamp_q[WRITE_RECORDS];
  stamp_t stamp_d[WRITE_RECORDS];

  // Response capture
  // A B may only follow the last W beat, so whether its record was armed is
  // taken from the flags before this cycle's handshakes. A record live in
  // this cycle cannot be replaced before the next, so the flags still belong
  // to the record that is matched then.
  logic b_valid_q;
  logic b_late_q;
  logic b_armed_q;
  axi_id_t b_id_q;
  axi_resp_e b_resp_q;
  record_t b_record;

  assign b_record = record_t'(m_axi_bid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_late_q  <= 1'b0;
      b_armed_q <= 1'b0;
      b_id_q    <= '0;
      b_resp_q  <= RESP_OKAY;
    end else begin
      b_valid_q <= m_axi_bvalid_i && m_axi_bready_o;
      b_late_q  <= quarantine_i;
      b_armed_q <= live_q[b_record] && aw_done_q[b_record] && w_done_q[b_record];
      b_id_q    <= m_axi_bid_i;
      b_resp_q  <= axi_resp_e'(m_axi_bresp_i);
    end
  end

  // Classify the response
  record_t b_index;
  logic b_live;
  logic b_match;
  logic b_late;
  logic b_violation;

  assign b_index = record_t'(b_id_q);
  assign b_live = b_valid_q && !b_late_q;
  assign b_match = b_live && live_q[b_index] && b_armed_q && !responded_q[b_index];
  assign b_late = b_live && !b_match && late_owed_q[b_index];
  assign b_violation = b_live && !b_match && !b_late;

  // Retire the oldest record
  // Stamps rise by at least one cycle from record to record and one record
  // retires per cycle, so the oldest unanswered record is at the head by
  // its own deadline, and only the head is timed.
  logic   head_live;
  logic   head_armed;
  logic   head_answer;
  stamp_t head_age;
  logic   expire;
  logic   retire;

  assign head_live = record_count != '0;
  assign head_armed = head_live && aw_done_q[head_index] && w_done_q[head_index];
  assign head_answer = b_match && (b_index == head_index);
  assign head_age = now - stamp_q[head_index];
  assign expire = head_armed && !responded_q[head_index] && !head_answer &&
      (head_age >= stamp_t'(TIMEOUT_AGE));
  assign retire = (head_live && responded_q[head_index]) || head_answer || expire;

  // Deadlines run only while a record is live
  assign timing_o = head_live;

  always_comb begin
    tail_d = tail_q;
    aw_d = aw_q;
    wlast_d = wlast_q;
    head_d = head_q;
    stopped_d = stopped_q || expire;
    live_d = live_q;
    aw_done_d = aw_done_q;
    w_done_d = w_done_q;
    responded_d = responded_q;
    late_owed_d = late_owed_q;
    resp_d = resp_q;
    queue_d = queue_q;
    key_d = key_q;
    stamp_d = stamp_q;

    // Take a record
    if (cmd_fire) begin
      tail_d = tail_q + 1'b1;
      live_d[tail_index] = 1'b1;
      aw_done_d[tail_index] = 1'b0;
      w_done_d[tail_index] = 1'b0;
      responded_d[tail_index] = 1'b0;
      queue_d[tail_index] = write_cmd_i.queue;
      key_d[tail_index] = cmd_key;
    end

    // Stamp the address and the last beat
    if (aw_fire) begin
      aw_d = aw_q + 1'b1;
      aw_done_d[aw_index] = 1'b1;
      stamp_d[aw_index] = now;
    end
    if (wlast_fire) begin
      wlast_d = wlast_q + 1'b1;
      w_done_d[wlast_index] = 1'b1;
      stamp_d[wlast_index] = now;
    end

    // Record the response
    if (b_match) begin
      responded_d[b_index] = 1'b1;
      resp_d[b_index] = b_resp_q;
    end
    if (b_late) begin
      late_owed_d[b_index] = 1'b0;
    end

    // Retire the oldest
    if (retire) begin
      head_d = head_q + 1'b1;
      live_d[head_index] = 1'b0;
    end
    if (expire) begin
      late_owed_d[head_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      beat_q <= '0;
      aw_q <= '0;
      wlast_q <= '0;
      head_q <= '0;
      stopped_q <= 1'b0;
      beat_index_q <= '0;
      live_q <= '0;
      aw_done_q <= '0;
      w_done_q <= '0;
      responded_q <= '0;
      late_owed_q <= '0;
      for (int unsigned i = 0; i < WRITE_RECORDS; i++) begin
        resp_q[i]  <= RESP_OKAY;
        queue_q[i] <= '0;
        key_q[i]   <= '0;
        stamp_q[i] <= '0;
      end
    end else begin
      tail_q <= tail_d;
      beat_q <= beat_d;
      aw_q <= aw_d;
      wlast_q <= wlast_d;
      head_q <= head_d;
      stopped_q <= stopped_d;
      beat_index_q <= beat_index_d;
      live_q <= live_d;
      aw_done_q <= aw_done_d;
      w_done_q <= w_done_d;
      responded_q <= responded_d;
      late_owed_q <= late_owed_d;
      resp_q <= resp_d;
      queue_q <= queue_d;
      key_q <= key_d;
      stamp_q <= stamp_d;
    end
  end

  // Hold a write to a busy block
  // AXI orders nothing between IDs, so a write to the block of an earlier
  // write still waiting for its B waits for that B.
  logic [WRITE_RECORDS-1:0] unanswered;
  logic [WRITE_RECORDS-1:0] same_block;

  assign unanswered = live_q & ~responded_q;

  always_comb begin
    for (int unsigned i = 0; i < WRITE_RECORDS; i++) begin
      same_block[i] = key_q[i] == cmd_key;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_held_q   <= 1'b0;
      block_busy_q <= 1'b0;
    end else begin
      cmd_held_q   <= write_cmd_valid_i && !write_cmd_ready_o;
      block_busy_q <= (unanswered & same_block) != '0;
    end
  end

  // Responses to the tail writer
  // A timed-out block carries SLVERR as well, so it is never taken as
  // written.
  write_rsp_t rsp_d;
  write_rsp_t rsp_q;
  logic rsp_valid_q;

  always_comb begin
    rsp_d.timeout = expire;
    rsp_d.resp = RESP_SLVERR;
    if (responded_q[head_index]) begin
      rsp_d.resp = resp_q[head_index];
    end else if (head_answer) begin
      rsp_d.resp = b_resp_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      rsp_valid_q <= retire;
      if (retire) begin
        rsp_q <= rsp_d;
      end
    end
  end

  assign write_rsp_valid_o = rsp_valid_q;
  assign write_rsp_o = rsp_q;

  // Events
  always_comb begin
    events_o = '0;
    events_o.write_burst = aw_fire;
    events_o.write_slverr = b_match && (b_resp_q == RESP_SLVERR);
    events_o.write_decerr = b_match && (b_resp_q == RESP_DECERR);
    events_o.contract_violation = b_violation;
    events_o.late_response = (b_valid_q && b_late_q) || b_late;
    events_o.write_timeout = expire;
  end

  // Flush and idle reports
  logic [WRITE_RECORDS-1:0] queue_match;
  logic queue_busy;
  logic quiet_q;
  logic idle_q;
  logic idle_d;

  always_comb begin
    for (int unsigned i = 0; i < WRITE_RECORDS; i++) begin
      queue_match[i] = live_q[i] && (queue_q[i] == flush_queue_i);
    end
  end

  assign queue_busy = (|queue_match) || (write_cmd_valid_i && (write_cmd_i.queue == flush_queue_i));
  assign idle_d = !head_live && !address_pop_valid && !beat_pop_valid && !b_valid_q &&
      !rsp_valid_q && !write_cmd_valid_i && !write_beat_valid_i;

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

  // AXI beat count on W
  beat_t axi_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_beat_q <= '0;
    end else if (w_fire) begin
      axi_beat_q <= m_axi_wlast_o ? '0 : axi_beat_q + 1'b1;
    end
  end

  // Assertions
  if (WRITE_RECORDS != (1 << WRITE_INDEX_BITS)) begin : g_records_check
    $error("pbm_write_tracker: WRITE_RECORDS must be a power of two");
  end
  if (WRITE_INDEX_BITS != AXI_ID_BITS) begin : g_id_check
    $error("pbm_write_tracker: a record index must fill the AXI ID");
  end
  if (STAMP_BITS > TIME_BASE_BITS) begin : g_time_base_check
    $error("pbm_write_tracker: the time base is narrower than the response deadline");
  end

  logic [WRITE_RECORDS-1:0] live_span;
  logic [WRITE_RECORDS-1:0] armed;

  always_comb begin
    for (int unsigned i = 0; i < WRITE_RECORDS; i++) begin
      record_t offset;
      offset = record_t'(i) - head_index;
      live_span[i] = {1'b0, offset} < record_count;
    end
  end

  assign armed = aw_done_q & w_done_q;

  `PBM_ASSERT_KNOWN(awvalid_known_a, m_axi_awvalid_o)
  `PBM_ASSERT_KNOWN(wvalid_known_a, m_axi_wvalid_o)
  `PBM_ASSERT_KNOWN(bvalid_known_a, m_axi_bvalid_i)
  `PBM_ASSERT_KNOWN(cmd_valid_known_a, write_cmd_valid_i)
  `PBM_ASSERT_KNOWN(beat_valid_known_a, write_beat_valid_i)
  `PBM_ASSERT_STABLE(aw_stable_a, m_axi_awvalid_o, m_axi_awready_i, {
                     m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o})
  `PBM_ASSERT_STABLE(w_stable_a, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                  m_axi_wlast_o, m_axi_wuser_o})
  `PBM_ASSERT(w_burst_length_a, w_fire |-> m_axi_wlast_o == (axi_beat_q == last_beat))
  `PBM_ASSERT(beat_last_a, beat_fire |-> write_beat_i.last == beat_final)
  `PBM_ASSERT_NEVER(aw_quarantine_a, quarantine_i && m_axi_awvalid_o)
  `PBM_ASSERT_NEVER(w_quarantine_a, quarantine_i && m_axi_wvalid_o)

  // Ring order
  `PBM_ASSERT(record_count_a, record_count <= RECORD_LIMIT)
  `PBM_ASSERT(live_span_a, live_q == live_span)
  `PBM_ASSERT(aw_order_a, (aw_q - head_q) <= record_count)
  `PBM_ASSERT(wlast_order_a, (wlast_q - head_q) <= (beat_q - head_q))
  `PBM_ASSERT(beat_order_a, (beat_q - head_q) <= record_count)
  `PBM_ASSERT(address_fifo_count_a, pointer_t'(address_count) == tail_q - aw_q)
  `PBM_ASSERT(beat_fifo_count_a, beat_count != '0 |-> (wlast_q != beat_q) || (beat_index_q != '0))
  `PBM_ASSERT(stopped_sticky_a, stopped_q |=> stopped_q)
  `PBM_ASSERT_NEVER(cmd_after_stop_a, stopped_q && write_cmd_ready_o)

  // Block hold
  logic two_unanswered;

  always_comb begin
    two_unanswered = 1'b0;
    for (int unsigned i = 0; i < WRITE_RECORDS; i++) begin
      for (int unsigned j = i + 1; j < WRITE_RECORDS; j++) begin
        two_unanswered = two_unanswered ||
            (unanswered[i] && unanswered[j] && (key_q[i] == key_q[j]));
      end
    end
  end

  `PBM_ASSERT(cmd_stable_a,
              write_cmd_valid_i && !write_cmd_ready_o |=> !write_cmd_valid_i || $stable(write_cmd_i
                                                                                           ))
  `PBM_ASSERT_NEVER(cmd_block_busy_a, cmd_fire && ((unanswered & same_block) != '0))
  `PBM_ASSERT_NEVER(two_unanswered_a, two_unanswered)

  // IDs and responses
  `PBM_ASSERT(aw_id_free_a, m_axi_awvalid_o |-> live_q[aw_index] && !aw_done_q[aw_index])
  `PBM_ASSERT(b_match_record_a,
              b_match |-> live_q[b_index] && armed[b_index] && !responded_q[b_index])
  `PBM_ASSERT_NEVER(response_unarmed_a, (live_q & responded_q & ~armed) != '0)
  `PBM_ASSERT_NEVER(late_owed_live_a, (late_owed_q & live_q) != '0)
  `PBM_ASSERT_NEVER(retire_empty_a, retire && !live_q[head_index])
  `PBM_ASSERT_NEVER(expire_answered_a, expire && (responded_q[head_index] || head_answer))

  // Response deadline of every unanswered record
  for (genvar i = 0; i < WRITE_RECORDS; i++) begin : g_deadline
    stamp_t age;

    assign age = now - stamp_q[i];

    `PBM_ASSERT(age_bound_a,
                live_q[i] && armed[i] && !responded_q[i] |-> age <= stamp_t'(TIMEOUT_AGE))
  end

  `PBM_ASSERT(geometry_stable_a, !idle_q |=> $stable(block_cells_i) && $stable(block_shift_i))
  `PBM_COVER(table_full_c, record_count == RECORD_LIMIT)
  `PBM_COVER(write_timeout_c, expire)
  `PBM_COVER(answer_after_stop_c, stopped_q && b_match)
  `PBM_COVER(out_of_order_c, b_match && (b_index != head_index))
  `PBM_COVER(late_after_timeout_c, b_late)
  `PBM_COVER(block_held_c, write_cmd_valid_i && cmd_held_q && block_busy_q && !stopped_q)
  `PBM_COVER(w_leads_aw_c, wlast_fire && !aw_done_q[wlast_index] && !aw_fire)

endmodule
