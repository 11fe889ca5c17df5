// Replenishment scheduler testbench

module pbm_replenish_tb
  import pbm_pkg::*;
#(
    parameter int    MODE                          = 0,
    parameter string SCENARIO                      = "mixed",
    parameter int    CYCLES                        = 100000,
    parameter bit    MODE_SWITCH                   = 1'b0,
    parameter bit    REQUIRE_OFFSETS               = 1'b0,
    parameter int    MIN_CELLS_PER_THOUSAND_CYCLES = 0
);

  localparam int unsigned PARTICIPANT_SLOTS = MAX_QUEUES + 1;
  localparam int unsigned PHASE_CYCLES = 1500;
  localparam int unsigned QUIET_LIMIT = 64;
  localparam int unsigned MAX_REPORTS = 10;
  localparam int unsigned OFFSETS = 5;

  // Grant latency bounds from the decision point, by policy
  localparam int LOOKAHEAD_DEADLINE = 8;
  localparam int LOW_LATENCY_DEADLINE = 3;

  // Read tracker model for the tokens scenario: a grant's read command is
  // taken 10 cycles after the grant, ARVALID follows one cycle later, and
  // the ID is free again 129 cycles after ARVALID (last beat at ARVALID +
  // 128, checked one cycle later).
  localparam int GRANT_TO_COMMAND = 10;
  localparam int ID_HOLD = 129;
  localparam int RATE_WARMUP = 2000;

  typedef enum int {
    TRAFFIC_UNIFORM,
    TRAFFIC_HOT,
    TRAFFIC_FEW,
    TRAFFIC_PHANTOM,
    TRAFFIC_SWEEP
  } traffic_e;

  logic clk_i;
  logic rst_ni;
  pbm_cfg_t cfg;
  logic clear;
  logic request_valid;
  request_event_t request;
  logic commit_valid;
  commit_t commit;
  logic [MAX_QUEUES-1:0] head_short;
  id_count_t read_ids_free;
  logic read_taken;
  logic grant_settled;
  logic grantless_valid;
  queue_t grantless_queue;
  block_cells_t grantless_cells;
  logic grantless_next_valid;
  queue_t grantless_next_queue;
  logic grant_valid;
  queue_t grant_queue;
  logic [MAX_QUEUES-1:0] uncovered;
  logic [MAX_QUEUES-1:0] below_target;
  flush_state_t flush;
  logic flush_detach;
  logic flush_quiet;
  logic idle;

  pbm_replenish u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg),
      .clear_i               (clear),
      .request_valid_i       (request_valid),
      .request_i             (request),
      .commit_valid_i        (commit_valid),
      .commit_i              (commit),
      .head_short_i          (head_short),
      .read_ids_free_i       (read_ids_free),
      .read_taken_i          (read_taken),
      .grant_settled_i       (grant_settled),
      .grantless_valid_i     (grantless_valid),
      .grantless_queue_i     (grantless_queue),
      .grantless_cells_i     (grantless_cells),
      .grantless_next_valid_i(grantless_next_valid),
      .grantless_next_queue_i(grantless_next_queue),
      .grant_valid_o         (grant_valid),
      .grant_queue_o         (grant_queue),
      .uncovered_o           (uncovered),
      .below_target_o        (below_target),
      .flush_i               (flush),
      .flush_detach_i        (flush_detach),
      .flush_quiet_o         (flush_quiet),
      .idle_o                (idle)
  );

  // Clock
  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // Random numbers from the seed name
  `include "pbm_tb_random.svh"

  function automatic int below(int limit);
    return int'(next_random() % longint'(limit));
  endfunction

  // Mode
  int   mode;
  logic lookahead;
  int   queues;
  int   block;
  int   head_target;
  int   deadline;

  function automatic void set_mode(int new_mode);
    mode = new_mode;
    cfg = '0;
    cfg.mode = mode_e'(new_mode);
    cfg.mode_cfg = DEFAULT_MODE_TABLE[new_mode];
    lookahead = DEFAULT_MODE_TABLE[new_mode].policy == POLICY_ECQF;
    queues = int'(DEFAULT_MODE_TABLE[new_mode].num_queues);
    block = int'(DEFAULT_MODE_TABLE[new_mode].block_cells);
    head_target = int'(DEFAULT_MODE_TABLE[new_mode].head_target);
    deadline = lookahead ? LOOKAHEAD_DEADLINE : LOW_LATENCY_DEADLINE;
  endfunction

  // Lookahead reference
  // ECQF from its definition: each participant keeps the event numbers of
  // its requests that no grant covers yet, and the cells granted ahead of
  // its requests. Once every b events, the participant whose oldest uncovered
  // request is oldest gets b cells. Participant number queues is the phantom.
  longint unsigned waiting[PARTICIPANT_SLOTS][$];
  int credit[PARTICIPANT_SLOTS];
  int events_in_period;
  logic decision_pending;
  longint unsigned event_number;

  // Low-latency reference
  // MDQF from its definition: at least b cycles after the last decision, in
  // a cycle in which the read IDs counted free outnumber the grants not yet
  // settled, among queues with cells not yet granted and fewer granted cells
  // not yet requested than the head target, the one with the largest
  // requests-minus-granted is chosen. Grantless transfers count as granted
  // cells. The choice is granted b cells three cycles later, unless the
  // queue is then flushing, at the head target counting a grantless transfer
  // of that cycle, or named by the next grantless transfer. Ties go to the
  // first queue at or after the one following the previous winner. The head
  // list state plays no part.
  int deficit[MAX_QUEUES];
  int available[MAX_QUEUES];
  int first_queue;
  int free_cycles;
  int unsettled;
  logic chosen_valid;
  int chosen_queue;
  int chosen_cycle;
  logic apply_now;

  // Reads of the tokens scenario
  int read_command_cycles[$];
  int id_shown[$];
  int low_latency_grants;
  int low_latency_drops;
  int rate_grants;

  // Decisions awaiting their grant
  typedef struct {
    int queue;
    int decided;
    int more;
  } expected_t;

  expected_t expected[$];
  int last_decision;
  int slot;

  function automatic void model_reset();
    for (int p = 0; p < PARTICIPANT_SLOTS; p++) begin
      waiting[p].delete();
      credit[p] = 0;
    end
    for (int q = 0; q < MAX_QUEUES; q++) begin
      deficit[q]   = 0;
      available[q] = 0;
    end
    events_in_period = 0;
    decision_pending = 1'b0;
    first_queue = 0;
    free_cycles = 1000;
    unsettled = 0;
    chosen_valid = 1'b0;
    slot = 0;
    expected.delete();
    read_command_cycles.delete();
    id_shown.delete();
  endfunction

  function automatic logic flushing(int queue);
    return flush.active && (int'(flush.queue) == queue);
  endfunction

  function automatic logic uncovered_expected(int queue);
    if (queue >= queues) begin
      return 1'b0;
    end
    return lookahead ? (waiting[queue].size() != 0) : (deficit[queue] > 0);
  endfunction

  // Random traffic
  traffic_e traffic;
  int event_percent;
  int phantom_percent;
  int commit_percent;
  int read_id_percent;
  int grantless_percent;
  int hot_queue;
  int few_queues[4];
  int gap;
  int sweep;

  function automatic void new_phase(string scenario);
    if (scenario == "hot") begin
      traffic = (below(8) == 0) ? TRAFFIC_FEW : TRAFFIC_HOT;
    end else if (scenario == "pop_append") begin
      traffic = TRAFFIC_SWEEP;
    end else if ((scenario == "uniform") || (scenario == "tokens")) begin
      traffic = TRAFFIC_UNIFORM;
    end else begin
      traffic = traffic_e'(below(4));
    end
    event_percent = 20 + below(81);
    phantom_percent = (traffic == TRAFFIC_SWEEP) ? below(12) : below(40);
    commit_percent = below(101);
    read_id_percent = (below(4) == 0) ? below(101) : 100;
    grantless_percent = (below(2) == 0) ? 0 : below(30);
    if (scenario == "tokens") begin
      event_percent = 100;
      phantom_percent = 0;
      commit_percent = 100;
      grantless_percent = 0;
    end
    hot_queue = below(queues);
    foreach (few_queues[i]) begin
      few_queues[i] = below(queues);
    end
  endfunction

  function automatic int pick_participant();
    if (below(100) < phantom_percent) begin
      return queues;
    end
    case (traffic)
      TRAFFIC_HOT: return (below(100) < 85) ? hot_queue : below(queues);
      TRAFFIC_SWEEP: return hot_queue;
      TRAFFIC_FEW: return few_queues[below(4)];
      TRAFFIC_PHANTOM: return (below(4) == 0) ? below(queues) : queues;
      default: return below(queues);
    endcase
  endfunction

  // Pop and append coverage
  // Bins count leader appends of a granted queue from two cycles before its
  // grant to two cycles after, split by whether the queue had more than the
  // b requests that the grant covers when it was decided.
  int offset_bins[OFFSETS][2];
  int leader_cycle[PARTICIPANT_SLOTS][$];

  typedef struct {
    int queue;
    int cycle;
    int more;
  } grant_record_t;

  grant_record_t recent_grants[$];

  // Counters
  int errors;
  int decisions;
  int phantom_wins;
  int grants;
  int event_count;
  int flushes;
  int clears;
  int resets;
  int uncovered_checks;
  int cycle;

  task automatic check(string what, logic ok);
    if (!ok) begin
      errors++;
      if (errors <= MAX_REPORTS) begin
        $display("FAIL: cycle %0d %s", cycle, what);
      end
    end
  endtask

  // Lookahead decision over the events of the periods so far
  function automatic void decide_lookahead();
    logic found = 1'b0;
    int winner = 0;
    longint unsigned oldest = 0;
    int more;

    for (int p = 0; p <= queues; p++) begin
      if ((waiting[p].size() != 0) && !((p < queues) && flushing(
              p
          )) && (!found || (waiting[p][0] < oldest))) begin
        found  = 1'b1;
        winner = p;
        oldest = waiting[p][0];
      end
    end
    if (!found) begin
      return;
    end
    decisions++;
    last_decision = cycle;
    more = (waiting[winner].size() > block) ? 1 : 0;
    for (int i = 0; i < block; i++) begin
      if (waiting[winner].size() != 0) begin
        void'(waiting[winner].pop_front());
      end else begin
        credit[winner]++;
      end
    end
    if (winner == queues) begin
      phantom_wins++;
    end else begin
      expected.push_back('{winner, cycle, more});
    end
  endfunction

  // Low-latency choice in this cycle, if one is due
  function automatic void decide_low_latency();
    logic found = 1'b0;
    int   winner = 0;

    if ((free_cycles >= block - 1) && (int'(read_ids_free) > unsettled) && !chosen_valid) begin
      for (int step = 0; step < queues; step++) begin
        int q = (first_queue + step) % queues;
        if ((available[q] > 0) && ((-deficit[q]) < head_target) &&
            ((available[q] >= block) || (deficit[q] > 0)) && !flushing(
                q
            ) && (!found || (deficit[q] > deficit[winner]))) begin
          found  = 1'b1;
          winner = q;
        end
      end
    end
    if (!found) begin
      free_cycles++;
      return;
    end
    decisions++;
    last_decision = cycle;
    free_cycles   = 0;
    chosen_valid  = 1'b1;
    chosen_queue  = winner;
    chosen_cycle  = cycle;
  endfunction

  // Whether the low-latency choice is granted in this cycle
  function automatic logic low_latency_apply();
    int live;
    if (!chosen_valid || (cycle != chosen_cycle + LOW_LATENCY_DEADLINE) || clear) begin
      return 1'b0;
    end
    live = deficit[chosen_queue];
    if (grantless_valid && (int'(grantless_queue) == chosen_queue)) begin
      live -= int'(grantless_cells);
    end
    return !flushing(
        chosen_queue
    ) && ((-live) < head_target) &&
        !(grantless_next_valid && (int'(grantless_next_queue) == chosen_queue));
  endfunction

  // Read IDs still held in a cycle
  function automatic int count_held(int when);
    int held = 0;
    foreach (id_shown[i]) begin
      if ((id_shown[i] <= when) && (when < id_shown[i] + ID_HOLD)) begin
        held++;
      end
    end
    return held;
  endfunction

  // Read IDs not certain to be free READ_ID_LEAD cycles after the next cycle
  function automatic int count_unsure(int when);
    int unsure = 0;
    foreach (id_shown[i]) begin
      if ((id_shown[i] <= when) && (id_shown[i] + ID_HOLD > when + 1 + int'(READ_ID_LEAD))) begin
        unsure++;
      end
    end
    return unsure;
  endfunction

  // Lookahead event, with leader bookkeeping for the coverage bins
  function automatic void take_lookahead_event(int participant);
    if (credit[participant] != 0) begin
      credit[participant]--;
      return;
    end
    if ((waiting[participant].size() % block) == 0) begin
      leader_cycle[participant].push_back(cycle);
      if (leader_cycle[participant].size() > 4) begin
        void'(leader_cycle[participant].pop_front());
      end
      foreach (recent_grants[i]) begin
        if (recent_grants[i].queue == participant) begin
          offset_bins[cycle-recent_grants[i].cycle+2][recent_grants[i].more]++;
        end
      end
    end
    waiting[participant].push_back(event_number);
  endfunction

  // Main loop
  initial begin
    string seed_name;
    int flush_state;
    int flush_started;
    int reset_cycles;
    int participant;
    logic in_reset;
    logic settled;

    if (!$value$plusargs("seed_name=%s", seed_name)) begin
      seed_name = "default";
    end
    random_state = hash_name(seed_name) | 64'd1;
    $display("pbm_replenish_tb: seed %s, scenario %s, mode %0d, %0d cycles%s", seed_name, SCENARIO,
             MODE, CYCLES, MODE_SWITCH ? ", mode switches" : "");
    if (!(SCENARIO inside {"mixed", "uniform", "hot", "pop_append", "tokens"}) || (MODE < 0) ||
        (MODE >= int'(NUM_MODES))) begin
      $display("FAIL: no scenario %s in mode %0d", SCENARIO, MODE);
      $fatal(1);
    end

    errors = 0;
    decisions = 0;
    phantom_wins = 0;
    grants = 0;
    event_count = 0;
    flushes = 0;
    clears = 0;
    resets = 0;
    uncovered_checks = 0;
    event_number = 0;
    foreach (offset_bins[i, j]) begin
      offset_bins[i][j] = 0;
    end

    // Assert reset on an edge, so that no flop keeps its random start value
    // into the first clock edge, where the RAM wrappers check their addresses.
    set_mode(MODE);
    rst_ni = 1'b1;
    #1;
    rst_ni = 1'b0;
    clear = 1'b0;
    request_valid = 1'b0;
    request = '0;
    commit_valid = 1'b0;
    commit = '0;
    head_short = '0;
    read_ids_free = id_count_t'(READ_IDS);
    read_taken = 1'b0;
    grant_settled = 1'b0;
    grantless_valid = 1'b0;
    grantless_queue = '0;
    grantless_cells = '0;
    grantless_next_valid = 1'b0;
    grantless_next_queue = '0;
    low_latency_grants = 0;
    low_latency_drops = 0;
    rate_grants = 0;
    flush = '0;
    flush_detach = 1'b0;
    flush_state = 0;
    flush_started = 0;
    reset_cycles = 3;
    last_decision = -1000;
    gap = 0;
    sweep = 0;
    model_reset();
    new_phase(SCENARIO);

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);

      // Leave or enter reset
      in_reset = reset_cycles > 0;
      if (in_reset) begin
        reset_cycles--;
        rst_ni = 1'b0;
        model_reset();
        flush = '0;
        flush_state = 0;
        foreach (leader_cycle[p]) begin
          leader_cycle[p].delete();
        end
        recent_grants.delete();
      end else begin
        rst_ni = 1'b1;
      end

      if (cycle % PHASE_CYCLES == 0) begin
        new_phase(SCENARIO);
      end

      // Clear, with a mode switch when asked, while nothing is in flight
      clear = 1'b0;
      if (!in_reset && idle && (expected.size() == 0) && !decision_pending && !chosen_valid &&
          (SCENARIO != "tokens") && (flush_state == 0) && (below(
              4000
          ) == 0)) begin
        clear = 1'b1;
        clears++;
        if (MODE_SWITCH) begin
          set_mode((mode + 1) % int'(NUM_MODES));
          new_phase(SCENARIO);
        end
      end

      // Flush: start away from a decision in flight, wait for quiet, detach,
      // then end
      flush_detach = 1'b0;
      case (flush_state)
        0: begin
          if (!in_reset && !clear && ((cycle - last_decision) > deadline) &&
              (SCENARIO != "tokens") && (below(
                  3000
              ) == 0)) begin
            flush.active  = 1'b1;
            flush.queue   = queue_t'((below(2) == 0) ? hot_queue : below(queues));
            flush_state   = 1;
            flush_started = cycle;
            flushes++;
          end
        end
        1: begin
          if (flush_quiet && ((cycle - flush_started) >= 2)) begin
            flush_detach = 1'b1;
            flush_state  = 2;
          end else begin
            check("flush quiet within its limit", (cycle - flush_started) < QUIET_LIMIT);
          end
        end
        default: begin
          flush.active = 1'b0;
          flush_state  = 0;
        end
      endcase

      // Request event, refused as the phantom while its queue is flushing
      request_valid = 1'b0;
      if (!in_reset && !clear) begin
        if (gap != 0) begin
          gap--;
        end else if ((traffic == TRAFFIC_SWEEP) || (below(100) < event_percent)) begin
          participant = pick_participant();
          if (flushing(participant)) begin
            participant = queues;
          end
          request_valid = 1'b1;
          request.queue = participant_t'(participant);
          request.slot  = dl_slot_t'(slot);
          if ((traffic == TRAFFIC_HOT) && (below(6) == 0)) begin
            gap = below(block + 2);
          end
        end
      end

      // Commits and read IDs, which only low-latency mode uses, and head
      // state, which no mode uses
      commit_valid = !in_reset && !clear && (below(100) < commit_percent);
      commit.queue =
          queue_t'(((below(2) == 0) && (SCENARIO != "tokens")) ? hot_queue : below(queues));
      commit.slot = slot_t'(below(CELL_SLOTS));
      if (flushing(int'(commit.queue))) begin
        commit_valid = 1'b0;
      end
      if (below(4) == 0) begin
        head_short[below(queues)] ^= 1'b1;
      end
      if (below(64) == 0) begin
        head_short = MAX_QUEUES'(next_random());
      end

      // Read IDs, read commands and settled grants
      read_taken = 1'b0;
      grant_settled = 1'b0;
      if (SCENARIO == "tokens") begin
        if ((read_command_cycles.size() != 0) && (read_command_cycles[0] == cycle - 1)) begin
          void'(read_command_cycles.pop_front());
          read_taken = !in_reset;
          check("read command taken with a free read ID", count_held(cycle - 1) < READ_IDS);
          id_shown.push_back(cycle);
        end
        while ((id_shown.size() != 0) && (id_shown[0] + ID_HOLD <= cycle)) begin
          void'(id_shown.pop_front());
        end
        read_ids_free = id_count_t'(READ_IDS - count_unsure(cycle - 1));
      end else begin
        read_ids_free = (below(100) < read_id_percent) ? id_count_t'(READ_IDS) :
            id_count_t'(below(READ_IDS + 1));
        if (!lookahead && !in_reset && !clear) begin
          read_taken = (unsettled > 0) && (below(3) == 0);
          grant_settled = (unsettled > int'(read_taken)) && (below(3) == 0);
        end
      end

      // Grantless transfers, which only low-latency mode counts
      grantless_valid = !in_reset && !clear && (below(100) < grantless_percent);
      grantless_queue = queue_t'((below(2) == 0) ? hot_queue : below(queues));
      grantless_cells = block_cells_t'(1 + below(block));
      if (flushing(int'(grantless_queue))) begin
        grantless_valid = 1'b0;
      end
      grantless_next_valid = (grantless_percent != 0) && (below(8) == 0);
      grantless_next_queue = queue_t'((below(2) == 0) ? hot_queue : below(queues));

      // Enter reset at random
      if (!in_reset && (SCENARIO != "tokens") && (below(20000) == 0)) begin
        reset_cycles = 1 + below(3);
        resets++;
      end

      #1;

      // Check the outputs
      apply_now = !lookahead && rst_ni && low_latency_apply();
      if (rst_ni && !lookahead) begin
        if (grant_valid) begin
          grants++;
        end
        if (grant_valid != apply_now) begin
          check($sformatf(
                "grant %0d of queue %0d, expected %0d of queue %0d",
                grant_valid,
                grant_queue,
                apply_now,
                chosen_queue
                ), 1'b0);
        end else if (apply_now && (int'(grant_queue) != chosen_queue)) begin
          check($sformatf("grant of queue %0d, expected %0d", grant_queue, chosen_queue), 1'b0);
        end
        // The unit takes its mode settings a cycle late, so in the clear that
        // switches the mode here it still shows the bits of the old mode. In
        // the block the settings change a cycle ahead of the clear.
        if (!clear) begin
          for (int q = 0; q < MAX_QUEUES; q++) begin
            if (below_target[q] != ((q < queues) && ((-deficit[q]) < head_target))) begin
              check($sformatf("below-target bit of queue %0d", q), 1'b0);
            end
          end
        end
      end
      if (rst_ni && lookahead) begin
        if (grant_valid) begin
          grants++;
          if (expected.size() == 0) begin
            check($sformatf("grant of queue %0d with none expected", grant_queue), 1'b0);
          end else begin
            if (int'(grant_queue) != expected[0].queue) begin
              check($sformatf("grant of queue %0d, expected %0d", grant_queue, expected[0].queue),
                    1'b0);
            end
            check("grant not before its decision point", cycle > expected[0].decided);
            recent_grants.push_back('{int'(grant_queue), cycle, expected[0].more});
            foreach (leader_cycle[grant_queue][i]) begin
              if (leader_cycle[grant_queue][i] >= cycle - 2) begin
                offset_bins[leader_cycle[grant_queue][i]-cycle+2][expected[0].more]++;
              end
            end
            void'(expected.pop_front());
          end
          check("no grant for a flushing queue", !flushing(int'(grant_queue)));
        end else if ((expected.size() != 0) && ((cycle - expected[0].decided) > deadline)) begin
          check($sformatf(
                "grant of queue %0d decided in cycle %0d is missing",
                expected[0].queue,
                expected[0].decided
                ), 1'b0);
          void'(expected.pop_front());
        end
      end
      if (rst_ni) begin
        settled = ((cycle - last_decision) > deadline) && !decision_pending && !clear;
        if (settled) begin
          uncovered_checks++;
          for (int q = 0; q < MAX_QUEUES; q++) begin
            if (uncovered[q] != uncovered_expected(q)) begin
              check($sformatf("uncovered bit of queue %0d", q), 1'b0);
            end
          end
          if ((expected.size() == 0) && !chosen_valid) begin
            check("idle with no decision in flight", idle);
          end
        end
      end

      // Model the edge
      while ((recent_grants.size() != 0) && (recent_grants[0].cycle < cycle - 2)) begin
        void'(recent_grants.pop_front());
      end
      if (!rst_ni || clear) begin
        model_reset();
      end else begin
        // Decide before taking this cycle's inputs
        if (lookahead && decision_pending) begin
          decision_pending = 1'b0;
          decide_lookahead();
        end else if (!lookahead) begin
          if (chosen_valid && (cycle == chosen_cycle + LOW_LATENCY_DEADLINE)) begin
            chosen_valid = 1'b0;
            if (apply_now) begin
              deficit[chosen_queue] -= block;
              available[chosen_queue] -= block;
              first_queue = chosen_queue + 1;
              unsettled++;
              low_latency_grants++;
              if (cycle >= RATE_WARMUP) begin
                rate_grants++;
              end
              if (SCENARIO == "tokens") begin
                read_command_cycles.push_back(cycle + GRANT_TO_COMMAND);
              end
            end else begin
              low_latency_drops++;
            end
          end
          decide_low_latency();
          unsettled -= int'(read_taken) + int'(grant_settled);
          if (grantless_valid) begin
            deficit[grantless_queue] -= int'(grantless_cells);
            available[grantless_queue] -= int'(grantless_cells);
          end
        end

        if (request_valid) begin
          participant = int'(request.queue);
          event_count++;
          if (lookahead) begin
            take_lookahead_event(participant);
            events_in_period++;
            if (events_in_period == block) begin
              events_in_period = 0;
              decision_pending = 1'b1;

              // Sweep the pause after a period across the grant latency
              if (traffic == TRAFFIC_SWEEP) begin
                gap = sweep % (LOOKAHEAD_DEADLINE + 4);
                sweep++;
              end
            end
          end else if (participant < queues) begin
            deficit[participant]++;
          end
          event_number++;
          slot = (slot + 1) % DELAY_SLOTS;
        end

        if (commit_valid && !lookahead) begin
          available[commit.queue]++;
        end

        if (flush_detach) begin
          waiting[flush.queue].delete();
          credit[flush.queue] = 0;
          deficit[flush.queue] = 0;
          available[flush.queue] = 0;
        end
      end
    end

    // Report
    $display("events %0d, decisions %0d (phantom %0d), grants %0d", event_count, decisions,
             phantom_wins, grants);
    $display("flushes %0d, clears %0d, resets %0d, uncovered vector checked in %0d cycles",
             flushes, clears, resets, uncovered_checks);
    if (!lookahead || MODE_SWITCH) begin
      $display("low-latency choices granted %0d, dropped at apply %0d", low_latency_grants,
               low_latency_drops);
    end
    $display("leader appends at offsets -2..+2 from the grant, one group:   %0d %0d %0d %0d %0d",
             offset_bins[0][0], offset_bins[1][0], offset_bins[2][0], offset_bins[3][0],
             offset_bins[4][0]);
    $display("leader appends at offsets -2..+2 from the grant, more groups: %0d %0d %0d %0d %0d",
             offset_bins[0][1], offset_bins[1][1], offset_bins[2][1], offset_bins[3][1],
             offset_bins[4][1]);
    if (REQUIRE_OFFSETS) begin
      foreach (offset_bins[i, j]) begin
        check($sformatf(
              "pop and append at offset %0d with %s never met",
              i - 2,
              (j != 0) ? "more groups" : "one group"
              ), offset_bins[i][j] != 0);
      end
    end
    check("no grant was made", grants != 0);
    if (MIN_CELLS_PER_THOUSAND_CYCLES > 0) begin
      real rate;
      rate = real'(rate_grants * block) / real'(CYCLES - RATE_WARMUP);
      $display("granted %.4f cells per cycle after cycle %0d, at least %.3f required", rate,
               RATE_WARMUP, real'(MIN_CELLS_PER_THOUSAND_CYCLES) / 1000.0);
      check("grant rate", rate * 1000.0 >= real'(MIN_CELLS_PER_THOUSAND_CYCLES));
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
