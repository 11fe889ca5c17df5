// RAM wrapper testbench

module pbm_ram_1r1w_tb #(
    parameter int unsigned DEPTH  = 512,
    parameter int unsigned WIDTH  = 72,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CHUNKS = (WIDTH + 63) / 64;
  localparam int unsigned PHASE_CYCLES = 500;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;
  localparam int unsigned MAX_REPORTS = 10;

  typedef logic [ADDR_BITS-1:0] addr_t;
  typedef logic [WIDTH-1:0] word_t;

  logic  clk;
  logic  write_en;
  addr_t write_addr;
  word_t write_data;
  logic  read_en;
  addr_t read_addr;
  word_t read_data;

  pbm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i       (clk),
      .write_en_i  (write_en),
      .write_addr_i(write_addr),
      .write_data_i(write_data),
      .read_en_i   (read_en),
      .read_addr_i (read_addr),
      .read_data_o (read_data)
  );

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Random numbers from the seed name
  `include "pbm_tb_random.svh"

  function automatic int unsigned below(int unsigned limit);
    return int'(next_random() % longint'(limit));
  endfunction

  function automatic word_t random_word();
    logic [CHUNKS*64-1:0] wide;
    for (int i = 0; i < CHUNKS; i++) begin
      wide[i*64+:64] = next_random();
    end
    return word_t'(wide);
  endfunction

  // Reference model
  word_t model[DEPTH];
  bit written[DEPTH];
  word_t expected;
  bit expected_known;

  // Stimulus phases
  int unsigned write_percent;
  int unsigned read_percent;
  int unsigned window_base;
  int unsigned window_size;

  function automatic addr_t pick_address();
    return addr_t'((window_base + below(window_size)) % DEPTH);
  endfunction

  function automatic void new_phase();
    write_percent = below(101);
    read_percent  = below(101);
    window_base   = below(DEPTH);
    case (below(
        3
    ))
      0: window_size = DEPTH;
      1: window_size = 1 + below(4);
      default: window_size = 1 + below(DEPTH);
    endcase
  endfunction

  // Counters
  int unsigned errors;
  int unsigned checks;
  int unsigned holds;
  int unsigned collisions;
  int unsigned cycle;

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog expired after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Main loop
  initial begin
    string seed_name;

    if (!$value$plusargs("seed_name=%s", seed_name)) begin
      seed_name = "default";
    end
    random_state = hash_name(seed_name) | 64'd1;
    $display("pbm_ram_1r1w_tb: DEPTH=%0d WIDTH=%0d CYCLES=%0d seed %s", DEPTH, WIDTH, CYCLES,
             seed_name);

    for (int i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end
    expected = '0;
    expected_known = 1'b0;
    errors = 0;
    checks = 0;
    holds = 0;
    collisions = 0;
    write_en = 1'b0;
    read_en = 1'b0;
    write_addr = '0;
    read_addr = '0;
    write_data = '0;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Check the word from the previous edge
      if (expected_known) begin
        checks++;
        if (!read_en) begin
          holds++;
        end
        if (read_data !== expected) begin
          errors++;
          if (errors <= MAX_REPORTS) begin
            $display("FAIL: cycle %0d read data %h, expected %h", cycle, read_data, expected);
          end
        end
      end

      // Drive the next cycle
      if (cycle % PHASE_CYCLES == 0) begin
        new_phase();
      end
      write_en   = below(100) < write_percent;
      write_addr = pick_address();
      write_data = random_word();
      read_en    = below(100) < read_percent;
      read_addr  = pick_address();

      // Update the model as the edge will
      if (read_en) begin
        expected_known = written[read_addr];
        expected = model[read_addr];
        if (write_en && write_addr == read_addr) begin
          collisions++;
        end
      end
      if (write_en) begin
        model[write_addr]   = write_data;
        written[write_addr] = 1'b1;
      end
    end

    $display("pbm_ram_1r1w_tb: %0d checks, %0d while holding, %0d same-address collisions", checks,
             holds, collisions);
    if (checks < CYCLES / 4 || holds == 0 || collisions == 0) begin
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
