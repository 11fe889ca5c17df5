// Fixed-delay egress pipeline

`include "pbm_assert.svh"

module pbm_head_pipeline
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    input  logic  exit_valid_i,
    input  exit_t exit_i,
    output logic  advance_o,

    // Pop of the head list, looked up a cycle ahead
    output logic   lookup_valid_o,
    output queue_t lookup_queue_o,
    output queue_t pop_queue_o,
    input  logic   pop_ready_i,
    input  slot_t  pop_slot_i,
    output logic   pop_en_o,

    // Cell RAM
    input  logic       [CELL_SLOTS-1:0] landed_i,
    input  logic                        landing_valid_i,
    input  landing_t                    landing_i,
    output logic                        read_en_o,
    output slot_t                       read_slot_o,
    input  logic                        read_poison_i,
    input  tag_t                        read_tag_i,
    input  cell_data_t                  read_data_i,

    // Slot read out
    output logic  free_valid_o,
    output slot_t free_slot_o,

    output logic       m_axis_tvalid_o,
    input  logic       m_axis_tready_i,
    output cell_data_t m_axis_tdata_o,
    output queue_t     m_axis_tdest_o,
    output out_user_t  m_axis_tuser_o,

    output logic   depart_valid_o,
    output queue_t depart_queue_o,

    input  flush_state_t   flush_i,
    output logic           flush_quiet_o,
    output egress_events_t events_o,
    output logic           idle_o
);

  localparam int unsigned OUTPUT_DEPTH = EGRESS_DELAY + 2;
  localparam int unsigned OUTPUT_COUNT_BITS = $clog2(OUTPUT_DEPTH + 1);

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
    out_user_t  user;
    queue_t     dest;
    cell_data_t data;
  } out_beat_t;

  // Stages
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
  logic pop_take;
  logic wait_open;
  logic land_forward;
  logic land_stall;
  logic land_open;
  logic land_move;
  logic forward_q;
  logic forward_poison_q;
  tag_t forward_tag_q;
  cell_data_t forward_data_q;

  // Output
  out_beat_t out_beat;
  out_beat_t out_head;
  logic out_push_ready;
  logic out_fire;
  logic [OUTPUT_COUNT_BITS-1:0] out_count;
  logic advance_d;
  logic advance_q;

  // Events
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

  // Pop the head slot
  // The flush status of an exit is taken as it leaves the delay line. A real
  // exit whose list is still empty waits here for its append, unless a
  // flush of its queue starts, because the flush stops that append.
  assign pop_real = wait_valid_q && (wait_q.kind == ENTRY_REAL);
  assign pop_flushed = wait_q.flushed || (flush_match(wait_q.queue) && !pop_ready_i);
  assign pop_hold = pop_real && !pop_ready_i && !pop_flushed;
  assign pop_move = wait_valid_q && !pop_hold && land_open;
  assign pop_take = pop_move && pop_real && pop_ready_i;
  assign wait_open = !wait_valid_q || pop_move;

  assign lookup_valid_o = wait_valid_d;
  assign lookup_queue_o = wait_d.queue;
  assign pop_queue_o = wait_q.queue;
  assign pop_en_o = pop_take;

  always_comb begin
    land_next.queue  = wait_q.queue;
    land_next.status = kind_status(wait_q.kind, pop_flushed);
    land_next.popped = pop_take;
    land_next.read   = pop_take && !pop_flushed;
    land_next.slot   = pop_slot_i;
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
  // A slot that lands in this very cycle is taken from the landing itself,
  // because the RAM would return the old word. This lets a read land as late
  // as the cycle its cell is due in this stage.
  assign land_forward = land_valid_q && land_q.popped && !landed_i[land_q.slot] &&
      landing_valid_i && (landing_i.slot == land_q.slot);
  assign land_stall = land_valid_q && land_q.popped && !landed_i[land_q.slot] && !land_forward;
  assign land_open = !land_valid_q || !land_stall;
  assign land_move = land_valid_q && !land_stall;

  assign read_en_o = land_move && land_q.read && !land_forward;
  assign read_slot_o = land_q.slot;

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
      forward_q <= land_forward;
    end
    if (land_forward) begin
      forward_poison_q <= landing_i.poison;
      forward_tag_q <= landing_i.tag;
      forward_data_q <= landing_i.data;
    end
  end

  assign free_valid_o = data_valid_q && data_q.popped;
  assign free_slot_o  = data_q.slot;

  // Select the cell or placeholder
  always_comb begin
    out_beat.dest = data_q.queue;
    if (data_q.read && forward_q) begin
      out_beat.data = forward_data_q;
      out_beat.user.tag = forward_tag_q;
      out_beat.user.status = forward_poison_q ? STATUS_POISON : STATUS_OK;
    end else if (data_q.read) begin
      out_beat.data = read_data_i;
      out_beat.user.tag = read_tag_i;
      out_beat.user.status = read_poison_i ? STATUS_POISON : STATUS_OK;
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

  // Report events
  // Two entries can stall for the first time in one cycle, so a miss that
  // finds the event busy is reported in the following cycle.
  assign miss_new  = 2'(pop_hold && !wait_q.missed) + 2'(land_stall && !land_missed_q);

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

  // Report flush quiet and idle
  assign flush_quiet_o = !(exit_valid_i && (exit_i.kind == ENTRY_REAL) &&
                           (exit_i.queue == flush_i.queue)) &&
      !(wait_valid_q && (wait_q.kind == ENTRY_REAL) && (wait_q.queue == flush_i.queue)) &&
      !(spare_valid_q && (spare_q.kind == ENTRY_REAL) && (spare_q.queue == flush_i.queue)) &&
      !(land_valid_q && land_q.popped && (land_q.queue == flush_i.queue)) &&
      !(data_valid_q && data_q.popped && (data_q.queue == flush_i.queue));

  assign idle_o = !wait_valid_q && !spare_valid_q && !land_valid_q && !data_valid_q &&
      (out_count == '0);

  // Assertions
  `PBM_ASSERT_KNOWN(exit_valid_known_a, exit_valid_i)
  `PBM_ASSERT_KNOWN(tready_known_a, m_axis_tready_i)
  `PBM_ASSERT_KNOWN(landing_valid_known_a, landing_valid_i)
  `PBM_ASSERT(exit_on_advance_a, exit_valid_i |-> advance_o)
  `PBM_ASSERT_NEVER(exit_idle_a, exit_valid_i && (exit_i.kind == ENTRY_IDLE))
  `PBM_ASSERT_NEVER(spare_overflow_a, exit_valid_i && spare_valid_q && !wait_open)
  `PBM_ASSERT_NEVER(output_overflow_a, data_valid_q && !out_push_ready)
  `PBM_ASSERT_STABLE(m_axis_stable_a, m_axis_tvalid_o, m_axis_tready_i, {
                     m_axis_tdata_o, m_axis_tdest_o, m_axis_tuser_o})
  `PBM_ASSERT_NEVER(miss_backlog_overflow_a, miss_backlog_q == 2'd3)
  `PBM_ASSERT_NEVER(
      clear_busy_a,
      clear_i && (wait_valid_q || spare_valid_q || land_valid_q || data_valid_q || m_axis_tvalid_o))

endmodule
