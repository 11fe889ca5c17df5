// Tail picks testbench

module pbm_tail_picks_tb
  import pbm_pkg::*;
#(
    parameter int unsigned GRANTLESS = 0,
    parameter int unsigned RANDOM_CYCLES = 20000
);

  localparam int unsigned RING_ENTRIES = 64;
  localparam int unsigned RING_BITS = $clog2(RING_ENTRIES);
  localparam int unsigned URGENT_ENTRIES = 16;
  localparam int unsigned BLOCK = (GRANTLESS != 0) ? 4 : 16;
  localparam int unsigned QUEUES = (GRANTLESS != 0) ? 64 : 256;
  localparam int unsigned RING_SPARE = 48;
  localparam int unsigned RING_TRICKLE = 3;
  localparam int unsigned LATENCY_MIN = 8;
  localparam int unsigned LATENCY_MAX = 20;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned THROTTLE_GAP = 4;
  localparam int unsigned FULL_DECISIONS = 8;
  // Decide b cells every b + 1 cycles once the ring opens, just below the one
  // entry per cycle that it returns, so the owed cells drain slowly.
  localparam int unsigned OPEN_GAP = BLOCK + 1;
  localparam int unsigned OPEN_CYCLES = 2000;
  localparam int unsigned EPISODE_CYCLES = 400;
  localparam int unsigned OWED_LIMIT = (URGENT_ENTRIES + FULL_DECISIONS) * BLOCK;
  // One ring entry returns per open cycle, so the owed cells ahead of a
  // decision, never more than OWED_LIMIT, move within that many open cycles;
  // the rest covers the ring latency and the pick pipeline.
  localparam int unsigned CREDIT_BOUND = OWED_LIMIT + LATENCY_MAX + 64;
  localparam int unsigned DRAIN_CYCLES = CREDIT_BOUND + 100;
  localparam int unsigned STALL_LIMIT = 2 * CREDIT_BOUND;
  localparam int unsigned MAX_CYCLES = 2 * OPEN_CYCLES + 3 * DRAIN_CYCLES + RANDOM_CYCLES + 1000;

  typedef logic [SLOT_COUNT_BITS-1:0] credit_t;
  typedef logic [RING_BITS:0] ring_count_t;

  typedef enum logic [2:0] {
    PHASE_RESET,
    PHASE_THROTTLE,
    PHASE_OPEN,
    PHASE_SETTLE,
    PHASE_RANDOM,
    PHASE_DRAIN
  } phase_e;

  typedef struct {
    int unsigned serial;
    int unsigned queue;
    int unsigned cycle;
    int unsigned cells;
    int unsigned left;
    int unsigned waited;
  } decision_t;

  logic clk_i;
  logic rst_ni;

  // Inputs
  logic [MAX_QUEUES-1:0] transfer_ready;
  queue_t transfer_read_queue;
  slot_count_t read_unwritten_q;
  credit_t read_credit_q;
  slot_count_t read_unwritten;
  credit_t read_credit;
  logic credit_valid;
  queue_t decide_queue;
  logic grant_deciding;
  ring_count_t ring_available;

  // Outputs
  queue_t writeback_read_queue;
  logic pick_go;
  queue_t pick_queue;
  logic transfer_go;
  queue_t transfer_queue;
  ring_count_t transfer_count;
  logic transfer_credit;
  logic grantless_next;
  logic match;
  logic idle;

  pbm_tail_picks #(
      .CREDIT_BITS (SLOT_COUNT_BITS),
      .RING_ENTRIES(RING_ENTRIES)
  ) u_dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .clear_i                  (1'b0),
      .block_cells_i            (block_cells_t'(BLOCK)),
      .grantless_i              (GRANTLESS != 0),
      .writeback_active_i       (1'b0),
      .above_high_i             (1'b0),
      .flush_i                  ('0),
      .writeback_ready_i        ('0),
      .transfer_ready_i         (transfer_ready),
      .head_short_i             ('0),
      .below_target_i           ('0),
      .grant_valid_i            (1'b0),
      .grant_queue_i            ('0),
      .writeback_read_queue_o   (writeback_read_queue),
      .writeback_read_full_i    (1'b0),
      .writeback_read_free_i    (1'b0),
      .transfer_read_queue_o    (transfer_read_queue),
      .transfer_read_unwritten_i(read_unwritten_q),
      .transfer_read_credit_i   (read_credit_q),
      .transfer_read_dram_i     (1'b0),
      .transfer_read_busy_i     (1'b0),
      .decide_valid_i           (credit_valid),
      .decide_queue_i           (decide_queue),
      .credit_valid_i           (credit_valid),
      .grant_deciding_i         (grant_deciding),
      .table_ready_i            (1'b1),
      .request_ready_i          (1'b1),
      .writes_stopped_i         (1'b0),
      .write_start_i            (1'b0),
      .append_fail_i            (1'b0),
      .cell_job_ready_i         (1'b1),
      .cell_job_valid_i         (1'b0),
      .cell_job_cells_i         ('0),
      .cell_data_valid_i        (1'b0),
      .ring_available_i         (ring_available),
      .pick_go_o                (pick_go),
      .pick_queue_o             (pick_queue),
      .transfer_go_o            (transfer_go),
      .transfer_queue_o         (transfer_queue),
      .transfer_count_o         (transfer_count),
      .transfer_credit_o        (transfer_credit),
      .grantless_next_o         (grantless_next),
      .match_o                  (match),
      .idle_o                   (idle)
  );

  // Clock
  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // Random numbers from the seed name
  string seed_name;
  `include "pbm_tb_random.svh"

  function automatic int unsigned below(int unsigned limit);
    return int'(next_random() % longint'(limit));
  endfunction

  function automatic int unsigned between(int unsigned low, int unsigned high);
    return low + below(high - low + 1);
  endfunction

  // Queue state model
  int unsigned credit[QUEUES];
  int unsigned unwritten[QUEUES];
  decision_t decisions[$];
  int unsigned owed;

  // Append ring model
  int unsigned ring_free;
  int unsigned ring_held;
  int unsigned ring_returns[$];
  int unsigned latency_low;
  int unsigned latency_high;

  // Stimulus
  phase_e phase;
  int unsigned cycle;
  int unsigned phase_start;
  int unsigned open_cycle;
  int unsigned next_decision;
  int unsigned rotation;
  int unsigned throttle_end;
  int unsigned gap_low;
  int unsigned gap_high;
  int unsigned arrival_percent;
  int unsigned deciding_percent;

  // Counters
  int unsigned serial;
  int unsigned made;
  int unsigned full_decisions;
  int unsigned moved_decisions;
  int unsigned transfers;
  int unsigned short_transfers;
  int unsigned moved_cells;
  int unsigned worst_wait;
  int unsigned stall;

  function automatic int unsigned uncovered(int unsigned queue);
    return unwritten[queue] - credit[queue];
  endfunction

  task automatic fail(string what);
    $display("FAIL: %s (seed %s, cycle %0d, GRANTLESS=%0d, b=%0d)", what, seed_name, cycle,
             GRANTLESS, BLOCK);
    $fatal(1);
  endtask

  // Pick the next queue in a spread rotation that has b cells to cover
  function automatic int unsigned rotation_queue();
    for (int i = 0; i < QUEUES; i++) begin
      int unsigned queue = (rotation * 37 + 11) % QUEUES;
      rotation++;
      if (credit[queue] == 0 && uncovered(queue) >= BLOCK) begin
        return queue;
      end
    end
    return QUEUES;
  endfunction

  // Pick any queue that has b cells to cover
  function automatic int unsigned random_queue();
    for (int i = 0; i < 8; i++) begin
      int unsigned queue = below(QUEUES);
      if (uncovered(queue) >= BLOCK) begin
        return queue;
      end
    end
    return QUEUES;
  endfunction

  function automatic void new_episode();
    int unsigned gap_mean = between(BLOCK + BLOCK / 2, 3 * BLOCK);
    throttle_end = (below(3) == 0) ? cycle + between(20, 120) : cycle;
    gap_low = between(1, gap_mean);
    gap_high = 2 * gap_mean - gap_low;
    arrival_percent = between(10, 100);
    deciding_percent = (below(3) == 0) ? between(1, 15) : 0;
    latency_low = between(1, LATENCY_MIN);
    latency_high = between(latency_low, LATENCY_MAX);
  endfunction

  // Move to the next phase when this one is done
  function automatic void advance_phase();
    case (phase)
      PHASE_RESET: begin
        if (cycle >= RESET_CYCLES) begin
          phase = PHASE_THROTTLE;
          phase_start = cycle;
          ring_held = RING_SPARE - RING_TRICKLE;
          next_decision = cycle + 20;
          $display("pbm_tail_picks_tb: cycle %0d throttle the ring to %0d entries", cycle,
                   RING_TRICKLE);
        end
      end
      PHASE_THROTTLE: begin
        if (full_decisions >= FULL_DECISIONS) begin
          phase = PHASE_OPEN;
          phase_start = cycle;
          ring_held = 0;
          open_cycle = cycle;
          $display("pbm_tail_picks_tb: cycle %0d open the ring, %0d cells owed, %0d decisions",
                   cycle, owed, decisions.size());
        end
      end
      PHASE_OPEN: begin
        if (cycle - phase_start >= OPEN_CYCLES) begin
          phase = PHASE_SETTLE;
          phase_start = cycle;
          $display("pbm_tail_picks_tb: cycle %0d stop deciding, %0d cells owed", cycle, owed);
        end
      end
      PHASE_SETTLE: begin
        if (cycle - phase_start >= DRAIN_CYCLES) begin
          phase = PHASE_RANDOM;
          phase_start = cycle;
          $display("pbm_tail_picks_tb: cycle %0d start the random phase", cycle);
        end
      end
      PHASE_RANDOM: begin
        if (cycle - phase_start >= RANDOM_CYCLES) begin
          phase = PHASE_DRAIN;
          phase_start = cycle;
          ring_held = 0;
          latency_low = LATENCY_MIN;
          latency_high = LATENCY_MAX;
          $display("pbm_tail_picks_tb: cycle %0d drain, %0d cells owed", cycle, owed);
        end else if ((cycle - phase_start) % EPISODE_CYCLES == 0) begin
          new_episode();
        end
      end
      default: ;
    endcase
  endfunction

  // Decide whether a credit decision is made in this cycle
  function automatic int unsigned decision_queue();
    int unsigned queue = QUEUES;
    case (phase)
      PHASE_THROTTLE, PHASE_OPEN: begin
        if (cycle >= next_decision) begin
          queue = rotation_queue();
          if (queue != QUEUES) begin
            next_decision = cycle + ((phase == PHASE_THROTTLE) ? THROTTLE_GAP : OPEN_GAP);
          end
        end
      end
      PHASE_RANDOM: begin
        if (cycle >= next_decision && owed + BLOCK <= OWED_LIMIT) begin
          queue = random_queue();
          if (queue != QUEUES) begin
            next_decision = cycle + between(gap_low, gap_high);
          end
        end
      end
      default: ;
    endcase
    return queue;
  endfunction

  // Count the decisions that still owe credit
  function automatic int unsigned owing_decisions();
    int unsigned count = 0;
    foreach (decisions[i]) begin
      if (decisions[i].left != 0) begin
        count++;
      end
    end
    return count;
  endfunction

  // Watchdog
  always @(posedge clk_i) begin
    if (cycle > MAX_CYCLES) begin
      fail($sformatf("watchdog, run longer than %0d cycles", MAX_CYCLES));
    end
    if (stall > STALL_LIMIT) begin
      fail($sformatf("watchdog, no transfer for %0d cycles with %0d cells owed", stall, owed));
    end
  end

  // Main loop
  initial begin
    int unsigned queue;
    int unsigned read_queue;
    int unsigned count;
    int unsigned take;
    int unsigned due;

    if (!$value$plusargs("seed_name=%s", seed_name)) begin
      seed_name = "default";
    end
    random_state = hash_name(seed_name) | 64'd1;
    $display("pbm_tail_picks_tb: GRANTLESS=%0d b=%0d QUEUES=%0d bound %0d open cycles, seed %s",
             GRANTLESS, BLOCK, QUEUES, CREDIT_BOUND, seed_name);

    // Start every queue with two blocks unwritten
    foreach (credit[i]) begin
      credit[i] = 0;
      unwritten[i] = 2 * BLOCK;
    end
    owed = 0;
    ring_free = RING_SPARE;
    ring_held = 0;
    latency_low = LATENCY_MIN;
    latency_high = LATENCY_MAX;
    phase = PHASE_RESET;
    phase_start = 0;
    open_cycle = 0;
    next_decision = 0;
    rotation = 0;
    throttle_end = 0;
    gap_low = BLOCK;
    gap_high = BLOCK;
    arrival_percent = 0;
    deciding_percent = 0;
    serial = 0;
    made = 0;
    full_decisions = 0;
    moved_decisions = 0;
    transfers = 0;
    short_transfers = 0;
    moved_cells = 0;
    worst_wait = 0;
    stall = 0;

    rst_ni = 1'b0;
    transfer_ready = '0;
    read_unwritten_q = '0;
    read_credit_q = '0;
    read_unwritten = '0;
    read_credit = '0;
    credit_valid = 1'b0;
    decide_queue = '0;
    grant_deciding = 1'b0;
    ring_available = '0;

    for (cycle = 0; phase != PHASE_DRAIN || cycle - phase_start < DRAIN_CYCLES; cycle++) begin
      @(negedge clk_i);
      rst_ni = (cycle >= RESET_CYCLES);
      advance_phase();

      // Throttle the ring in random episodes
      if (phase == PHASE_RANDOM) begin
        ring_held = (cycle < throttle_end) ? RING_SPARE - between(0, RING_TRICKLE) : 0;
      end

      // Drive the inputs of this cycle
      queue = decision_queue();
      credit_valid = (queue != QUEUES);
      decide_queue = queue_t'(credit_valid ? queue : below(QUEUES));
      grant_deciding = (phase == PHASE_RANDOM) && !credit_valid && below(100) < deciding_percent;
      ring_available = ring_count_t'((ring_free > ring_held) ? ring_free - ring_held : 0);
      read_credit_q = read_credit;
      read_unwritten_q = read_unwritten;
      for (int q = 0; q < MAX_QUEUES; q++) begin
        transfer_ready[q] = (q < QUEUES) && credit[q] != 0 && unwritten[q] != 0;
      end
      #1;

      // Check the outputs against the model
      if (rst_ni) begin
        if (pick_go !== 1'b0) begin
          fail("writeback pick with writeback inactive");
        end
        if (grantless_next !== 1'b0) begin
          fail("grantless transfer sized with head_short_i low");
        end
        if (transfer_go === 1'b1) begin
          if (transfer_credit !== 1'b1) begin
            fail($sformatf("grantless transfer of queue %0d with head_short_i low", transfer_queue
                 ));
          end
          if (int'(transfer_queue) >= QUEUES) begin
            fail($sformatf("transfer of queue %0d, which was never ready", transfer_queue));
          end
          if (transfer_count == '0 || transfer_count > ring_available) begin
            fail($sformatf(
                 "transfer of %0d cells of queue %0d with %0d ring entries free",
                 transfer_count,
                 transfer_queue,
                 ring_available
                 ));
          end
          if (transfer_count > credit[transfer_queue] ||
              transfer_count > unwritten[transfer_queue]) begin
            fail($sformatf(
                 "transfer of %0d cells of queue %0d with credit %0d and %0d unwritten",
                 transfer_count,
                 transfer_queue,
                 credit[transfer_queue],
                 unwritten[transfer_queue]
                 ));
          end
        end else if (transfer_go !== 1'b0) begin
          fail("transfer_go_o unknown");
        end
      end

      // Move the transferred cells
      read_queue = transfer_read_queue;
      if (rst_ni && transfer_go) begin
        queue = transfer_queue;
        count = transfer_count;
        if (count < credit[queue]) begin
          short_transfers++;
        end
        credit[queue] -= count;
        unwritten[queue] -= count;
        owed -= count;
        ring_free -= count;
        transfers++;
        moved_cells += count;
        stall = 0;
        due   = (ring_returns.size() != 0) ? ring_returns[$] : 0;
        if (due < cycle + between(latency_low, latency_high)) begin
          due = cycle + between(latency_low, latency_high);
        end
        for (int i = 0; i < count; i++) begin
          ring_returns.push_back(due);
        end

        // Settle the oldest decisions of the queue
        foreach (decisions[i]) begin
          if (count != 0 && decisions[i].queue == queue && decisions[i].left != 0) begin
            take = (decisions[i].left < count) ? decisions[i].left : count;
            decisions[i].left -= take;
            count -= take;
            if (decisions[i].left == 0) begin
              moved_decisions++;
              if (decisions[i].waited > worst_wait) begin
                worst_wait = decisions[i].waited;
              end
            end
          end
        end
      end else if (owed != 0) begin
        stall++;
      end

      // Record the credit decision
      if (rst_ni && credit_valid) begin
        queue = decide_queue;
        if (owing_decisions() >= URGENT_ENTRIES) begin
          full_decisions++;
        end
        credit[queue] += BLOCK;
        owed += BLOCK;
        made++;
        decisions.push_back('{serial, queue, cycle, BLOCK, BLOCK, 0});
        serial++;
      end

      // Drop settled decisions and check the others against the bound
      while (decisions.size() != 0 && decisions[0].left == 0) begin
        void'(decisions.pop_front());
      end
      foreach (decisions[i]) begin
        if (decisions[i].left != 0 && ring_held == 0) begin
          decisions[i].waited++;
          if (decisions[i].waited > CREDIT_BOUND) begin
            fail($sformatf(
                 {
                   "credit not moved in time: queue %0d decided in cycle %0d, ",
                   "%0d of %0d cells left after %0d open cycles (bound %0d), ",
                   "ring open since cycle %0d, %0d cells owed"
                 },
                 decisions[i].queue,
                 decisions[i].cycle,
                 decisions[i].left,
                 decisions[i].cells,
                 decisions[i].waited,
                 CREDIT_BOUND,
                 open_cycle,
                 owed
                 ));
          end
        end
      end

      // Return one ring entry
      if (ring_returns.size() != 0 && ring_returns[0] <= cycle) begin
        void'(ring_returns.pop_front());
        ring_free++;
      end

      // Add arrivals to queues short of two blocks
      if (phase == PHASE_RANDOM && below(100) < arrival_percent) begin
        queue = below(QUEUES);
        if (uncovered(queue) < 2 * BLOCK) begin
          unwritten[queue] += between(1, BLOCK);
        end
      end else if (phase == PHASE_THROTTLE || phase == PHASE_OPEN) begin
        queue = below(QUEUES);
        if (uncovered(queue) < 2 * BLOCK) begin
          unwritten[queue] += 1;
        end
      end

      // Take the counter read of the next cycle after this edge's updates
      read_credit = '0;
      read_unwritten = '0;
      if (read_queue < QUEUES) begin
        read_credit = credit_t'(credit[read_queue]);
        read_unwritten = slot_count_t'(unwritten[read_queue]);
      end
    end

    $display("%s", $sformatf({"pbm_tail_picks_tb: %0d decisions (%0d behind %0d owing), ",
                              "%0d settled, %0d transfers (%0d short), %0d cells, ",
                              "longest wait %0d open cycles"}, made, full_decisions,
                               URGENT_ENTRIES, moved_decisions, transfers, short_transfers,
                               moved_cells, worst_wait));
    if (owed != 0 || decisions.size() != 0) begin
      fail($sformatf("%0d cells owed after the drain", owed));
    end
    if (idle !== 1'b1) begin
      fail("picks not idle after the drain");
    end
    if (full_decisions < FULL_DECISIONS || short_transfers == 0 || made < OPEN_CYCLES / OPEN_GAP) begin
      fail("stimulus too weak");
    end
    $display("PASS");
    $finish;
  end

endmodule
