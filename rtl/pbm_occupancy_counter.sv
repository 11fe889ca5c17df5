// Per-queue event counter in RAM

`include "pbm_assert.svh"

module pbm_occupancy_counter
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    input logic   count_valid_i,
    input queue_t count_queue_i,

    input logic   zero_valid_i,
    input queue_t zero_queue_i,

    input  queue_t       read_queue_i,
    output queue_count_t read_count_o,

    output logic idle_o
);

  // A count is known only once its queue has been written since the last
  // zero, so clearing a queue or all of them takes one cycle and never
  // depends on RAM contents.
  logic         [MAX_QUEUES-1:0] known_d;
  logic         [MAX_QUEUES-1:0] known_q;

  // Read-modify-write pipeline
  logic                          update_valid_q;
  queue_t                        update_queue_q;
  queue_count_t                  update_ram;
  queue_count_t                  update_base;
  queue_count_t                  update_count;
  logic                          update_write;

  // Write of the previous cycle
  logic                          last_valid_q;
  queue_t                        last_queue_q;
  queue_count_t                  last_count_q;

  // Read port
  logic                          read_primed_q;
  queue_t                        read_queue_q;
  logic                          read_en;
  queue_count_t                  read_ram;

  // Look up the known flags
  logic                          known_entries  [MAX_QUEUES];
  logic                          update_known;
  logic                          read_known;

  always_comb begin
    for (int queue = 0; queue < MAX_QUEUES; queue++) begin
      known_entries[queue] = known_q[queue];
    end
  end

  pbm_mux #(
      .T      (logic),
      .ENTRIES(MAX_QUEUES)
  ) u_update_known (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .entries_i(known_entries),
      .select_i (update_queue_q),
      .entry_o  (update_known)
  );

  pbm_mux #(
      .T      (logic),
      .ENTRIES(MAX_QUEUES)
  ) u_read_known (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .entries_i(known_entries),
      .select_i (read_queue_q),
      .entry_o  (read_known)
  );

  // Add one
  // The RAM read issued in the cycle of the previous write returned the old
  // count, so a back-to-back update of one queue takes it from the flops.
  always_comb begin
    update_base = '0;
    if (update_known) begin
      update_base = (last_valid_q && (last_queue_q == update_queue_q)) ? last_count_q : update_ram;
    end
  end

  assign update_count = update_base + 1'b1;
  assign update_write = update_valid_q && !clear_i
      && !(zero_valid_i && (zero_queue_i == update_queue_q));

  // Track known counts
  always_comb begin
    known_d = known_q;
    if (update_write) begin
      known_d[update_queue_q] = 1'b1;
    end
    if (zero_valid_i) begin
      known_d[zero_queue_i] = 1'b0;
    end
    if (clear_i) begin
      known_d = '0;
    end
  end

  // Read the addressed queue
  // The read is repeated while writes land and after the address moves, and
  // otherwise the RAM output holds, so the port is idle when nothing changes.
  assign read_en = !read_primed_q || (read_queue_i != read_queue_q) || update_write || last_valid_q;

  always_comb begin
    read_count_o = '0;
    if (read_known) begin
      read_count_o = (last_valid_q && (last_queue_q == read_queue_q)) ? last_count_q : read_ram;
    end
  end

  pbm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH(QUEUE_COUNT_BITS)
  ) u_update_ram (
      .clk_i       (clk_i),
      .write_en_i  (update_write),
      .write_addr_i(update_queue_q),
      .write_data_i(update_count),
      .read_en_i   (count_valid_i),
      .read_addr_i (count_queue_i),
      .read_data_o (update_ram)
  );

  pbm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH(QUEUE_COUNT_BITS)
  ) u_read_ram (
      .clk_i       (clk_i),
      .write_en_i  (update_write),
      .write_addr_i(update_queue_q),
      .write_data_i(update_count),
      .read_en_i   (read_en),
      .read_addr_i (read_queue_i),
      .read_data_o (read_ram)
  );

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q        <= '0;
      update_valid_q <= 1'b0;
      update_queue_q <= '0;
      last_valid_q   <= 1'b0;
      last_queue_q   <= '0;
      read_primed_q  <= 1'b0;
      read_queue_q   <= '0;
    end else begin
      known_q        <= known_d;
      update_valid_q <= count_valid_i && !clear_i;
      if (count_valid_i) begin
        update_queue_q <= count_queue_i;
      end
      last_valid_q <= update_write;
      if (update_write) begin
        last_queue_q <= update_queue_q;
      end
      read_primed_q <= 1'b1;
      read_queue_q  <= read_queue_i;
    end
  end

  // Last written count
  // Qualified by last_valid_q, so it needs no reset.
  always_ff @(posedge clk_i) begin
    if (update_write) begin
      last_count_q <= update_count;
    end
  end

  assign idle_o = !update_valid_q;

  // Assertions
  `PBM_ASSERT_KNOWN(count_known_a, count_valid_i)
  `PBM_ASSERT_KNOWN(zero_known_a, zero_valid_i)
  `PBM_ASSERT_KNOWN(read_queue_known_a, read_queue_i)
  `PBM_ASSERT_NEVER(update_unknown_queue_a, update_valid_q && $isunknown(update_queue_q))

endmodule
