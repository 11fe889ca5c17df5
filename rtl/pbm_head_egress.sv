// Head lists and fixed-delay egress

`include "pbm_assert.svh"

module pbm_head_egress
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbm_cfg_t cfg_i,
    input logic     clear_i,

    input  logic         append_valid_i,
    output logic         append_ready_o,
    input  head_append_t append_i,

    output logic      read_cmd_valid_o,
    input  logic      read_cmd_ready_i,
    output read_cmd_t read_cmd_o,

    input logic     landing_valid_i,
    input landing_t landing_i,

    input logic  exit_valid_i,
    input exit_t exit_i,

    output logic advance_o,

    output logic       m_axis_tvalid_o,
    input  logic       m_axis_tready_i,
    output cell_data_t m_axis_tdata_o,
    output queue_t     m_axis_tdest_o,
    output out_user_t  m_axis_tuser_o,

    output slot_count_t head_occupancy_o,
    output slot_count_t head_high_water_o,
    output logic [MAX_QUEUES-1:0] head_short_o,

    output logic   depart_valid_o,
    output queue_t depart_queue_o,

    input  flush_state_t flush_i,
    input  logic         flush_detach_i,
    output logic         flush_quiet_o,

    output egress_events_t events_o,
    output logic           idle_o
);

  localparam int unsigned HALF_SLOTS = CELL_SLOTS / 2;
  localparam int unsigned INDEX_BITS = SLOT_BITS - 1;
  localparam int unsigned READ_CMD_DEPTH = 4;
  localparam int unsigned READ_CMD_COUNT_BITS = $clog2(READ_CMD_DEPTH + 1);

  typedef logic [INDEX_BITS-1:0] index_t;

  // Configuration
  block_cells_t block_cells;
  slot_count_t block_slots;
  beat_t last_beat;
  logic unused_cfg;

  assign block_cells = cfg_i.mode_cfg.block_cells;
  assign block_slots = slot_count_t'(block_cells);
  assign last_beat = beat_t'(block_cells - 1'b1);

  // Tie off the fields that only other units use
  assign unused_cfg = ^{cfg_i.mode, cfg_i.mode_cfg.policy, cfg_i.mode_cfg.block_shift,
                        cfg_i.mode_cfg.page_blocks, cfg_i.mode_cfg.delay_entries,
                        cfg_i.lazy_threshold, cfg_i.high_watermark, cfg_i.dram_base,
                        cfg_i.page_limit};

  // Slot allocator
  logic [1:0] cell_valid;
  slot_t [1:0] cell_slots;
  logic prefer_half;
  logic group_ready;
  slot_t [MAX_BLOCK_CELLS-1:0] group_slots;
  logic [1:0] fill_valid;
  slot_t [1:0] fill_slots;
  logic [1:0] slots_link_write_en;
  index_t [1:0] slots_link_write_addr;
  slot_t [1:0] slots_link_write_data;
  logic [1:0] slots_link_read_en;
  index_t [1:0] slots_link_read_addr;
  slot_t release_slot;
  logic reclaim_empty;
  logic release_valid;
  slot_count_t free_slots;

  // Head lists
  logic lookup_valid;
  queue_t lookup_queue;
  queue_t pop_queue;
  logic pop_ready;
  slot_t pop_slot;
  logic pop_take;
  logic detach_valid;
  slot_t detach_head;
  slot_t detach_tail;
  slot_count_t detach_count;
  logic lists_link_read_en;
  slot_t lists_link_read_slot;
  logic lists_link_write_en;
  slot_t lists_link_write_slot;
  slot_t lists_link_write_data;

  // Link RAM banks
  logic [1:0] link_write_busy;
  logic [1:0] link_read_busy;
  logic [1:0] link_write_en;
  index_t [1:0] link_write_addr;
  slot_t [1:0] link_write_data;
  logic [1:0] link_read_en;
  index_t [1:0] link_read_addr;
  slot_t [1:0] link_data;

  // Appends
  logic landing_half;
  logic cell_half;
  logic cell_ok;
  logic block_ok;
  logic append_fire;
  logic cell_fire;
  logic block_fire;
  slot_t cell_slot;
  logic read_cmd_push_ready;
  logic read_cmd_flushed;
  logic [READ_CMD_COUNT_BITS-1:0] read_cmd_count;

  // Cell RAM and egress
  logic [CELL_SLOTS-1:0] landed;
  logic cell_read_en;
  slot_t cell_read_slot;
  logic cell_read_poison;
  tag_t cell_read_tag;
  cell_data_t cell_read_data;
  logic free_valid;
  slot_t free_slot;
  logic pipeline_quiet;
  logic pipeline_idle;

  // Status
  slot_count_t occupancy_d;
  slot_count_t occupancy_q;
  slot_count_t high_water_q;
  slot_count_t awaiting_d;
  slot_count_t awaiting_q;

  pbm_head_slots u_slots (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .block_cells_i    (block_cells),
      .cell_valid_o     (cell_valid),
      .cell_slot_o      (cell_slots),
      .cell_take_i      (cell_fire),
      .cell_half_i      (cell_half),
      .prefer_half_o    (prefer_half),
      .group_ready_o    (group_ready),
      .group_slots_o    (group_slots),
      .group_take_i     (block_fire),
      .fill_valid_o     (fill_valid),
      .fill_slot_o      (fill_slots),
      .link_write_busy_i(link_write_busy),
      .link_write_en_o  (slots_link_write_en),
      .link_write_addr_o(slots_link_write_addr),
      .link_write_data_o(slots_link_write_data),
      .link_read_busy_i (link_read_busy),
      .link_read_en_o   (slots_link_read_en),
      .link_read_addr_o (slots_link_read_addr),
      .link_data_i      (link_data),
      .free_valid_i     (free_valid),
      .free_slot_i      (free_slot),
      .detach_en_i      (detach_valid),
      .detach_head_i    (detach_head),
      .detach_tail_i    (detach_tail),
      .detach_count_i   (detach_count),
      .release_slot_o   (release_slot),
      .release_landed_i (landed[release_slot]),
      .reclaim_empty_o  (reclaim_empty),
      .release_valid_o  (release_valid),
      .free_slots_o     (free_slots)
  );

  pbm_head_lists u_lists (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .num_queues_i     (cfg_i.mode_cfg.num_queues),
      .head_target_i    (cfg_i.mode_cfg.head_target),
      .clear_i          (clear_i),
      .lookup_valid_i   (lookup_valid),
      .lookup_queue_i   (lookup_queue),
      .pop_queue_i      (pop_queue),
      .pop_ready_o      (pop_ready),
      .pop_slot_o       (pop_slot),
      .pop_en_i         (pop_take),
      .append_en_i      (append_fire),
      .append_queue_i   (append_i.queue),
      .append_first_i   (cell_fire ? cell_slot : group_slots[0]),
      .append_last_i    (cell_fire ? cell_slot : group_slots[last_beat]),
      .append_cells_i   (cell_fire ? block_cells_t'(1) : block_cells),
      .detach_en_i      (flush_detach_i),
      .detach_queue_i   (flush_i.queue),
      .detach_valid_o   (detach_valid),
      .detach_head_o    (detach_head),
      .detach_tail_o    (detach_tail),
      .detach_count_o   (detach_count),
      .link_read_en_o   (lists_link_read_en),
      .link_read_slot_o (lists_link_read_slot),
      .link_data_i      (link_data),
      .link_write_en_o  (lists_link_write_en),
      .link_write_slot_o(lists_link_write_slot),
      .link_write_data_o(lists_link_write_data),
      .head_short_o     (head_short_o)
  );

  // Bank the link RAM by slot parity
  // List appends and pops have priority, and the allocator uses the other
  // bank in the same cycle. The lists forward a link they read in the cycle
  // they write it.
  for (genvar k = 0; k < 2; k++) begin : g_link_bank
    logic lists_write;
    logic lists_read;

    assign lists_write = lists_link_write_en && (lists_link_write_slot[0] == 1'(k));
    assign lists_read = lists_link_read_en && (lists_link_read_slot[0] == 1'(k));
    assign link_write_busy[k] = lists_write;
    assign link_read_busy[k] = lists_read;

    assign link_write_en[k] = lists_write || slots_link_write_en[k];
    assign link_write_addr[k] = lists_write ? lists_link_write_slot[SLOT_BITS-1:1] :
        slots_link_write_addr[k];
    assign link_write_data[k] = lists_write ? lists_link_write_data : slots_link_write_data[k];
    assign link_read_en[k] = lists_read || slots_link_read_en[k];
    assign link_read_addr[k] = lists_read ? lists_link_read_slot[SLOT_BITS-1:1] :
        slots_link_read_addr[k];

    pbm_ram_1r1w #(
        .DEPTH(HALF_SLOTS),
        .WIDTH(SLOT_BITS)
    ) u_link (
        .clk_i       (clk_i),
        .write_en_i  (link_write_en[k]),
        .write_addr_i(link_write_addr[k]),
        .write_data_i(link_write_data[k]),
        .read_en_i   (link_read_en[k]),
        .read_addr_i (link_read_addr[k]),
        .read_data_o (link_data[k])
    );

    `PBM_ASSERT_NEVER(link_write_clash_a, lists_write && slots_link_write_en[k])
    `PBM_ASSERT_NEVER(link_read_clash_a, lists_read && slots_link_read_en[k])
    `PBM_ASSERT_NEVER(link_read_written_a,
                      link_read_en[k] && link_write_en[k] && (link_read_addr[k] == link_write_addr[k]) &&
        !(lists_read && lists_write))
  end

  // Accept appends
  // A transferred cell takes its slot from the half that no landing writes
  // in this cycle, so landings are always accepted.
  assign landing_half = landing_i.slot[0];
  assign cell_half = landing_valid_i ? !landing_half :
      (cell_valid[prefer_half] ? prefer_half : !prefer_half);
  assign cell_ok = cell_valid[cell_half];
  assign cell_slot = cell_slots[cell_half];
  assign block_ok = group_ready && read_cmd_push_ready;

  assign append_ready_o = !flush_detach_i && !clear_i &&
      ((append_i.kind == APPEND_BLOCK) ? block_ok : cell_ok);
  assign append_fire = append_valid_i && append_ready_o;
  assign cell_fire = append_fire && (append_i.kind == APPEND_CELL);
  assign block_fire = append_fire && (append_i.kind == APPEND_BLOCK);

  pbm_head_read_cmds #(
      .DEPTH(READ_CMD_DEPTH)
  ) u_read_cmds (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .block_cells_i   (block_cells),
      .push_valid_i    (block_fire),
      .push_ready_o    (read_cmd_push_ready),
      .queue_i         (append_i.queue),
      .page_i          (append_i.page),
      .block_i         (append_i.block),
      .poison_i        (append_i.poison),
      .group_slots_i   (group_slots),
      .read_cmd_valid_o(read_cmd_valid_o),
      .read_cmd_ready_i(read_cmd_ready_i),
      .read_cmd_o      (read_cmd_o),
      .flush_queue_i   (flush_i.queue),
      .flush_held_o    (read_cmd_flushed),
      .count_o         (read_cmd_count)
  );

  pbm_head_cells u_cells (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .landing_valid_i  (landing_valid_i),
      .landing_i        (landing_i),
      .transfer_valid_i (cell_fire),
      .transfer_half_i  (cell_half),
      .transfer_slot_i  (cell_slot),
      .transfer_poison_i(append_i.poison),
      .transfer_tag_i   (append_i.tag),
      .transfer_data_i  (append_i.data),
      .fill_valid_i     (fill_valid),
      .fill_slot_i      (fill_slots),
      .read_en_i        (cell_read_en),
      .read_slot_i      (cell_read_slot),
      .read_poison_o    (cell_read_poison),
      .read_tag_o       (cell_read_tag),
      .read_data_o      (cell_read_data),
      .landed_o         (landed)
  );

  pbm_head_pipeline u_pipeline (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .exit_valid_i   (exit_valid_i),
      .exit_i         (exit_i),
      .advance_o      (advance_o),
      .lookup_valid_o (lookup_valid),
      .lookup_queue_o (lookup_queue),
      .pop_queue_o    (pop_queue),
      .pop_ready_i    (pop_ready),
      .pop_slot_i     (pop_slot),
      .pop_en_o       (pop_take),
      .landed_i       (landed),
      .landing_valid_i(landing_valid_i),
      .landing_i      (landing_i),
      .read_en_o      (cell_read_en),
      .read_slot_o    (cell_read_slot),
      .read_poison_i  (cell_read_poison),
      .read_tag_i     (cell_read_tag),
      .read_data_i    (cell_read_data),
      .free_valid_o   (free_valid),
      .free_slot_o    (free_slot),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tdest_o (m_axis_tdest_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .depart_valid_o (depart_valid_o),
      .depart_queue_o (depart_queue_o),
      .flush_i        (flush_i),
      .flush_quiet_o  (pipeline_quiet),
      .events_o       (events_o),
      .idle_o         (pipeline_idle)
  );

  // Count occupied slots and awaited landings
  always_comb begin
    occupancy_d = occupancy_q;
    awaiting_d  = awaiting_q;
    if (cell_fire) begin
      occupancy_d = occupancy_d + 1'b1;
    end
    if (block_fire) begin
      occupancy_d = occupancy_d + block_slots;
      awaiting_d  = awaiting_d + block_slots;
    end
    if (free_valid) begin
      occupancy_d = occupancy_d - 1'b1;
    end
    if (release_valid) begin
      occupancy_d = occupancy_d - 1'b1;
    end
    if (landing_valid_i) begin
      awaiting_d = awaiting_d - 1'b1;
    end
    if (clear_i) begin
      occupancy_d = '0;
      awaiting_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q  <= '0;
      awaiting_q   <= '0;
      high_water_q <= '0;
    end else begin
      occupancy_q <= occupancy_d;
      awaiting_q  <= awaiting_d;
      if (occupancy_q > high_water_q) begin
        high_water_q <= occupancy_q;
      end
    end
  end

  assign head_occupancy_o = occupancy_q;
  assign head_high_water_o = high_water_q;

  // Report flush quiet and idle
  assign flush_quiet_o = pipeline_quiet && !read_cmd_flushed;

  assign idle_o = pipeline_idle && (read_cmd_count == '0) && (awaiting_q == '0) &&
      (occupancy_q == '0) && reclaim_empty;

  // Assertions
  `PBM_ASSERT_KNOWN(append_valid_known_a, append_valid_i)
  `PBM_ASSERT_KNOWN(detach_known_a, flush_detach_i)
  `PBM_ASSERT_NEVER(landing_unexpected_a, landing_valid_i && (awaiting_q == '0))
  `PBM_ASSERT_NEVER(reservation_starved_a,
                    append_valid_i && (append_i.kind == APPEND_BLOCK) && (free_slots < block_slots))
  `PBM_ASSERT_NEVER(transfer_starved_a,
                    append_valid_i && (append_i.kind == APPEND_CELL) && (free_slots == '0))
  `PBM_ASSERT(occupancy_range_a, occupancy_q <= slot_count_t'(CELL_SLOTS))
  `PBM_ASSERT(slots_conserved_a,
              {1'b0, occupancy_q} + {1'b0, free_slots} == (SLOT_COUNT_BITS + 1)'(CELL_SLOTS))
  `PBM_ASSERT(awaiting_range_a, awaiting_q <= occupancy_q)
  `PBM_ASSERT_NEVER(detach_idle_a, flush_detach_i && !flush_i.active)

endmodule
