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
  localparam int unsigned OUTPUT_DEPTH = EGRESS_DELAY + 2;
  localparam int unsigned OUTPUT_COUNT_BITS = $clog2(OUTPUT_DEPTH + 1);
  localparam int unsigned READ_CMD_DEPTH = 4;
  localparam int unsigned READ_CMD_COUNT_BITS = $clog2(READ_CMD_DEPTH + 1);
  localparam int unsigned READ_CMD_POINTER_BITS = $clog2(READ_CMD_DEPTH);

  typedef logic [INDEX_BITS-1:0] index_t;

  typedef struct packed {
    entry_kind_e kind;
    queue_t      queue;
    logic        flushed;
    logic        missed;
  } exit_entry_t;

  typedef struct packed {
    queue_t       queue;
    cell_status_e status;
    logic         popped;
    logic         read;
    slot_t        slot;
  } cell_entry_t;

  typedef struct packed {
    logic       poison;
    tag_t       tag;
    cell_data_t data;
  } cell_word_t;

  typedef struct packed {
    out_user_t  user;
    queue_t     dest;
    cell_data_t data;
  } out_beat_t;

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
  logic pop_ready;
  slot_t pop_slot;
  logic pop_take;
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

  // Cell RAM halves
  logic [1:0] cell_write_en;
  index_t [1:0] cell_write_addr;
  cell_word_t [1:0] cell_write_data;
  logic [1:0] cell_read_en;
  index_t cell_read_addr;
  cell_word_t [1:0] cell_read_data;
  logic [1:0] landing_write;
  logic [1:0] transfer_write;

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
  read_cmd_t read_cmd_push;
  logic [READ_CMD_COUNT_BITS-1:0] read_cmd_count;
  queue_t read_cmd_queue_q[READ_CMD_DEPTH];
  logic [READ_CMD_DEPTH-1:0] read_cmd_held_d;
  logic [READ_CMD_DEPTH-1:0] read_cmd_held_q;
  logic [READ_CMD_POINTER_BITS-1:0] read_cmd_push_pointer_q;
  logic [READ_CMD_POINTER_BITS-1:0] read_cmd_pop_pointer_q;
  logic read_cmd_pop;
  logic read_cmd_flushed;

  // Landed flags
  logic [CELL_SLOTS-1:0] landed_d;
  logic [CELL_SLOTS-1:0] landed_q;

  // Egress pipeline
  logic wait_valid_d;
  logic wait_valid_q;
  exit_entry_t wait_d;
  exit_entry_t wait_q;
  logic spare_valid_d;
  logic spare_valid_q;
  exit_entry_t spare_d;
  exit_entry_t spare_q;
  exit_entry_t arrival;
  logic land_valid_d;
  logic land_valid_q;
  cell_entry_t land_d;
  cell_entry_t land_q;
  cell_entry_t land_next;
  logic land_missed_d;
  logic land_missed_q;
  logic data_valid_d;
  logic data_valid_q;
  cell_entry_t data_q;

  logic pop_real;
  logic pop_flushed;
  logic pop_hold;
  logic pop_move;
  logic wait_open;
  logic land_stall;
  logic land_open;
  logic land_move;

  // Output
  out_beat_t out_beat;
  out_beat_t out_head;
  cell_word_t data_word;
  logic out_push_ready;
  logic out_fire;
  logic [OUTPUT_COUNT_BITS-1:0] out_count;
  logic advance_d;
  logic advance_q;

  // Status
  slot_count_t occupancy_d;
  slot_count_t occupancy_q;
  slot_count_t high_water_q;
  slot_count_t awaiting_d;
  slot_count_t awaiting_q;
  logic [1:0] miss_backlog_d;
  logic [1:0] miss_backlog_q;
  logic [1:0] miss_new;
  egress_events_t events_d;
  egress_events_t events_q;
  logic depart_valid_q;
  queue_t depart_queue_q;

  function automatic logic flush_match(queue_t queue);
    return flush_i.active && (flush_i.queue == queue);
  endfunction

  function automatic cell_status_e kind_status(entry_kind_e kind, logic flushed);
    case (kind)
      ENTRY_REAL: return flushed ? STATUS_FLUSHED : STATUS_OK;
      ENTRY_INVALID: return STATUS_INVALID;
      ENTRY_FLUSHED: return STATUS_FLUSHED;
      default: return STATUS_EMPTY;
    endcase
  endfunction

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
      .free_valid_i     (data_valid_q && data_q.popped),
      .free_slot_i      (data_q.slot),
      .detach_en_i      (flush_detach_i),
      .detach_head_i    (detach_head),
      .detach_tail_i    (detach_tail),
      .detach_count_i   (detach_count),
      .release_slot_o   (release_slot),
      .release_landed_i (landed_q[release_slot]),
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
      .pop_queue_i      (wait_q.queue),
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
  // bank in the same cycle.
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
    `PBM_ASSERT_NEVER(
        link_read_written_a,
        link_read_en[k] && link_write_en[k] && (link_read_addr[k] == link_write_addr[k]))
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

  // Build the read command
  always_comb begin
    read_cmd_push.queue  = append_i.queue;
    read_cmd_push.page   = append_i.page;
    read_cmd_push.block  = append_i.block;
    read_cmd_push.poison = append_i.poison;
    for (int i = 0; i < MAX_BLOCK_CELLS; i++) begin
      read_cmd_push.slots[i] = (block_cells_t'(i) < block_cells) ? group_slots[i] : '0;
    end
  end

  pbm_fifo #(
      .T    (read_cmd_t),
      .DEPTH(READ_CMD_DEPTH)
  ) u_read_cmd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(block_fire),
      .push_ready_o(read_cmd_push_ready),
      .push_data_i (read_cmd_push),
      .pop_valid_o (read_cmd_valid_o),
      .pop_ready_i (read_cmd_ready_i),
      .pop_data_o  (read_cmd_o),
      .count_o     (read_cmd_count)
  );

  // Track the queues of waiting read commands
  // The FIFO is in order, so a shadow ring with its own pointers tracks the
  // queue of every entry for the flush quiet report.
  assign read_cmd_pop = read_cmd_valid_o && read_cmd_ready_i;

  always_comb begin
    read_cmd_held_d = read_cmd_held_q;
    if (read_cmd_pop) begin
      read_cmd_held_d[read_cmd_pop_pointer_q] = 1'b0;
    end
    if (block_fire) begin
      read_cmd_held_d[read_cmd_push_pointer_q] = 1'b1;
    end
    if (clear_i) begin
      read_cmd_held_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_cmd_held_q <= '0;
      read_cmd_push_pointer_q <= '0;
      read_cmd_pop_pointer_q <= '0;
    end else begin
      read_cmd_held_q <= read_cmd_held_d;
      if (clear_i) begin
        read_cmd_push_pointer_q <= '0;
        read_cmd_pop_pointer_q  <= '0;
      end else begin
        if (block_fire) begin
          read_cmd_push_pointer_q <= read_cmd_push_pointer_q + 1'b1;
        end
        if (read_cmd_pop) begin
          read_cmd_pop_pointer_q <= read_cmd_pop_pointer_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_fire) begin
      read_cmd_queue_q[read_cmd_push_pointer_q] <= append_i.queue;
    end
  end

  always_comb begin
    read_cmd_flushed = 1'b0;
    for (int i = 0; i < READ_CMD_DEPTH; i++) begin
      if (read_cmd_held_q[i] && (read_cmd_queue_q[i] == flush_i.queue)) begin
        read_cmd_flushed = 1'b1;
      end
    end
  end

  // Split the cell RAM by slot parity
  for (genvar h = 0; h < 2; h++) begin : g_cell_half
    assign landing_write[h] = landing_valid_i && (landing_half == 1'(h));
    assign transfer_write[h] = cell_fire && (cell_half == 1'(h));
    assign cell_write_en[h] = landing_write[h] || transfer_write[h];
    assign cell_write_addr[h] = landing_write[h] ? landing_i.slot[SLOT_BITS-1:1] :
        cell_slot[SLOT_BITS-1:1];
    assign cell_write_data[h] = landing_write[h] ?
        cell_word_t'({landing_i.poison, landing_i.tag, landing_i.data}) :
        cell_word_t'({append_i.poison, append_i.tag, append_i.data});
    assign cell_read_en[h] = land_move && land_q.read && (land_q.slot[0] == 1'(h));

    pbm_ram_1r1w #(
        .DEPTH(HALF_SLOTS),
        .WIDTH($bits(cell_word_t))
    ) u_cell (
        .clk_i       (clk_i),
        .write_en_i  (cell_write_en[h]),
        .write_addr_i(cell_write_addr[h]),
        .write_data_i(cell_write_data[h]),
        .read_en_i   (cell_read_en[h]),
        .read_addr_i (cell_read_addr),
        .read_data_o (cell_read_data[h])
    );

    `PBM_ASSERT_NEVER(cell_write_clash_a, landing_write[h] && transfer_write[h])
    `PBM_ASSERT_NEVER(cell_read_written_a,
                      cell_read_en[h] && cell_write_en[h] && (cell_read_addr == cell_write_addr[h]))
  end

  assign cell_read_addr = land_q.slot[SLOT_BITS-1:1];

  // Update the landed flags
  // Group slots are marked unlanded as they are prefetched, so a block
  // reservation writes no flag.
  always_comb begin
    landed_d = landed_q;
    for (int h = 0; h < 2; h++) begin
      if (fill_valid[h]) begin
        landed_d[fill_slots[h]] = 1'b0;
      end
    end
    if (landing_valid_i) begin
      landed_d[landing_i.slot] = 1'b1;
    end
    if (clear_i) begin
      landed_d = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= '1;
    end else begin
      landed_q <= landed_d;
    end
  end

  // Pop the head slot
  // The flush status of an exit is taken as it leaves the delay line. A real
  // exit whose list is still empty waits here for its append, unless a
  // flush of its queue starts, because the flush stops that append.
  assign pop_real = wait_valid_q && (wait_q.kind == ENTRY_REAL);
  assign pop_flushed = wait_q.flushed || (flush_match(wait_q.queue) && !pop_ready);
  assign pop_hold = pop_real && !pop_ready && !pop_flushed;
  assign pop_move = wait_valid_q && !pop_hold && land_open;
  assign pop_take = pop_move && pop_real && pop_ready;
  assign wait_open = !wait_valid_q || pop_move;

  always_comb begin
    land_next.queue  = wait_q.queue;
    land_next.status = kind_status(wait_q.kind, pop_flushed);
    land_next.popped = pop_take;
    land_next.read   = pop_take && !pop_flushed;
    land_next.slot   = pop_slot;
  end

  // Hold an exit in the skid entry
  // advance_o is registered, so one exit can arrive in the cycle a stall
  // begins. It waits in the spare entry.
  assign arrival = '{
          kind: exit_i.kind,
          queue: exit_i.queue,
          flushed: flush_match(exit_i.queue),
          missed: 1'b0
      };

  always_comb begin
    wait_valid_d  = wait_valid_q;
    wait_d        = wait_q;
    spare_valid_d = spare_valid_q;
    spare_d       = spare_q;
    if (wait_open) begin
      if (spare_valid_q) begin
        wait_valid_d  = 1'b1;
        wait_d        = spare_q;
        spare_valid_d = exit_valid_i;
        spare_d       = arrival;
      end else begin
        wait_valid_d  = exit_valid_i;
        wait_d        = arrival;
        spare_valid_d = 1'b0;
      end
    end else begin
      wait_d.flushed = pop_flushed;
      wait_d.missed  = wait_q.missed || pop_hold;
      if (exit_valid_i) begin
        spare_valid_d = 1'b1;
        spare_d       = arrival;
      end
    end
  end

  // Check the landing and read the cell
  // A slot landing in this very cycle is read in the next, because the RAM
  // returns the old word.
  assign land_stall = land_valid_q && land_q.popped && !landed_q[land_q.slot];
  assign land_open  = !land_valid_q || !land_stall;
  assign land_move  = land_valid_q && !land_stall;

  always_comb begin
    land_valid_d  = land_valid_q;
    land_d        = land_q;
    land_missed_d = 1'b1;
    if (land_open) begin
      land_valid_d  = pop_move;
      land_d        = land_next;
      land_missed_d = wait_q.missed;
    end
  end

  assign data_valid_d = land_move;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      land_valid_q  <= 1'b0;
      data_valid_q  <= 1'b0;
    end else begin
      wait_valid_q  <= wait_valid_d;
      spare_valid_q <= spare_valid_d;
      land_valid_q  <= land_valid_d;
      data_valid_q  <= data_valid_d;
    end
  end

  // Stage payloads are qualified by their valid flags
  always_ff @(posedge clk_i) begin
    wait_q <= wait_d;
    spare_q <= spare_d;
    land_q <= land_d;
    land_missed_q <= land_missed_d;
    if (land_move) begin
      data_q <= land_q;
    end
  end

  // Select the cell or placeholder
  assign data_word = cell_read_data[data_q.slot[0]];

  always_comb begin
    out_beat.dest = data_q.queue;
    if (data_q.read) begin
      out_beat.data = data_word.data;
      out_beat.user.tag = data_word.tag;
      out_beat.user.status = data_word.poison ? STATUS_POISON : STATUS_OK;
    end else begin
      out_beat.data = '0;
      out_beat.user.tag = '0;
      out_beat.user.status = data_q.status;
    end
  end

  pbm_fifo #(
      .T    (out_beat_t),
      .DEPTH(OUTPUT_DEPTH)
  ) u_output (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(data_valid_q),
      .push_ready_o(out_push_ready),
      .push_data_i (out_beat),
      .pop_valid_o (m_axis_tvalid_o),
      .pop_ready_i (m_axis_tready_i),
      .pop_data_o  (out_head),
      .count_o     (out_count)
  );

  assign m_axis_tdata_o = out_head.data;
  assign m_axis_tdest_o = out_head.dest;
  assign m_axis_tuser_o = out_head.user;
  assign out_fire = m_axis_tvalid_o && m_axis_tready_i;

  // Compute advance
  // Room is reserved in the output FIFO for every entry in flight plus the
  // next exit, so egress never has to stop on a full FIFO.
  always_comb begin
    int unsigned out_next;
    int unsigned in_flight;
    out_next = int'(out_count) + int'(data_valid_q) - int'(out_fire);
    in_flight = int'(wait_valid_d) + int'(spare_valid_d) + int'(land_valid_d) + int'(data_valid_d);
    advance_d = !pop_hold && !land_stall && !spare_valid_d && !clear_i &&
        (out_next + in_flight < OUTPUT_DEPTH);
  end

  // The pipeline is empty after reset, so egress may advance at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_q <= 1'b1;
    end else begin
      advance_q <= advance_d;
    end
  end

  assign advance_o = advance_q;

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
    if (data_valid_q && data_q.popped) begin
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

  // Report events
  // Two entries can stall for the first time in one cycle, so a miss that
  // finds the event busy is reported in the following cycle.
  assign miss_new = 2'(pop_hold && !wait_q.missed) + 2'(land_stall && !land_missed_q);

  always_comb begin
    logic [1:0] misses;
    misses = miss_backlog_q + miss_new;
    events_d.departed = out_fire && ((out_head.user.status == STATUS_OK) ||
                                     (out_head.user.status == STATUS_POISON));
    events_d.poison_sent = out_fire && (out_head.user.status == STATUS_POISON);
    events_d.placeholder_sent = out_fire && (out_head.user.status != STATUS_OK) &&
        (out_head.user.status != STATUS_POISON);
    events_d.head_miss = misses != '0;
    miss_backlog_d = (misses != '0) ? misses - 1'b1 : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q       <= '0;
      miss_backlog_q <= '0;
      depart_valid_q <= 1'b0;
      depart_queue_q <= '0;
    end else begin
      events_q       <= events_d;
      miss_backlog_q <= miss_backlog_d;
      depart_valid_q <= pop_take;
      if (pop_take) begin
        depart_queue_q <= wait_q.queue;
      end
    end
  end

  assign events_o = events_q;
  assign depart_valid_o = depart_valid_q;
  assign depart_queue_o = depart_queue_q;

  // Report flush quiet
  assign flush_quiet_o = !(exit_valid_i && (exit_i.kind == ENTRY_REAL) &&
                           (exit_i.queue == flush_i.queue)) &&
      !(wait_valid_q && (wait_q.kind == ENTRY_REAL) && (wait_q.queue == flush_i.queue)) &&
      !(spare_valid_q && (spare_q.kind == ENTRY_REAL) && (spare_q.queue == flush_i.queue)) &&
      !(land_valid_q && land_q.popped && (land_q.queue == flush_i.queue)) &&
      !(data_valid_q && data_q.popped && (data_q.queue == flush_i.queue)) && !read_cmd_flushed;

  // Report idle
  assign idle_o = !wait_valid_q && !spare_valid_q && !land_valid_q && !data_valid_q &&
      (out_count == '0) && (read_cmd_count == '0) && (awaiting_q == '0) &&
      (occupancy_q == '0) && reclaim_empty;

  // Assertions
  `PBM_ASSERT_KNOWN(append_valid_known_a, append_valid_i)
  `PBM_ASSERT_KNOWN(landing_valid_known_a, landing_valid_i)
  `PBM_ASSERT_KNOWN(exit_valid_known_a, exit_valid_i)
  `PBM_ASSERT_KNOWN(tready_known_a, m_axis_tready_i)
  `PBM_ASSERT_KNOWN(detach_known_a, flush_detach_i)
  `PBM_ASSERT(exit_on_advance_a, exit_valid_i |-> advance_o)
  `PBM_ASSERT_NEVER(exit_idle_a, exit_valid_i && (exit_i.kind == ENTRY_IDLE))
  `PBM_ASSERT_NEVER(spare_overflow_a, exit_valid_i && spare_valid_q && !wait_open)
  `PBM_ASSERT(landing_unlanded_a, landing_valid_i |-> !landed_q[landing_i.slot])
  `PBM_ASSERT_NEVER(landing_unexpected_a, landing_valid_i && (awaiting_q == '0))
  `PBM_ASSERT(transfer_slot_free_a, cell_fire |-> landed_q[cell_slot])
  `PBM_ASSERT_NEVER(reservation_starved_a,
                    append_valid_i && (append_i.kind == APPEND_BLOCK) && (free_slots < block_slots))
  `PBM_ASSERT_NEVER(transfer_starved_a,
                    append_valid_i && (append_i.kind == APPEND_CELL) && (free_slots == '0))
  `PBM_ASSERT_NEVER(output_overflow_a, data_valid_q && !out_push_ready)
  `PBM_ASSERT_STABLE(m_axis_stable_a, m_axis_tvalid_o, m_axis_tready_i, {
                     m_axis_tdata_o, m_axis_tdest_o, m_axis_tuser_o})
  `PBM_ASSERT(read_cmd_shadow_a, $countones(read_cmd_held_q) == int'(read_cmd_count))
  `PBM_ASSERT_STABLE(read_cmd_stable_a, read_cmd_valid_o, read_cmd_ready_i, read_cmd_o)
  `PBM_ASSERT(occupancy_range_a, occupancy_q <= slot_count_t'(CELL_SLOTS))
  `PBM_ASSERT(slots_conserved_a,
              {1'b0, occupancy_q} + {1'b0, free_slots} == (SLOT_COUNT_BITS + 1)'(CELL_SLOTS))
  `PBM_ASSERT(awaiting_range_a, awaiting_q <= occupancy_q)
  `PBM_ASSERT_NEVER(miss_backlog_overflow_a, miss_backlog_q == 2'd3)
  `PBM_ASSERT_NEVER(detach_idle_a, flush_detach_i && !flush_i.active)
  `PBM_ASSERT_NEVER(
      clear_busy_a,
      clear_i && (wait_valid_q || spare_valid_q || land_valid_q || data_valid_q || m_axis_tvalid_o))

endmodule
