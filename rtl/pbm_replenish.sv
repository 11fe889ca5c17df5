// Replenishment scheduler

`include "pbm_assert.svh"

module pbm_replenish
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbm_cfg_t cfg_i,
    input logic     clear_i,

    input logic           request_valid_i,
    input request_event_t request_i,

    input logic    commit_valid_i,
    input commit_t commit_i,

    input logic [MAX_QUEUES-1:0] head_short_i,

    input id_count_t read_ids_free_i,
    input logic      read_taken_i,
    input logic      grant_settled_i,

    input logic         grantless_valid_i,
    input queue_t       grantless_queue_i,
    input block_cells_t grantless_cells_i,
    input logic         grantless_next_valid_i,
    input queue_t       grantless_next_queue_i,

    output logic   grant_valid_o,
    output queue_t grant_queue_o,

    output logic [MAX_QUEUES-1:0] uncovered_o,
    output logic [MAX_QUEUES-1:0] below_target_o,

    input  flush_state_t flush_i,
    input  logic         flush_detach_i,
    output logic         flush_quiet_o,

    output logic idle_o
);

  // Participants are the queues and the phantom, which always sits above the
  // largest queue number so that every mode shares one tree.
  localparam int unsigned PARTICIPANTS = MAX_QUEUES + 1;
  localparam participant_t PHANTOM = participant_t'(MAX_QUEUES);

  // Low-latency mode decides among the queues of one subtree
  localparam int unsigned SUBTREE_LEVELS = 6;
  localparam int unsigned SUBTREE_QUEUES = (MAX_QUEUES < (1 << SUBTREE_LEVELS)) ?
      MAX_QUEUES : (1 << SUBTREE_LEVELS);
  localparam int unsigned SUBTREE_INDEX_BITS = (SUBTREE_QUEUES > 1) ? $clog2(SUBTREE_QUEUES) : 1;

  // A - C lies between -(b-1) and the requests in the line plus one block
  localparam int unsigned DEFICIT_BITS = DL_BITS + 2;
  localparam int unsigned KEY_BITS = DEFICIT_BITS;
  localparam int unsigned LIST_KEY_BITS = DL_BITS + 1;
  localparam int unsigned AVAILABLE_BITS = QUEUE_COUNT_BITS + 1;
  localparam int unsigned DELTA_BITS = BLOCK_CELL_BITS + 2;
  localparam int unsigned TREE_STAGES = ($clog2(PARTICIPANTS) + 1) / 2;
  localparam int unsigned SUBTREE_STAGES = (SUBTREE_LEVELS + 1) / 2;
  localparam int unsigned QUIET_BITS = $clog2(TREE_STAGES + 1);

  typedef logic signed [DEFICIT_BITS-1:0] deficit_t;
  typedef logic signed [AVAILABLE_BITS-1:0] available_t;
  typedef logic signed [DELTA_BITS-1:0] delta_t;
  typedef logic [KEY_BITS-1:0] tree_key_t;
  typedef logic [LIST_KEY_BITS-1:0] list_key_t;
  typedef logic [QUIET_BITS-1:0] quiet_count_t;

  // Decodes
  // The leader lists decode the event, decision and flush participants for
  // the deficits as well. The subtree queues are decoded here.
  typedef logic [PARTICIPANTS-1:0] participant_hot_t;
  typedef logic [SUBTREE_QUEUES-1:0] subtree_hot_t;
  typedef logic [SUBTREE_INDEX_BITS-1:0] subtree_index_t;

  function automatic subtree_hot_t decode_subtree(subtree_index_t index);
    subtree_hot_t hot;
    for (int unsigned entry = 0; entry < SUBTREE_QUEUES; entry++) begin
      hot[entry] = index == subtree_index_t'(entry);
    end
    return hot;
  endfunction

  // Configuration
  // The mode settings change only in a mode change, one cycle ahead of the
  // clear, while no request, commit or grantless transfer arrives. A copy one
  // cycle late therefore holds the new settings from the cycle after the
  // clear, and every state change in the clear's own cycle is a zero that no
  // setting steers. The copy keeps the fan-out of the configuration flops
  // off the decision path, which starts at the policy. It loads in every
  // cycle, reset included, so it holds cfg_i from the first clock edge of a
  // reset and needs no reset value of its own.
  mode_cfg_t mode_cfg_q;
  logic ecqf;
  block_cells_t block;
  block_cells_t block_mask;

  always_ff @(posedge clk_i) begin
    mode_cfg_q <= cfg_i.mode_cfg;
  end

  assign ecqf = mode_cfg_q.policy == POLICY_ECQF;
  assign block = mode_cfg_q.block_cells;
  assign block_mask = block - 1'b1;

  // Flush mask
  logic detach;
  participant_hot_t flush_hot;
  participant_hot_t flushing;

  assign detach   = flush_detach_i && flush_i.active;
  assign flushing = flush_hot & {PARTICIPANTS{flush_i.active}};

  // Request events
  // In low-latency mode the phantom has no part, and no leader lists are kept.
  logic event_phantom;
  participant_t event_participant;
  logic event_counted;
  logic lap_q;
  logic event_lap;

  assign event_phantom = request_i.queue == participant_t'(mode_cfg_q.num_queues);
  assign event_participant = event_phantom ? PHANTOM : request_i.queue;
  assign event_counted = request_valid_i && (ecqf || !event_phantom) && !clear_i;

  // Track laps of the slot count
  assign event_lap = lap_q ^ (request_i.slot == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lap_q <= 1'b0;
    end else if (clear_i) begin
      lap_q <= 1'b0;
    end else if (request_valid_i) begin
      lap_q <= event_lap;
    end
  end

  // Decision result
  logic decision_valid;
  logic decision_found;
  participant_t decision_participant;
  logic decision_masked;
  logic apply;
  participant_t apply_participant;

  // Grantless transfers
  // Low-latency queues with nothing in DRAM also move cells from the tail
  // without a grant. They count as granted cells here.
  logic grantless;
  participant_t grantless_participant;
  deficit_t grantless_deficit;
  available_t grantless_available;

  assign grantless = grantless_valid_i && !ecqf && !clear_i &&
      ({1'b0, grantless_queue_i} < (QUEUE_BITS + 1)'(SUBTREE_QUEUES));
  assign grantless_participant = participant_t'(grantless_queue_i);
  assign grantless_deficit = deficit_t'(grantless_cells_i);
  assign grantless_available = available_t'(grantless_cells_i);

  // Deficits
  // The event, the grant and the grantless transfer each have their own
  // update path. When several hit one participant in a cycle, the first of
  // them in that order writes the combined result. A leader is the request
  // that finds A - C at a non-negative multiple of b. Taking b off first
  // would not change that, so the order within the cycle does not matter.
  deficit_t deficit_q[PARTICIPANTS];
  deficit_t subtree_deficit[SUBTREE_QUEUES];
  participant_hot_t event_hot;
  participant_hot_t decision_hot;
  subtree_hot_t grantless_hot;
  deficit_t event_deficit;
  deficit_t event_result;
  deficit_t decision_deficit;
  deficit_t apply_deficit;
  deficit_t apply_result;
  deficit_t grantless_read;
  deficit_t grantless_result;
  logic event_meets_apply;
  logic event_meets_grantless;
  logic apply_meets_grantless;
  logic event_leader;

  assign grantless_hot = decode_subtree(grantless_queue_i[SUBTREE_INDEX_BITS-1:0]);

  for (genvar index = 0; index < SUBTREE_QUEUES; index++) begin : g_subtree_deficit
    assign subtree_deficit[index] = deficit_q[index];
  end

  // Read the deficits at the event, the decision and the grantless queue
  pbm_mux #(
      .T      (deficit_t),
      .ENTRIES(PARTICIPANTS),
      .ONE_HOT(1'b1)
  ) u_event_deficit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .entries_i(deficit_q),
      .select_i (event_hot),
      .entry_o  (event_deficit)
  );

  pbm_mux #(
      .T      (deficit_t),
      .ENTRIES(PARTICIPANTS),
      .ONE_HOT(1'b1)
  ) u_decision_deficit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .entries_i(deficit_q),
      .select_i (decision_hot),
      .entry_o  (decision_deficit)
  );

  pbm_mux #(
      .T      (deficit_t),
      .ENTRIES(SUBTREE_QUEUES),
      .ONE_HOT(1'b1)
  ) u_grantless_deficit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .entries_i(subtree_deficit),
      .select_i (grantless_hot),
      .entry_o  (grantless_read)
  );

  assign event_meets_apply = apply && (apply_participant == event_participant);
  assign event_meets_grantless = grantless && (grantless_participant == event_participant);
  assign apply_meets_grantless = grantless && (grantless_participant == decision_participant);

  // Sum the small terms while the deficits are read
  delta_t event_delta;
  delta_t apply_taken;

  assign event_delta = delta_t'(1) - (event_meets_apply ? delta_t'(block) : '0) -
      (event_meets_grantless ? delta_t'(grantless_cells_i) : '0);
  assign apply_taken = delta_t'(block) + (apply_meets_grantless ? delta_t'(grantless_cells_i) : '0);
  assign event_result = event_deficit + deficit_t'(event_delta);
  assign apply_deficit = decision_deficit - (apply_meets_grantless ? grantless_deficit : '0);
  assign apply_result = decision_deficit - deficit_t'(apply_taken);
  assign grantless_result = grantless_read - grantless_deficit;
  assign event_leader = ecqf && !event_deficit[DEFICIT_BITS-1] &&
      ((event_deficit[BLOCK_CELL_BITS-1:0] & block_mask) == '0);

  // Find the entries each update hits
  participant_hot_t zero_hit;
  participant_hot_t event_hit;
  participant_hot_t apply_hit;
  participant_hot_t grantless_hit;

  assign zero_hit = {PARTICIPANTS{clear_i}} | (flush_hot & {PARTICIPANTS{detach}});
  assign event_hit = event_hot & {PARTICIPANTS{event_counted}};
  assign apply_hit = decision_hot & {PARTICIPANTS{apply}};
  assign grantless_hit = PARTICIPANTS'(grantless_hot & {SUBTREE_QUEUES{grantless}});

  // Update each deficit on its own
  // Every entry turns its hits into one select per source, the held value
  // included, and ORs the selected words. That costs about five gates per
  // bit, where a write enable in front of a chain of selects costs seven. A
  // clear or a detach selects nothing, which writes zero.
  for (genvar index = 0; index < PARTICIPANTS; index++) begin : g_deficit
    logic take_event;
    logic take_apply;
    logic take_grantless;
    logic hold;

    assign take_event = event_hit[index] && !zero_hit[index];
    assign take_apply = apply_hit[index] && !event_hit[index] && !zero_hit[index];
    assign take_grantless = grantless_hit[index] && !apply_hit[index] && !event_hit[index] &&
        !zero_hit[index];
    assign hold = !(zero_hit[index] || event_hit[index] || apply_hit[index] ||
        grantless_hit[index]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        deficit_q[index] <= '0;
      end else begin
        deficit_q[index] <= (event_result & {DEFICIT_BITS{take_event}}) |
            (apply_result & {DEFICIT_BITS{take_apply}}) |
            (grantless_result & {DEFICIT_BITS{take_grantless}}) |
            (deficit_q[index] & {DEFICIT_BITS{hold}});
      end
    end
  end

  for (genvar queue_index = 0; queue_index < MAX_QUEUES; queue_index++) begin : g_uncovered
    assign uncovered_o[queue_index] = !deficit_q[queue_index][DEFICIT_BITS-1] &&
        (deficit_q[queue_index] != '0);
  end

  // Cells not yet granted
  // Only low-latency mode needs them, for the queues of its subtree.
  available_t available_q[SUBTREE_QUEUES];
  participant_t commit_participant;
  subtree_hot_t commit_hot;
  subtree_hot_t decision_subtree_hot;
  logic commit_counted;
  logic commit_meets_apply;
  logic commit_meets_grantless;
  logic apply_available_meets_grantless;
  available_t commit_available;
  available_t decision_available;
  available_t grantless_available_read;
  available_t commit_result;
  available_t grant_available_result;
  available_t grantless_available_result;

  assign commit_counted = commit_valid_i && !ecqf && !clear_i &&
      ({1'b0, commit_i.queue} < (QUEUE_BITS + 1)'(SUBTREE_QUEUES));
  assign commit_participant = participant_t'(commit_i.queue);
  assign commit_hot = decode_subtree(commit_i.queue[SUBTREE_INDEX_BITS-1:0]);
  assign decision_subtree_hot = SUBTREE_QUEUES'(decision_hot);

  // Read the counts at the commit, the decision and the grantless queue
  pbm_mux #(
      .T      (available_t),
      .ENTRIES(SUBTREE_QUEUES),
      .ONE_HOT(1'b1)
  ) u_commit_available (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .entries_i(available_q),
      .select_i (commit_hot),
      .entry_o  (commit_available)
  );

  pbm_mux #(
      .T      (available_t),
      .ENTRIES(SUBTREE_QUEUES),
      .ONE_HOT(1'b1)
  ) u_decision_available (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .entries_i(available_q),
      .select_i (decision_subtree_hot),
      .entry_o  (decision_available)
  );

  pbm_mux #(
      .T      (available_t),
      .ENTRIES(SUBTREE_QUEUES),
      .ONE_HOT(1'b1)
  ) u_grantless_available (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .entries_i(available_q),
      .select_i (grantless_hot),
      .entry_o  (grantless_available_read)
  );

  assign commit_meets_apply = apply && (apply_participant == commit_participant);
  assign commit_meets_grantless = grantless && (grantless_participant == commit_participant);
  assign apply_available_meets_grantless = grantless &&
      (grantless_participant == apply_participant);

  // Sum the small terms while the counts are read
  delta_t commit_delta;
  delta_t grant_taken;

  assign commit_delta = delta_t'(1) - (commit_meets_apply ? delta_t'(block) : '0) -
      (commit_meets_grantless ? delta_t'(grantless_cells_i) : '0);
  assign grant_taken = delta_t'(block) +
      (apply_available_meets_grantless ? delta_t'(grantless_cells_i) : '0);
  assign commit_result = commit_available + available_t'(commit_delta);
  assign grant_available_result = decision_available - available_t'(grant_taken);
  assign grantless_available_result = grantless_available_read - grantless_available;

  // Update each count on its own
  for (genvar index = 0; index < SUBTREE_QUEUES; index++) begin : g_available
    logic commit_hit;
    logic grant_hit;
    logic take_commit;
    logic take_grant;
    logic take_grantless;
    logic hold;

    assign commit_hit = commit_counted && commit_hot[index];
    assign grant_hit = apply_hit[index] && !ecqf;
    assign take_commit = commit_hit && !zero_hit[index];
    assign take_grant = grant_hit && !commit_hit && !zero_hit[index];
    assign take_grantless = grantless_hit[index] && !grant_hit && !commit_hit && !zero_hit[index];
    assign hold = !(zero_hit[index] || commit_hit || grant_hit || grantless_hit[index]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        available_q[index] <= '0;
      end else begin
        available_q[index] <= (commit_result & {AVAILABLE_BITS{take_commit}}) |
            (grant_available_result & {AVAILABLE_BITS{take_grant}}) |
            (grantless_available_result & {AVAILABLE_BITS{take_grantless}}) |
            (available_q[index] & {AVAILABLE_BITS{hold}});
      end
    end
  end

  // Leader lists
  logic [PARTICIPANTS-1:0] key_valid;
  list_key_t key[PARTICIPANTS];
  logic lists_busy;
  logic drop_valid;
  logic root_next_valid;
  participant_t root_next_index;
  list_key_t pop_key;

  assign drop_valid = detach && !clear_i;

  pbm_leader_lists #(
      .PARTICIPANTS(PARTICIPANTS)
  ) u_lists (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (clear_i),
      .append_valid_i      (event_counted && event_leader),
      .append_participant_i(event_participant),
      .append_key_i        ({event_lap, request_i.slot}),
      .lookup_valid_i      (root_next_valid && ecqf),
      .lookup_participant_i(root_next_index),
      .pop_valid_i         (apply && ecqf),
      .pop_participant_i   (apply_participant),
      .pop_key_i           (pop_key),
      .drop_valid_i        (drop_valid),
      .drop_participant_i  (participant_t'(flush_i.queue)),
      .key_valid_o         (key_valid),
      .key_o               (key),
      .busy_o              (lists_busy),
      .append_hot_o        (event_hot),
      .pop_hot_o           (decision_hot),
      .drop_hot_o          (flush_hot)
  );

  // Tournament leaves
  // Lookahead keys rank the oldest first leader highest: a leader from the
  // previous lap of the slot count beats any from the current lap, and a
  // lower slot beats a higher one. Low-latency keys rank the largest A - C
  // highest. A low-latency queue takes part while it has cells not yet
  // granted and A - C plus the head target is positive, which keeps its cells
  // granted and not yet requested below the target. Adding the target, which
  // every queue shares, to the key would not change the order, so it is left
  // out of the key. The same test allows a grantless transfer in the tail
  // writer.
  // A queue with fewer than b cells not yet granted takes part only once a
  // request is not covered. A grant for such a queue moves fewer than b
  // cells, and granting it ahead of its requests would take the decision
  // slots that a queue drained at line rate needs, one every b cycles. Those
  // cells are in the tail, so the transfer that covers the request is short.
  logic [PARTICIPANTS-1:0] leaf_valid;
  tree_key_t leaf_key[PARTICIPANTS];
  deficit_t deficit_floor;

  assign deficit_floor = -deficit_t'(mode_cfg_q.head_target);

  for (genvar index = 0; index < MAX_QUEUES; index++) begin : g_below_target
    if (index < SUBTREE_QUEUES) begin : g_subtree
      assign below_target_o[index] = !ecqf && (deficit_q[index] > deficit_floor);
    end else begin : g_rest
      assign below_target_o[index] = 1'b0;
    end
  end

  for (genvar index = 0; index < PARTICIPANTS; index++) begin : g_leaf
    tree_key_t age_key;
    logic age_valid;

    assign age_key   = {1'b0, key[index][DL_BITS] ^ lap_q, ~key[index][DL_BITS-1:0]};
    assign age_valid = key_valid[index] && !flushing[index];

    if (index < SUBTREE_QUEUES) begin : g_dual
      tree_key_t deficit_key;
      logic deficit_valid;
      logic whole_block;
      logic requested;

      assign deficit_key = {~deficit_q[index][DEFICIT_BITS-1], deficit_q[index][DEFICIT_BITS-2:0]};
      assign whole_block = !available_q[index][AVAILABLE_BITS-1] &&
          ((available_q[index][AVAILABLE_BITS-2:BLOCK_CELL_BITS] != '0) ||
          (available_q[index][BLOCK_CELL_BITS-1:0] >= block));
      assign requested = uncovered_o[index];
      assign deficit_valid = !available_q[index][AVAILABLE_BITS-1] &&
          (available_q[index] != '0) && below_target_o[index] &&
          (whole_block || requested) && !flushing[index];
      assign leaf_valid[index] = ecqf ? age_valid : deficit_valid;
      assign leaf_key[index] = ecqf ? age_key : deficit_key;
    end else begin : g_lookahead
      assign leaf_valid[index] = ecqf && age_valid;
      assign leaf_key[index]   = age_key;
    end
  end

  // Decision timer
  // Lookahead modes decide once every b request events, over all events up
  // to the b-th. Low-latency mode decides at most once every b cycles, and
  // only while the read IDs free by the time its read would arrive outnumber
  // the grants not yet settled. A grant settles when its read command is
  // taken or the tail writer finds that it reads nothing from DRAM. A
  // decision is launched only after the previous grant has been applied to
  // the keys.
  block_cells_t event_phase_q;
  logic due_q;
  block_cells_t countdown_q;
  id_count_t unsettled_q;
  logic token;
  logic any_eligible;
  logic tree_busy;
  logic busy;
  logic period_end;
  logic launch;
  logic [PARTICIPANTS-1:0] ahead_q;

  assign any_eligible = |leaf_valid;
  assign busy = tree_busy || lists_busy;
  assign period_end = event_counted && ecqf && (event_phase_q == block_mask);
  assign token = read_ids_free_i > unsettled_q;
  assign launch = !busy && any_eligible && (ecqf ? due_q : ((countdown_q == '0) && token));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_phase_q <= '0;
      due_q <= 1'b0;
      countdown_q <= '0;
    end else if (clear_i) begin
      event_phase_q <= '0;
      due_q <= 1'b0;
      countdown_q <= '0;
    end else begin
      if (event_counted && ecqf) begin
        event_phase_q <= period_end ? '0 : event_phase_q + 1'b1;
      end
      if (period_end) begin
        due_q <= 1'b1;
      end else if (due_q && !busy) begin
        due_q <= 1'b0;
      end
      if (launch && !ecqf) begin
        countdown_q <= block_mask;
      end else if (countdown_q != '0) begin
        countdown_q <= countdown_q - 1'b1;
      end
    end
  end

  // Count grants not yet settled
  logic grant_unsettled;
  logic read_taken;
  logic grant_settled;

  assign grant_unsettled = apply && !ecqf;
  assign read_taken = read_taken_i && !ecqf;
  assign grant_settled = grant_settled_i && !ecqf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsettled_q <= '0;
    end else if (clear_i) begin
      unsettled_q <= '0;
    end else begin
      unsettled_q <= unsettled_q + id_count_t'(grant_unsettled) - id_count_t'(read_taken) -
          id_count_t'(grant_settled);
    end
  end

  // Tournament
  logic tap_valid;
  logic tap_found;
  participant_t tap_index;
  logic root_valid;
  logic root_found;
  participant_t root_index;
  tree_key_t root_key;

  pbm_tournament #(
      .LEAVES          (PARTICIPANTS),
      .KEY_BITS        (KEY_BITS),
      .LEVELS_PER_STAGE(2),
      .TAP_LEVELS      (SUBTREE_LEVELS)
  ) u_tournament (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .launch_i         (launch),
      .launch_full_i    (ecqf),
      .leaf_valid_i     (leaf_valid),
      .leaf_key_i       (leaf_key),
      .leaf_ahead_i     (ahead_q),
      .busy_o           (tree_busy),
      .tap_valid_o      (tap_valid),
      .tap_found_o      (tap_found),
      .tap_index_o      (tap_index),
      .root_valid_o     (root_valid),
      .root_found_o     (root_found),
      .root_index_o     (root_index),
      .root_key_o       (root_key),
      .root_next_valid_o(root_next_valid),
      .root_next_index_o(root_next_index)
  );

  // Recover the winning leader from its key
  // The winner's first leader cannot change between the launch and the pop,
  // so the pop takes it from the root key with the lap of the launch instead
  // of reading the key flops at the winner.
  logic launch_lap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_lap_q <= 1'b0;
    end else if (launch) begin
      launch_lap_q <= lap_q;
    end
  end

  assign pop_key = {root_key[DL_BITS] ^ launch_lap_q, ~root_key[DL_BITS-1:0]};

  // The top key bit ranks deficits only
  logic unused_root_key;
  assign unused_root_key = ^root_key[KEY_BITS-1:DL_BITS+1];

  // Apply the decision
  // A queue whose flush started after the launch is dropped here, and the
  // decision is lost rather than granted. So is a low-latency queue that a
  // grantless transfer took to the head target since the launch, or whose
  // grantless transfer may go in this cycle, which the tail writer cannot
  // yet check against this grant.
  logic over_target;

  assign decision_valid = ecqf ? root_valid : tap_valid;
  assign decision_found = ecqf ? root_found : tap_found;
  assign decision_participant = ecqf ? root_index : tap_index;
  assign over_target = !ecqf && ((apply_deficit <= deficit_floor) ||
      (grantless_next_valid_i && (participant_t'(grantless_next_queue_i) == decision_participant)));
  assign decision_masked = (flush_i.active && (participant_t'(flush_i.queue) == decision_participant)) ||
      over_target;
  assign apply = decision_valid && decision_found && !decision_masked && !clear_i;
  assign apply_participant = decision_participant;

  // Rotate the tie order
  // Participants above the winner go first at the next decision. The order
  // is kept decoded so that the first tree stage sees flops only. An entry
  // is above the winner when its high half is, or when the high halves are
  // equal and its low half is.
  localparam int unsigned HALF_BITS = (PART_BITS + 1) / 2;
  localparam int unsigned HALF_COUNT = 1 << HALF_BITS;

  typedef logic [HALF_BITS-1:0] half_t;
  typedef logic [HALF_COUNT-1:0] half_hot_t;

  half_t apply_low;
  half_t apply_high;
  half_hot_t low_above;
  half_hot_t high_above;
  half_hot_t high_equal;
  participant_hot_t above_apply;

  assign {apply_high, apply_low} = (2 * HALF_BITS)'(apply_participant);

  always_comb begin
    for (int unsigned count = 0; count < HALF_COUNT; count++) begin
      low_above[count]  = half_t'(count) > apply_low;
      high_above[count] = half_t'(count) > apply_high;
      high_equal[count] = half_t'(count) == apply_high;
    end
    for (int unsigned index = 0; index < PARTICIPANTS; index++) begin
      above_apply[index] = high_above[index/HALF_COUNT] ||
          (high_equal[index/HALF_COUNT] && low_above[index%HALF_COUNT]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '1;
    end else if (clear_i) begin
      ahead_q <= '1;
    end else if (apply) begin
      ahead_q <= above_apply;
    end
  end

  assign grant_valid_o = apply && (apply_participant != PHANTOM);
  assign grant_queue_o = queue_t'(apply_participant);

  // Flush quiet
  // The leaves drop the flushing queue at once, so every launch from then on
  // excludes it. The flush is quiet once the oldest launch in flight has
  // left the tree.
  quiet_count_t quiet_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_count_q <= '0;
    end else if (!flush_i.active || clear_i) begin
      quiet_count_q <= '0;
    end else if (quiet_count_q != quiet_count_t'(TREE_STAGES)) begin
      quiet_count_q <= quiet_count_q + 1'b1;
    end
  end

  assign flush_quiet_o = flush_i.active && (quiet_count_q == quiet_count_t'(TREE_STAGES));

  assign idle_o = !busy && !due_q;

  // Unused inputs
  // Low-latency eligibility counts granted cells not yet requested instead of
  // the head list, which also holds cells of requests waiting in the line.
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, commit_i.slot, head_short_i};

  // Assertions
`ifndef SYNTHESIS
  dl_slot_t newest_slot_q;
  logic newest_seen_q;
  int unsigned grant_gap_q;
  policy_e cleared_policy_q;
  logic lists_checked;

  // Check the lists only under the policy of the last clear, because a mode
  // change clears them after the new policy shows on cfg_i
  assign lists_checked = ecqf && (cleared_policy_q == POLICY_ECQF) && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_seen_q <= 1'b0;
      grant_gap_q <= MAX_BLOCK_CELLS;
      cleared_policy_q <= POLICY_ECQF;
    end else begin
      if (clear_i) begin
        cleared_policy_q <= cfg_i.mode_cfg.policy;
      end
      if (clear_i) begin
        newest_seen_q <= 1'b0;
      end else if (request_valid_i) begin
        newest_seen_q <= 1'b1;
        newest_slot_q <= request_i.slot;
      end
      // Saturate at the largest block, which is all the spacing check needs,
      // so that the count holds while no grant is made.
      if (grant_valid_o) begin
        grant_gap_q <= 1;
      end else if (grant_gap_q < MAX_BLOCK_CELLS) begin
        grant_gap_q <= grant_gap_q + 1;
      end
    end
  end

  `PBM_ASSERT_KNOWN(request_valid_known_a, request_valid_i)
  `PBM_ASSERT_KNOWN(commit_valid_known_a, commit_valid_i)
  `PBM_ASSERT_KNOWN(grant_valid_known_a, grant_valid_o)
  `PBM_ASSERT(block_power_a, ((block & block_mask) == '0) && (block != '0))
  `PBM_ASSERT(
      settings_steady_a,
      (mode_cfg_q != cfg_i.mode_cfg) |-> !request_valid_i && !commit_valid_i && !grantless_valid_i)
  `PBM_ASSERT(participant_range_a,
              request_valid_i |-> (request_i.queue <= participant_t'(mode_cfg_q.num_queues)))
  `PBM_ASSERT(
      slot_sequence_a,
      request_valid_i && newest_seen_q && !clear_i |-> (request_i.slot == newest_slot_q + 1'b1))
  `PBM_ASSERT(subtree_fits_a, !ecqf |-> (mode_cfg_q.num_queues <= 10'(SUBTREE_QUEUES)))
  `PBM_ASSERT(lookahead_loop_fits_a, ecqf |-> (block >= block_cells_t'(TREE_STAGES + 2)))
  `PBM_ASSERT(low_latency_loop_fits_a, !ecqf |-> (block >= block_cells_t'(SUBTREE_STAGES + 1)))
  `PBM_ASSERT_NEVER(decision_lost_a, period_end && due_q)
  `PBM_ASSERT_NEVER(deficit_overflow_a,
                    event_counted && (event_deficit == {1'b0, {(DEFICIT_BITS - 1) {1'b1}}}))
  `PBM_ASSERT_NEVER(grant_flushing_a, grant_valid_o && flushing[participant_t'(grant_queue_o)])
  `PBM_ASSERT(grant_spacing_a, grant_valid_o |-> (grant_gap_q >= int'(block)))
  `PBM_ASSERT(apply_eligible_a, apply && ecqf |-> key_valid[apply_participant])
  `PBM_ASSERT_NEVER(unsettled_underflow_a,
                    (unsettled_q < id_count_t'(read_taken) + id_count_t'(grant_settled)))
  `PBM_ASSERT(unsettled_range_a, unsettled_q <= id_count_t'(READ_IDS))
  `PBM_ASSERT_NEVER(grantless_empty_a, grantless && (grantless_cells_i == '0))
  `PBM_ASSERT_NEVER(event_at_detach_a,
                    detach && event_counted && (event_participant == participant_t'(flush_i.queue)))

  // Every participant with uncovered requests has a first leader, and every
  // first leader lies within one lap of the newest slot. A flushing queue is
  // exempt from the lap check. It leaves the tournament at flush start and
  // keeps its leaders until the detach, which waits for its last request to
  // leave the delay line, so its first leader can age past a lap unread.
  for (genvar index = 0; index < PARTICIPANTS; index++) begin : g_invariants
    `PBM_ASSERT(key_matches_deficit_a,
                lists_checked |-> (key_valid[index] == (deficit_q[index] > 0)))
    `PBM_ASSERT(key_within_lap_a,
                lists_checked && key_valid[index] && !flushing[index] |->
                (({lap_q, newest_slot_q} - key[index]) < list_key_t'(DELAY_SLOTS)))
  end
`endif

endmodule
