// Flop-based first-word fall-through FIFO

`include "pbm_assert.svh"

module pbm_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 2,
    localparam int POINTER_BITS = $clog2(DEPTH),
    localparam int COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    input  logic push_valid_i,
    output logic push_ready_o,
    input  T     push_data_i,

    output logic pop_valid_o,
    input  logic pop_ready_i,
    output T     pop_data_o,

    output logic [COUNT_BITS-1:0] count_o
);

  typedef logic [POINTER_BITS-1:0] pointer_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  localparam pointer_t LAST_ENTRY = pointer_t'(DEPTH - 1);
  localparam count_t FULL_COUNT = count_t'(DEPTH);

  T storage_q[DEPTH];

  pointer_t write_pointer_d;
  pointer_t write_pointer_q;
  pointer_t read_pointer_d;
  pointer_t read_pointer_q;
  count_t count_d;
  count_t count_q;

  logic push;
  logic pop;
  pointer_t write_next;
  pointer_t read_next;
  pointer_t write_slot;

  // Handshakes
  assign push_ready_o = count_q != FULL_COUNT;
  assign pop_valid_o = count_q != '0;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  assign write_next = (write_pointer_q == LAST_ENTRY) ? '0 : write_pointer_q + 1'b1;
  assign read_next = (read_pointer_q == LAST_ENTRY) ? '0 : read_pointer_q + 1'b1;

  // Next pointers and count
  // A push accepted in the same cycle as clear_i is kept as the only entry,
  // so the flush never drops a transfer the producer saw accepted.
  always_comb begin
    write_pointer_d = write_pointer_q;
    read_pointer_d  = read_pointer_q;
    count_d         = count_q;
    if (clear_i) begin
      read_pointer_d  = '0;
      write_pointer_d = push ? pointer_t'(1) : '0;
      count_d         = push ? count_t'(1) : '0;
    end else begin
      if (push) begin
        write_pointer_d = write_next;
      end
      if (pop) begin
        read_pointer_d = read_next;
      end
      if (push && !pop) begin
        count_d = count_q + 1'b1;
      end else if (pop && !push) begin
        count_d = count_q - 1'b1;
      end
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      write_pointer_q <= write_pointer_d;
      read_pointer_q  <= read_pointer_d;
      count_q         <= count_d;
    end
  end

  // Storage
  assign write_slot = clear_i ? '0 : write_pointer_q;

  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_slot] <= push_data_i;
    end
  end

  assign pop_data_o = storage_q[read_pointer_q];
  assign count_o = count_q;

  // Assertions
  logic pop_held;

  assign pop_held = pop_valid_o && !pop_ready_i && !clear_i;

  if (DEPTH < 2) begin : g_depth_check
    $error("pbm_fifo: DEPTH must be at least 2");
  end

  `PBM_ASSERT_KNOWN(push_valid_known_a, push_valid_i)
  `PBM_ASSERT_KNOWN(pop_ready_known_a, pop_ready_i)
  `PBM_ASSERT_KNOWN(clear_known_a, clear_i)
  `PBM_ASSERT_NEVER(push_full_a, push && (count_q == FULL_COUNT))
  `PBM_ASSERT_NEVER(pop_empty_a, pop && (count_q == '0))
  `PBM_ASSERT(count_range_a, {1'b0, count_q} <= {1'b0, FULL_COUNT})
  `PBM_ASSERT(pop_stable_a, pop_held |=> pop_valid_o && $stable(pop_data_o))

endmodule
