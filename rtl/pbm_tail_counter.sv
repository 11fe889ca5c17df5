// Per-queue counter in RAM copies

`include "pbm_assert.svh"

module pbm_tail_counter
  import pbm_pkg::*;
#(
    parameter int unsigned WIDTH = SLOT_COUNT_BITS,
    parameter int unsigned EVENT_READS = 1,
    localparam type value_t = logic [WIDTH-1:0]
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic   write_valid_i,
    input queue_t write_queue_i,
    input value_t write_value_i,

    input logic   zero_valid_i,
    input queue_t zero_queue_i,

    input  logic   [EVENT_READS-1:0] event_read_valid_i,
    input  queue_t [EVENT_READS-1:0] event_read_queue_i,
    output value_t [EVENT_READS-1:0] event_read_value_o,

    input  queue_t follow_queue_i,
    output value_t follow_value_o
);

  localparam int unsigned COPIES = EVENT_READS + 1;
  localparam int unsigned FOLLOW = EVENT_READS;

  // A value is known only once its queue has been written since the last
  // zero, so a flush or clear takes one cycle and no RAM content is assumed
  // after reset.
  logic [MAX_QUEUES-1:0] known_d;
  logic [MAX_QUEUES-1:0] known_q;
  logic write_en;
  logic write_last_q;
  value_t write_value_q;
  logic follow_primed_q;

  // Read ports, the follow port last
  logic [COPIES-1:0] read_en;
  queue_t [COPIES-1:0] read_queue;
  queue_t [COPIES-1:0] read_queue_d;
  queue_t [COPIES-1:0] read_queue_q;
  logic [COPIES-1:0] known_read_q;
  logic [COPIES-1:0] forward_q;
  value_t [COPIES-1:0] ram_value;
  value_t [COPIES-1:0] read_value;

  // Take the write unless its queue is zeroed in the same cycle
  assign write_en = write_valid_i && !clear_i && !(zero_valid_i && zero_queue_i == write_queue_i);

  always_comb begin
    known_d = known_q;
    if (write_en) begin
      known_d[write_queue_i] = 1'b1;
    end
    if (zero_valid_i) begin
      known_d[zero_queue_i] = 1'b0;
    end
    if (clear_i) begin
      known_d = '0;
    end
  end

  // Address the copies
  // The follow port reads again after its address moves and while writes
  // land, and otherwise the RAM output holds, so it is idle when nothing
  // changes.
  for (genvar port = 0; port < EVENT_READS; port++) begin : g_event
    assign read_en[port] = event_read_valid_i[port];
    assign read_queue[port] = event_read_queue_i[port];
    assign event_read_value_o[port] = read_value[port];
  end

  assign read_en[FOLLOW] = !follow_primed_q || follow_queue_i != read_queue_q[FOLLOW]
      || write_en || write_last_q;
  assign read_queue[FOLLOW] = follow_queue_i;
  assign follow_value_o = read_value[FOLLOW];

  // Look up the known bit of each read a cycle ahead
  // It is the bit the read would find when its data is out, and taken from
  // flops, it keeps the 512-way select off the path from the RAM.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_known
    assign read_queue_d[copy] = read_en[copy] ? read_queue[copy] : read_queue_q[copy];

    `PBM_ASSERT(known_read_a, known_read_q[copy] == known_q[read_queue_q[copy]])
  end

  // One copy per read port, all written together
  // A read in the cycle of a write to the same word returns the old word, so
  // that write is forwarded from flops.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    pbm_ram_1r1w #(
        .DEPTH(MAX_QUEUES),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i       (clk_i),
        .write_en_i  (write_en),
        .write_addr_i(write_queue_i),
        .write_data_i(write_value_i),
        .read_en_i   (read_en[copy]),
        .read_addr_i (read_queue[copy]),
        .read_data_o (ram_value[copy])
    );

    always_comb begin
      read_value[copy] = '0;
      if (forward_q[copy]) begin
        read_value[copy] = write_value_q;
      end else if (known_read_q[copy]) begin
        read_value[copy] = ram_value[copy];
      end
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q         <= '0;
      write_last_q    <= 1'b0;
      follow_primed_q <= 1'b0;
      read_queue_q    <= '0;
      known_read_q    <= '0;
      forward_q       <= '0;
    end else begin
      known_q         <= known_d;
      write_last_q    <= write_en;
      follow_primed_q <= 1'b1;
      read_queue_q    <= read_queue_d;
      for (int unsigned copy = 0; copy < COPIES; copy++) begin
        known_read_q[copy] <= known_d[read_queue_d[copy]];
        forward_q[copy] <= write_en && write_queue_i == read_queue[copy];
      end
    end
  end

  // Last written value
  // Qualified by forward_q, so it needs no reset.
  always_ff @(posedge clk_i) begin
    if (write_en) begin
      write_value_q <= write_value_i;
    end
  end

  // Assertions
  `PBM_ASSERT_KNOWN(write_valid_known_a, write_valid_i)
  `PBM_ASSERT_KNOWN(zero_valid_known_a, zero_valid_i)

endmodule
