// Head read command queue

`include "pbm_assert.svh"

module pbm_head_read_cmds
  import pbm_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         clear_i,
    input block_cells_t block_cells_i,

    // Block reservations
    input  logic                              push_valid_i,
    output logic                              push_ready_o,
    input  queue_t                            queue_i,
    input  page_t                             page_i,
    input  page_block_t                       block_i,
    input  logic                              poison_i,
    input  slot_t       [MAX_BLOCK_CELLS-1:0] group_slots_i,

    output logic      read_cmd_valid_o,
    input  logic      read_cmd_ready_i,
    output read_cmd_t read_cmd_o,

    input  queue_t                  flush_queue_i,
    output logic                    flush_held_o,
    output logic   [COUNT_BITS-1:0] count_o
);

  localparam int unsigned POINTER_BITS = $clog2(DEPTH);

  read_cmd_t push_data;
  logic pop;
  queue_t queue_q[DEPTH];
  logic [DEPTH-1:0] held_d;
  logic [DEPTH-1:0] held_q;
  logic [POINTER_BITS-1:0] push_pointer_q;
  logic [POINTER_BITS-1:0] pop_pointer_q;

  // Build the read command
  always_comb begin
    push_data.queue  = queue_i;
    push_data.page   = page_i;
    push_data.block  = block_i;
    push_data.poison = poison_i;
    for (int i = 0; i < MAX_BLOCK_CELLS; i++) begin
      push_data.slots[i] = (block_cells_t'(i) < block_cells_i) ? group_slots_i[i] : '0;
    end
  end

  pbm_fifo #(
      .T    (read_cmd_t),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready_o),
      .push_data_i (push_data),
      .pop_valid_o (read_cmd_valid_o),
      .pop_ready_i (read_cmd_ready_i),
      .pop_data_o  (read_cmd_o),
      .count_o     (count_o)
  );

  // Track the queues of waiting read commands
  // The FIFO is in order, so a shadow ring with its own pointers tracks the
  // queue of every entry for the flush quiet report.
  assign pop = read_cmd_valid_o && read_cmd_ready_i;

  always_comb begin
    held_d = held_q;
    if (pop) begin
      held_d[pop_pointer_q] = 1'b0;
    end
    if (push_valid_i) begin
      held_d[push_pointer_q] = 1'b1;
    end
    if (clear_i) begin
      held_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      push_pointer_q <= '0;
      pop_pointer_q <= '0;
    end else begin
      held_q <= held_d;
      if (clear_i) begin
        push_pointer_q <= '0;
        pop_pointer_q  <= '0;
      end else begin
        if (push_valid_i) begin
          push_pointer_q <= push_pointer_q + 1'b1;
        end
        if (pop) begin
          pop_pointer_q <= pop_pointer_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_valid_i) begin
      queue_q[push_pointer_q] <= queue_i;
    end
  end

  always_comb begin
    flush_held_o = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (held_q[i] && (queue_q[i] == flush_queue_i)) begin
        flush_held_o = 1'b1;
      end
    end
  end

  // Assertions
  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("pbm_head_read_cmds: DEPTH must be a power of two");
  end

  `PBM_ASSERT_NEVER(push_full_a, push_valid_i && !push_ready_o)
  `PBM_ASSERT(shadow_a, $countones(held_q) == int'(count_o))
  `PBM_ASSERT_STABLE(read_cmd_stable_a, read_cmd_valid_o, read_cmd_ready_i, read_cmd_o)

endmodule
