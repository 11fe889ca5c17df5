// FIFO testbench

module pbm_fifo_tb #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned CYCLES = 40000
);

  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1);
  localparam int unsigned PHASE_CYCLES = 400;
  localparam int unsigned STALL_LIMIT = 2000;
  localparam int unsigned MAX_REPORTS = 10;

  typedef struct packed {
    logic [15:0] serial;
    logic [22:0] payload;
  } item_t;

  logic clk_i;
  logic rst_ni;
  logic clear;
  logic push_valid;
  logic push_ready;
  item_t push_data;
  logic pop_valid;
  logic pop_ready;
  item_t pop_data;
  logic [COUNT_BITS-1:0] count;

  pbm_fifo #(
      .T    (item_t),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  // Clock
  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // Random numbers from the seed name
  `include "pbm_tb_random.svh"

  function automatic int unsigned below(int unsigned limit);
    return int'(next_random() % longint'(limit));
  endfunction

  // Reference model
  item_t model[$];

  // Stimulus phases
  int unsigned push_percent;
  int unsigned pop_percent;
  int unsigned clear_permille;
  int unsigned reset_permille;

  function automatic void new_phase();
    push_percent = below(101);
    pop_percent = below(101);
    clear_permille = (below(4) == 0) ? below(50) : 0;
    reset_permille = (below(8) == 0) ? below(20) : 0;
  endfunction

  // Counters
  int unsigned errors;
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_cycles;
  int unsigned clears;
  int unsigned clear_pushes;
  int unsigned resets;
  int unsigned stall;
  int unsigned cycle;
  logic [15:0] serial;

  task automatic check(string what, logic ok);
    if (!ok) begin
      errors++;
      if (errors <= MAX_REPORTS) begin
        $display("FAIL: cycle %0d %s (count %0d, model %0d)", cycle, what, count, model.size());
      end
    end
  endtask

  // Watchdog
  always @(posedge clk_i) begin
    if (stall > STALL_LIMIT) begin
      $display("FAIL: watchdog, no pop for %0d cycles with %0d items held", stall, model.size());
      $fatal(1);
    end
  end

  // Main loop
  initial begin
    string seed_name;
    logic  push;
    logic  pop;
    int    reset_cycles;

    if (!$value$plusargs("seed_name=%s", seed_name)) begin
      seed_name = "default";
    end
    random_state = hash_name(seed_name) | 64'd1;
    $display("pbm_fifo_tb: DEPTH=%0d CYCLES=%0d seed %s", DEPTH, CYCLES, seed_name);

    errors = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    clears = 0;
    clear_pushes = 0;
    resets = 0;
    stall = 0;
    serial = '0;
    reset_cycles = 3;
    rst_ni = 1'b0;
    clear = 1'b0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);

      // Leave or enter reset
      if (reset_cycles > 0) begin
        reset_cycles--;
        rst_ni = 1'b0;
        model.delete();
      end else begin
        rst_ni = 1'b1;
      end
      #1;

      // Check outputs against the model
      check("pop_valid_o", pop_valid === (model.size() != 0));
      check("push_ready_o", push_ready === (model.size() < DEPTH));
      check("count_o", count === COUNT_BITS'(model.size()));
      if (model.size() != 0) begin
        check("pop_data_o", pop_data === model[0]);
      end
      if (model.size() == DEPTH) begin
        full_cycles++;
      end

      // Drive the next cycle
      if (cycle % PHASE_CYCLES == 0) begin
        new_phase();
      end
      if (!(push_valid && !push_ready) || below(16) == 0) begin
        push_valid = below(100) < push_percent;
        push_data  = item_t'({serial, 23'(next_random())});
      end
      pop_ready = below(100) < pop_percent;
      clear = below(1000) < clear_permille;
      if (rst_ni && below(1000) < reset_permille) begin
        reset_cycles = 1 + below(3);
        resets++;
      end

      // Update the model as the edge will
      push = rst_ni && push_valid && push_ready;
      pop  = rst_ni && pop_valid && pop_ready;
      if (pop) begin
        pops++;
      end
      if (push) begin
        pushes++;
        serial++;
      end
      if (rst_ni && clear) begin
        clears++;
        model.delete();
        if (push) begin
          clear_pushes++;
        end
      end else if (pop) begin
        void'(model.pop_front());
      end
      if (push) begin
        model.push_back(push_data);
      end

      // Count cycles without progress
      if (pop || model.size() == 0 || !pop_ready || !rst_ni) begin
        stall = 0;
      end else begin
        stall++;
      end
    end

    $display(
        "pbm_fifo_tb: %0d pushes, %0d pops, %0d full cycles, %0d clears (%0d with a push), %0d resets",
        pushes, pops, full_cycles, clears, clear_pushes, resets);
    if (pops < CYCLES / 8 || full_cycles == 0 || clear_pushes == 0 || resets == 0) begin
      $display("FAIL: stimulus too weak");
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL: %0d mismatches", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
