// Latency cover check

`include "pbm_assert.svh"

module pbm_cover_checker
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input policy_e            policy_i,
    input block_cells_t       block_cells_i,
    input logic         [2:0] block_shift_i,
    input logic               clear_i,

    input logic request_valid_i,

    input logic   commit_valid_i,
    input queue_t commit_queue_i,

    input logic   launch_i,
    input logic   decision_valid_i,
    input logic   grant_valid_i,
    input queue_t grant_queue_i,

    input logic         append_valid_i,
    input logic         append_ready_i,
    input append_kind_e append_kind_i,
    input queue_t       append_queue_i,

    input logic                         read_cmd_valid_i,
    input logic                         read_cmd_ready_i,
    input queue_t                       read_cmd_queue_i,
    input slot_t  [MAX_BLOCK_CELLS-1:0] read_cmd_slots_i,

    input logic  landing_valid_i,
    input slot_t landing_slot_i,

    input queue_t flush_queue_i,
    input logic   flush_detach_i,

    input logic read_timeout_i,
    input logic contract_violation_i,
    input logic late_response_i
);

`ifndef SYNTHESIS
  localparam int unsigned GRANT_RING = 256;
  localparam int unsigned BLOCK_RING = 8;
  localparam int unsigned PATHS = 3;
  localparam int unsigned LATE_RESPONSE_WINDOW = QUARANTINE_CYCLES + READ_DEADLINE;

  typedef logic [$clog2(BLOCK_RING)-1:0] block_pointer_t;

  // A point in time, in advance cycles and in simulation time
  typedef struct packed {
    logic [63:0] advance;
    logic [63:0] stamp;
  } moment_t;

  typedef enum logic [1:0] {
    PATH_TRANSFER,
    PATH_BLOCK,
    PATH_LATE_COMMIT
  } path_e;

  // Steps of one measured cell
  typedef struct packed {
    path_e path;
    queue_t queue;
    logic [31:0] index;
    moment_t decision;
    moment_t grant;
    moment_t commit;
    moment_t request;
    moment_t reserve;
    moment_t read;
    moment_t visible;
  } trace_t;

  // Time is counted in advance cycles, one per request event of the delay
  // line, phantom events included. A decision is stamped with the event that
  // ended its decision period, at the launch of its tournament, and its grant
  // carries that stamp. A cell ends at the cycle it becomes visible to
  // egress: a transferred cell at its head append, a block cell at its
  // landing. Block cells and cells stored before their grant must be visible
  // within L of the decision. A transferred cell committed after its grant is
  // held to the exit of its own request instead, which comes D advance cycles
  // after that request's event, and the landing may come one cycle after the
  // exit, which has the exit's event count.
  logic ecqf;
  int unsigned block_cells;
  int unsigned block_shift;
  logic period_end;
  logic request_taken;
  queue_t request_queue;

  // Measured figures, read by the testbench at the end of a run
  /* verilator lint_off UNUSEDSIGNAL */
  int unsigned worst_q;
  queue_t worst_queue_q;
  longint unsigned measured_q;
  longint unsigned over_q;
  logic faulted_q;
  longint unsigned late_cells_q;
  longint late_spare_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Worst cell and cells over the cover of each path
  int unsigned path_worst_q[PATHS];
  trace_t path_trace_q[PATHS];
  longint unsigned path_cells_q[PATHS];
  longint unsigned path_over_q[PATHS];

  // Longest step of each kind over the run
  longint unsigned longest_tournament_q;
  longint unsigned longest_transfer_q;
  longint unsigned longest_late_q;
  longint unsigned longest_reserve_q;
  longint unsigned longest_read_cmd_q;
  longint unsigned longest_read_q;

  longint unsigned advance_q;
  moment_t period_stamp_q;
  moment_t decision_stamp_q;
  logic deciding_q;
  logic decision_unmatched_q;
  int unsigned phase_q;
  int unsigned since_reset_q;
  moment_t grant_decision_q[MAX_QUEUES][GRANT_RING];
  moment_t grant_moment_q[MAX_QUEUES][GRANT_RING];
  int unsigned granted_q[MAX_QUEUES];
  int unsigned committed_q[MAX_QUEUES];
  int unsigned requested_q[MAX_QUEUES];
  int unsigned appended_q[MAX_QUEUES];
  moment_t late_stamp_q[longint unsigned];
  moment_t commit_stamp_q[longint unsigned];
  moment_t request_stamp_q[longint unsigned];
  logic [CELL_SLOTS-1:0] owned_q;
  queue_t owner_queue_q[CELL_SLOTS];
  int unsigned owner_index_q[CELL_SLOTS];
  moment_t owner_reserve_q[CELL_SLOTS];
  moment_t owner_read_q[CELL_SLOTS];
  queue_t block_queue_q[BLOCK_RING];
  int unsigned block_index_q[BLOCK_RING];
  moment_t block_reserve_q[BLOCK_RING];
  int unsigned block_count_q;
  block_pointer_t block_head_q;

  // Results of the cells that became visible in this cycle
  logic broken_q;
  logic reported_q;
  logic ungranted_q;
  logic block_mismatch_q;

  assign ecqf = policy_i == POLICY_ECQF;
  assign block_cells = int'(block_cells_i);
  assign block_shift = int'(block_shift_i);
  assign period_end = request_valid_i && ecqf && !clear_i && (phase_q == block_cells - 1);

  // Take requests from the top-level port, since the request event carries
  // no queue
  assign request_taken = pbm_top.deq_valid_i && pbm_top.deq_ready_o;
  assign request_queue = pbm_top.deq_queue_i;

  // Sample the present moment, counting this cycle's request event. Time is
  // taken only at events, so that nothing in the checker toggles while the
  // block is quiet.
  function automatic moment_t now();
    moment_t moment;
    moment.advance = advance_q + longint'(request_valid_i);
    moment.stamp   = $time;
    return moment;
  endfunction

  function automatic longint unsigned cell_key(queue_t queue, int unsigned index);
    return (longint'(queue) << 32) | longint'(index);
  endfunction

  function automatic longint unsigned span(longint unsigned from, longint unsigned to);
    return (to > from) ? to - from : 0;
  endfunction

  function automatic longint unsigned larger(longint unsigned left, longint unsigned right);
    return (left > right) ? left : right;
  endfunction

  function automatic longint after(longint unsigned from, longint unsigned to);
    return longint'(to) - longint'(from);
  endfunction

  // Delay-line entries of the lookahead mode with this block size
  function automatic longint unsigned delay_entries();
    for (int unsigned mode = 0; mode < NUM_MODES; mode++) begin
      if (pbm_top.MODE_TABLE[mode].policy == POLICY_ECQF &&
          int'(pbm_top.MODE_TABLE[mode].block_cells) == block_cells) begin
        return longint'(pbm_top.MODE_TABLE[mode].delay_entries);
      end
    end
    return 0;
  endfunction

  // Print the steps of one cell, in advance cycles after its decision
  function automatic void show_trace(logic first, trace_t trace);
    longint unsigned origin;
    origin = trace.decision.advance;
    $display("latency cover: %s: queue %0d cell %0d (%s), decision at %0t, %s %0d, %0d, %0d",
             first ? "first over" : "worst cell", trace.queue, trace.index, trace.path.name(),
             trace.decision.stamp, "then grant, commit and visible at", after(origin,
                                                                              trace.grant.advance),
             after(origin, trace.commit.advance), after(origin, trace.visible.advance));
    if (trace.request.advance != 0) begin
      $display("latency cover: %s: request at %0t, %0d advance cycles before it is visible",
               first ? "first over" : "worst cell", trace.request.stamp, after(
               trace.request.advance, trace.visible.advance));
    end
    $display("latency cover: %s: grant, commit, reservation, read and visible at %s",
             first ? "first over" : "worst cell",
             $sformatf("%0t, %0t, %0t, %0t, %0t", trace.grant.stamp, trace.commit.stamp,
                       trace.reserve.stamp, trace.read.stamp, trace.visible.stamp));
  endfunction

  // Measure a cell as it becomes visible to egress
  function automatic void see_cell(queue_t queue, int unsigned index, path_e path, moment_t reserve,
                                   moment_t read);
    longint unsigned key;
    trace_t trace;
    longint unsigned start;
    int unsigned grant;
    int unsigned latency;
    longint spare;
    logic late;
    key = cell_key(queue, index);
    grant = index >> block_shift;
    trace.path = path;
    trace.queue = queue;
    trace.index = index;
    trace.decision = grant_decision_q[queue][grant%GRANT_RING];
    trace.grant = grant_moment_q[queue][grant%GRANT_RING];
    trace.commit = '0;
    trace.request = '0;
    if (commit_stamp_q.exists(key)) begin
      trace.commit = commit_stamp_q[key];
      commit_stamp_q.delete(key);
    end
    start = trace.decision.advance;
    trace.reserve = reserve;
    trace.read = read;
    trace.visible = now();
    late = 1'b0;
    if (late_stamp_q.exists(key)) begin
      late = path == PATH_TRANSFER;
      late_stamp_q.delete(key);
    end
    if (late) begin
      trace.path = PATH_LATE_COMMIT;
      start = trace.commit.advance;
    end
    if (request_stamp_q.exists(key)) begin
      trace.request = request_stamp_q[key];
      request_stamp_q.delete(key);
    end
    latency = int'(span(start, trace.visible.advance));
    ungranted_q = ungranted_q || (grant >= granted_q[queue]) ||
        (granted_q[queue] - grant > GRANT_RING);

    // Hold the cell to its rule
    if (!faulted_q) begin
      measured_q++;
      path_cells_q[trace.path]++;
      if (late) begin
        // A cell seen before its request has come has the whole line to spare
        spare = longint'(delay_entries());
        if (trace.request.advance != 0) begin
          spare = longint'(delay_entries()) - after(trace.request.advance, trace.visible.advance);
        end
        if (late_cells_q == 0 || spare < late_spare_q) begin
          late_spare_q = spare;
          path_trace_q[trace.path] = trace;
        end
        late_cells_q++;
        if (spare < 0) begin
          path_over_q[trace.path]++;
          over_q++;
          broken_q = 1'b1;
        end
      end else begin
        if (latency > LATENCY_COVER) begin
          path_over_q[trace.path]++;
          over_q++;
          broken_q = 1'b1;
        end
        if (latency > path_worst_q[trace.path]) begin
          path_worst_q[trace.path] = latency;
          path_trace_q[trace.path] = trace;
        end
        if (latency > worst_q) begin
          worst_q = latency;
          worst_queue_q = queue;
        end
      end
      if (broken_q && !reported_q) begin
        reported_q = 1'b1;
        if (late) begin
          $display("latency cover: queue %0d cell %0d visible at %0t, %0d advance cycles %s",
                   queue, index, trace.visible.stamp, -spare,
                   "after the exit of its request, the egress margin included");
        end else begin
          $display("latency cover: queue %0d cell %0d visible at %0t, %0d advance cycles %s %0d",
                   queue, index, trace.visible.stamp, latency, "after its decision, over L =",
                   LATENCY_COVER);
        end
        show_trace(1'b1, trace);
      end
    end

    // Step lengths
    longest_tournament_q =
        larger(longest_tournament_q, span(trace.decision.advance, trace.grant.advance));
    if (late) begin
      longest_late_q = larger(longest_late_q, longint'(latency));
    end else if (path == PATH_TRANSFER) begin
      longest_transfer_q =
          larger(longest_transfer_q, span(trace.grant.advance, trace.visible.advance));
    end else begin
      longest_reserve_q = larger(longest_reserve_q, span(trace.grant.advance, reserve.advance));
      longest_read_cmd_q = larger(longest_read_cmd_q, span(reserve.advance, read.advance));
      longest_read_q = larger(longest_read_q, span(read.advance, trace.visible.advance));
    end
  endfunction

  // Forget the cells of a detached queue
  function automatic void forget_queue(queue_t queue);
    longint unsigned keys[$];
    foreach (late_stamp_q[key]) begin
      if (queue_t'(key >> 32) == queue) begin
        keys.push_back(key);
      end
    end
    foreach (commit_stamp_q[key]) begin
      if (queue_t'(key >> 32) == queue) begin
        keys.push_back(key);
      end
    end
    foreach (request_stamp_q[key]) begin
      if (queue_t'(key >> 32) == queue) begin
        keys.push_back(key);
      end
    end
    foreach (keys[i]) begin
      late_stamp_q.delete(keys[i]);
      commit_stamp_q.delete(keys[i]);
      request_stamp_q.delete(keys[i]);
    end
    for (int unsigned s = 0; s < CELL_SLOTS; s++) begin
      if (owner_queue_q[s] == queue) begin
        owned_q[s] = 1'b0;
      end
    end
  endfunction

  // Follow every grant to its cells
  // The associative array takes blocking writes, so this block keeps all the
  // shadow state and is the only writer of it.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || clear_i) begin
      advance_q = 0;
      period_stamp_q = '0;
      decision_stamp_q = '0;
      deciding_q = 1'b0;
      decision_unmatched_q = 1'b0;
      phase_q = 0;
      for (int unsigned q = 0; q < MAX_QUEUES; q++) begin
        granted_q[q]   = 0;
        committed_q[q] = 0;
        requested_q[q] = 0;
        appended_q[q]  = 0;
      end
      late_stamp_q.delete();
      commit_stamp_q.delete();
      request_stamp_q.delete();
      owned_q = '0;
      block_count_q = 0;
      block_head_q = '0;
      broken_q = 1'b0;
      ungranted_q = 1'b0;
      block_mismatch_q = 1'b0;
      if (!rst_ni) begin
        worst_q = 0;
        worst_queue_q = '0;
        measured_q = 0;
        over_q = 0;
        faulted_q = 1'b0;
        late_cells_q = 0;
        late_spare_q = 0;
        reported_q = 1'b0;
        since_reset_q = 0;
        for (int unsigned path = 0; path < PATHS; path++) begin
          path_worst_q[path] = 0;
          path_trace_q[path] = '0;
          path_cells_q[path] = 0;
          path_over_q[path]  = 0;
        end
        longest_tournament_q = 0;
        longest_transfer_q = 0;
        longest_late_q = 0;
        longest_reserve_q = 0;
        longest_read_cmd_q = 0;
        longest_read_q = 0;
      end
    end else begin
      queue_t queue;
      block_pointer_t tail;
      broken_q = 1'b0;
      ungranted_q = 1'b0;
      block_mismatch_q = 1'b0;
      decision_unmatched_q = 1'b0;
      if (since_reset_q < LATE_RESPONSE_WINDOW) begin
        since_reset_q++;
      end

      // Stamp a decision at its launch and hand the stamp to its grant
      // One decision is in the tournament at a time, and a period that ends
      // while it is there belongs to the next launch.
      if (ecqf && decision_valid_i) begin
        decision_unmatched_q = !deciding_q;
        deciding_q = 1'b0;
      end
      if (grant_valid_i && ecqf) begin
        queue = grant_queue_i;
        grant_decision_q[queue][granted_q[queue]%GRANT_RING] = decision_stamp_q;
        grant_moment_q[queue][granted_q[queue]%GRANT_RING] = now();
        granted_q[queue]++;
      end
      if (launch_i && ecqf) begin
        decision_unmatched_q = decision_unmatched_q || deciding_q;
        decision_stamp_q = period_stamp_q;
        deciding_q = 1'b1;
      end
      if (period_end) begin
        period_stamp_q = now();
      end
      if (request_valid_i && ecqf) begin
        phase_q = (phase_q == block_cells - 1) ? 0 : phase_q + 1;
      end

      // Stamp the request of a cell committed after its grant
      // A request sees only the commits of earlier cycles, and its own event
      // follows in the next cycle. A request for an invalid queue finds no
      // commit, so it is never counted.
      if (request_taken && ecqf) begin
        queue = request_queue;
        if (committed_q[queue] > requested_q[queue]) begin
          if (late_stamp_q.exists(cell_key(queue, requested_q[queue]))) begin
            request_stamp_q[cell_key(queue, requested_q[queue])] = '{advance: now().advance + 1,
                                                                     stamp: $time};
          end
          requested_q[queue]++;
        end
      end

      // Stamp commits, marking cells committed after their grant
      if (commit_valid_i && ecqf) begin
        queue = commit_queue_i;
        commit_stamp_q[cell_key(queue, committed_q[queue])] = now();
        if (committed_q[queue] < granted_q[queue] * block_cells) begin
          late_stamp_q[cell_key(queue, committed_q[queue])] = now();
        end
        committed_q[queue]++;
      end

      // Measure transferred cells as they are appended
      if (append_valid_i && append_ready_i && ecqf) begin
        queue = append_queue_i;
        if (append_kind_i == APPEND_CELL) begin
          see_cell(queue, appended_q[queue], PATH_TRANSFER, now(), now());
          appended_q[queue]++;
        end else begin
          tail = block_head_q + block_pointer_t'(block_count_q);
          block_queue_q[tail] = queue;
          block_index_q[tail] = appended_q[queue];
          block_reserve_q[tail] = now();
          block_count_q++;
          appended_q[queue] += block_cells;
        end
      end

      // Name the cells of reserved slots when the read is accepted
      if (read_cmd_valid_i && read_cmd_ready_i && ecqf) begin
        block_mismatch_q = (block_count_q == 0) ||
            (block_queue_q[block_head_q] != read_cmd_queue_i);
        if (block_count_q != 0) begin
          for (int unsigned i = 0; i < block_cells; i++) begin
            owned_q[read_cmd_slots_i[i]] = 1'b1;
            owner_queue_q[read_cmd_slots_i[i]] = block_queue_q[block_head_q];
            owner_index_q[read_cmd_slots_i[i]] = block_index_q[block_head_q] + i;
            owner_reserve_q[read_cmd_slots_i[i]] = block_reserve_q[block_head_q];
            owner_read_q[read_cmd_slots_i[i]] = now();
          end
          block_head_q++;
          block_count_q--;
        end
      end

      // Measure landed cells
      if (landing_valid_i && owned_q[landing_slot_i]) begin
        see_cell(owner_queue_q[landing_slot_i], owner_index_q[landing_slot_i], PATH_BLOCK,
                 owner_reserve_q[landing_slot_i], owner_read_q[landing_slot_i]);
        owned_q[landing_slot_i] = 1'b0;
      end

      // Restart a queue at its detach
      if (flush_detach_i) begin
        granted_q[flush_queue_i]   = 0;
        committed_q[flush_queue_i] = 0;
        requested_q[flush_queue_i] = 0;
        appended_q[flush_queue_i]  = 0;
        forget_queue(flush_queue_i);
      end

      // Stop at the first broken memory contract
      if (read_timeout_i || contract_violation_i ||
          (late_response_i && (since_reset_q >= LATE_RESPONSE_WINDOW))) begin
        faulted_q = 1'b1;
      end

      if (request_valid_i) begin
        advance_q++;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Report the figures in one line, and where the time went once a cell broke
  // its rule
  final begin
    if (measured_q == 0) begin
      $display("latency cover: no cell measured (lookahead modes only)");
    end else if (late_cells_q == 0) begin
      $display("latency cover: worst %0d of L = %0d (queue %0d), %0d of %0d cells late", worst_q,
               LATENCY_COVER, worst_queue_q, over_q, measured_q);
    end else begin
      $display("latency cover: worst %0d of L = %0d (queue %0d), %0d of %0d cells late, %s %0d",
               worst_q, LATENCY_COVER, worst_queue_q, over_q, measured_q,
               "least spare to the exit of a cell committed after its grant", late_spare_q);
    end
    if (faulted_q) begin
      $display("latency cover: measured until the memory broke its contract");
    end
    if (over_q != 0) begin
      for (int unsigned path = 0; path < PATHS; path++) begin
        path_e kind;
        kind = path_e'(path);
        if (path_cells_q[path] != 0) begin
          $display("latency cover: %s cells %0d, %0d over, worst %0d", kind.name(),
                   path_cells_q[path], path_over_q[path], path_worst_q[path]);
          show_trace(1'b0, path_trace_q[path]);
        end
      end
      $display("latency cover: longest decision to grant %0d, grant to transfer %0d, %s %0d",
               longest_tournament_q, longest_transfer_q, "commit to cell", longest_late_q);
      $display("latency cover: longest grant to reservation %0d, to read command %0d, %s %0d",
               longest_reserve_q, longest_read_cmd_q, "to landing", longest_read_q);
    end
  end

  `PBM_ASSERT_NEVER(latency_cover_a, broken_q)
  `PBM_ASSERT_NEVER(cell_ungranted_a, ungranted_q)
  `PBM_ASSERT_NEVER(block_order_a, block_mismatch_q)
  `PBM_ASSERT_NEVER(decision_unmatched_a, decision_unmatched_q)
  `PBM_ASSERT(block_ring_a, block_count_q <= BLOCK_RING)
`else
  logic unused_inputs;
  assign unused_inputs = ^{policy_i, block_cells_i, block_shift_i, clear_i, request_valid_i,
                           commit_valid_i, commit_queue_i, launch_i, decision_valid_i,
                           grant_valid_i, grant_queue_i, append_valid_i, append_ready_i,
                           append_kind_i, append_queue_i, read_cmd_valid_i, read_cmd_ready_i,
                           read_cmd_queue_i, read_cmd_slots_i, landing_valid_i, landing_slot_i,
                           flush_queue_i, flush_detach_i, read_timeout_i, contract_violation_i,
                           late_response_i};
`endif

endmodule
