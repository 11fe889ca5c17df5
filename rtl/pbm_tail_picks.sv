// Writeback and transfer picks

`include "pbm_assert.svh"

module pbm_tail_picks
  import pbm_pkg::*;
#(
    parameter int unsigned CREDIT_BITS = SLOT_COUNT_BITS,
    parameter int unsigned RING_ENTRIES = 64,
    parameter int unsigned BACKOFF_CYCLES = 16,
    parameter int unsigned WRITE_AHEAD = 4,
    localparam int unsigned RING_BITS = $clog2(RING_ENTRIES),
    localparam type credit_t = logic [CREDIT_BITS-1:0],
    localparam type ring_count_t = logic [RING_BITS:0]
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input block_cells_t block_cells_i,
    input logic         grantless_i,
    input logic         writeback_active_i,
    input logic         above_high_i,
    input flush_state_t flush_i,

    input logic [MAX_QUEUES-1:0] writeback_ready_i,
    input logic [MAX_QUEUES-1:0] transfer_ready_i,
    input logic [MAX_QUEUES-1:0] head_short_i,
    input logic [MAX_QUEUES-1:0] below_target_i,

    input logic   grant_valid_i,
    input queue_t grant_queue_i,

    output queue_t      writeback_read_queue_o,
    input  logic        writeback_read_full_i,
    input  logic        writeback_read_free_i,
    output queue_t      transfer_read_queue_o,
    input  slot_count_t transfer_read_unwritten_i,
    input  credit_t     transfer_read_credit_i,
    input  logic        transfer_read_dram_i,
    input  logic        transfer_read_busy_i,

    input logic   decide_valid_i,
    input queue_t decide_queue_i,
    input logic   credit_valid_i,
    input logic   grant_deciding_i,

    input logic        table_ready_i,
    input logic        request_ready_i,
    input logic        writes_stopped_i,
    input logic        write_start_i,
    input logic        append_fail_i,
    input logic        cell_job_ready_i,
    input logic        cell_job_valid_i,
    input ring_count_t cell_job_cells_i,
    input logic        cell_data_valid_i,
    input ring_count_t ring_available_i,

    output logic   pick_go_o,
    output queue_t pick_queue_o,

    output logic        transfer_go_o,
    output queue_t      transfer_queue_o,
    output ring_count_t transfer_count_o,
    output logic        transfer_credit_o,
    output logic        grantless_next_o,

    output logic match_o,
    output logic idle_o
);

  localparam int unsigned FIND_GROUP = (MAX_QUEUES >= 64) ? 32 : MAX_QUEUES / 2;
  localparam int unsigned BACKOFF_BITS = $clog2(BACKOFF_CYCLES + 1);
  localparam int unsigned AHEAD_BITS = $clog2(WRITE_AHEAD + 1);

  typedef logic [BACKOFF_BITS-1:0] backoff_t;
  typedef logic [AHEAD_BITS-1:0] ahead_t;

  // Writeback picks
  logic writeback_pick_valid;
  queue_t writeback_pick_queue;
  logic pick1_valid_q;
  queue_t pick1_queue_q;
  logic pick_conflict;
  logic pick_flushing;
  logic pick_room;
  logic pick_go;
  backoff_t backoff_q;
  ahead_t ahead_q;
  ahead_t ahead_limit;
  ring_count_t cell_reads_q;
  ring_count_t cell_reads_next;
  ring_count_t owed_reads_q;
  logic transfer_waiting;

  // Transfer picks
  logic transfer_pick_valid;
  queue_t transfer_pick_queue;
  logic size_valid_q;
  queue_t size_queue_q;
  credit_t transfer_cells;
  logic transfer_uses_credit;
  logic transfer2_valid_q;
  queue_t transfer2_queue_q;
  ring_count_t transfer2_cells_q;
  logic transfer2_credit_q;
  ring_count_t transfer_count;
  logic transfer_conflict;
  logic grantless_next;
  logic transfer_flushing;
  logic transfer_go;
  logic transfer_retry;
  logic retry_valid_q;
  queue_t retry_queue_q;
  logic size_pick_valid;
  queue_t size_pick_queue;

  // Credit transfers in decision order
  logic urgent_room;
  logic urgent_valid;
  queue_t urgent_queue;
  logic urgent_pick;
  logic urgent_busy_q;
  logic urgent_short;
  logic urgent_short_q;
  logic urgent_hold;
  logic urgent_resolve;
  logic urgent_pop;
  logic urgent_push;
  logic urgent_renewed;
  logic urgent_again_q;
  logic [MAX_QUEUES-1:0] listed_q;
  logic size_urgent_q;
  logic transfer2_urgent_q;
  logic retry_urgent_q;
  logic [$clog2(MAX_QUEUES+1)-1:0] urgent_count;

  // Same-queue events of the last two cycles
  logic last_pick_valid_q;
  queue_t last_pick_queue_q;
  logic last_transfer_valid_q;
  queue_t last_transfer_queue_q;
  logic last_credit_valid_q;
  queue_t last_credit_queue_q;
  logic last_grant_valid_q;
  queue_t last_grant_queue_q;
  logic older_pick_valid_q;
  queue_t older_pick_queue_q;

  function automatic logic flushing(queue_t target);
    return flush_i.active && flush_i.queue == target;
  endfunction

  // Writeback pick
  pbm_find_first #(
      .WIDTH(MAX_QUEUES),
      .GROUP(FIND_GROUP)
  ) u_writeback_find (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .request_i   (writeback_ready_i),
      .hold_i      (1'b0),
      .pick_valid_o(writeback_pick_valid),
      .pick_index_o(writeback_pick_queue)
  );

  // Check the pick against the counters read one cycle earlier
  // The read misses updates made in that cycle, so a pick is dropped when
  // the same queue was picked, transferred or given credit then, or is in
  // the other pipelines now. A dropped queue stays ready and comes round
  // again.
  assign pick_conflict = (decide_valid_i && decide_queue_i == pick1_queue_q)
      || (transfer2_valid_q && transfer2_queue_q == pick1_queue_q)
      || (last_pick_valid_q && last_pick_queue_q == pick1_queue_q)
      || (last_transfer_valid_q && last_transfer_queue_q == pick1_queue_q)
      || (last_credit_valid_q && last_credit_queue_q == pick1_queue_q);
  assign pick_flushing = flushing(pick1_queue_q);

  // Give credit transfers the tail read port
  // The port runs nearly full at line rate and serves its jobs in order, so
  // transfers that share it evenly with writeback fall hundreds of cycles
  // behind their grants. Writeback has only to keep pace with arrivals over
  // time, so no block is picked while a cell read of a credit transfer is
  // outstanding or a credit transfer is about to go. Above the high
  // watermark one block may still run ahead, so writeback never stops
  // outright there. Grantless transfers do not hold writeback: low-latency
  // queues with nothing in DRAM make one in almost every cycle, which would
  // stop writeback under a hot spot. Transfer reads are served in the order
  // of their jobs, so the owed count is the outstanding cell reads up to and
  // including the last credit transfer's.
  assign cell_reads_next = cell_reads_q + (cell_job_valid_i ? cell_job_cells_i : '0)
      - ring_count_t'(cell_data_valid_i);
  assign transfer_waiting = owed_reads_q != '0
      || (transfer2_valid_q && transfer2_credit_q && transfer2_cells_q != '0);

  always_comb begin
    ahead_limit = ahead_t'(WRITE_AHEAD);
    if (transfer_waiting) begin
      ahead_limit = above_high_i ? ahead_t'(1) : '0;
    end
  end

  // Writeback runs at most WRITE_AHEAD blocks ahead of its pops, so the
  // ordered read queue never holds more than a few blocks of writeback in
  // front of a transfer. A failed append starts the back-off at once, which
  // also keeps a pick and a failed pick out of one cycle.
  assign pick_room = table_ready_i && request_ready_i && ahead_q < ahead_limit
      && backoff_q == '0 && !append_fail_i && !writes_stopped_i;
  assign pick_go = pick1_valid_q && writeback_read_full_i && writeback_read_free_i && !pick_conflict
      && !pick_flushing && writeback_active_i && pick_room && !clear_i;

  // Transfer pick
  pbm_find_first #(
      .WIDTH(MAX_QUEUES),
      .GROUP(FIND_GROUP)
  ) u_transfer_find (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .request_i   (transfer_ready_i),
      .hold_i      (retry_valid_q || urgent_pick || urgent_hold),
      .pick_valid_o(transfer_pick_valid),
      .pick_index_o(transfer_pick_queue)
  );

  // Retry a held-back transfer
  // A transfer that a grant decision, a same-queue event, a full append ring
  // or a full job queue holds back is read again in the next cycle in place
  // of the find-first pick, which waits. Its queue so tries every three
  // cycles until it goes or its size is zero, and does not wait for a lap of
  // the find-first.
  assign size_pick_valid = retry_valid_q || urgent_pick || (transfer_pick_valid && !urgent_hold);
  always_comb begin
    size_pick_queue = transfer_pick_queue;
    if (retry_valid_q) begin
      size_pick_queue = retry_queue_q;
    end else if (urgent_pick) begin
      size_pick_queue = urgent_queue;
    end
  end

  // Queue credit transfers by decision
  // A cell present at its grant must reach the head within the latency
  // cover, while one committed later has until its own request leaves. The
  // find-first serves ready queues in turn, so every credit decision also
  // lists its queue here, and the oldest goes ahead of the find-first until
  // it has moved every cell its credit covers. A queue is listed once, and a
  // later decision for it adds credit that its entry moves, so the list
  // never holds more than one entry per queue and no decision is left out.
  // In the lookahead modes the find-first waits while any decision does, so
  // that cells committed after their grant take neither the append ring
  // entries nor the read jobs that the owed cells need. In low-latency mode
  // grantless transfers are as urgent, so the find-first waits only while
  // the oldest decision lacks ring entries.
  assign urgent_push = credit_valid_i && !listed_q[decide_queue_i] && !clear_i;

  pbm_ram_fifo #(
      .T    (queue_t),
      .DEPTH(MAX_QUEUES)
  ) u_urgent (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(urgent_push),
      .push_ready_o(urgent_room),
      .push_data_i (decide_queue_i),
      .pop_valid_o (urgent_valid),
      .pop_ready_i (urgent_pop),
      .pop_data_o  (urgent_queue),
      .count_o     (urgent_count)
  );

  assign urgent_pick = urgent_valid && !urgent_busy_q && !retry_valid_q && !clear_i;
  assign urgent_hold = urgent_valid && (!grantless_i || urgent_short_q);

  // Settle the oldest credit transfer
  // It stays at the head when the ring cut it short, or when a decision for
  // its queue came after its counters were read, and leaves once a transfer
  // moved all it was sized for, or its size is zero.
  assign urgent_renewed = credit_valid_i && urgent_valid && urgent_queue == decide_queue_i;
  assign urgent_resolve = transfer2_valid_q && transfer2_urgent_q && !transfer_retry;
  assign urgent_short = transfer2_valid_q && transfer2_urgent_q
      && ring_available_i < transfer2_cells_q && !transfer_flushing;
  assign urgent_pop = urgent_resolve && !(transfer_go && urgent_short) && !urgent_again_q
      && !urgent_renewed && !clear_i;

  // Size the transfer from the counters read one cycle earlier
  // Credit moves as many cells as it covers. A low-latency queue with
  // nothing in DRAM, a short head and granted cells not yet requested below
  // the head target moves up to one block without credit.
  always_comb begin
    transfer_uses_credit = transfer_read_credit_i != '0;
    transfer_cells = '0;
    if (transfer_uses_credit) begin
      transfer_cells = transfer_read_credit_i;
      if (transfer_read_unwritten_i < slot_count_t'(transfer_read_credit_i)) begin
        transfer_cells = credit_t'(transfer_read_unwritten_i);
      end
    end else if (grantless_i && !transfer_read_dram_i && !transfer_read_busy_i
                 && head_short_i[size_queue_q] && below_target_i[size_queue_q]) begin
      transfer_cells = credit_t'(block_cells_i);
      if (transfer_read_unwritten_i < slot_count_t'(block_cells_i)) begin
        transfer_cells = credit_t'(transfer_read_unwritten_i);
      end
    end
  end

  // Keep room in the append ring for one claimed block, so transfers never
  // lock grants out of it.
  assign transfer_count = (transfer2_cells_q > ring_available_i) ? ring_available_i : transfer2_cells_q;

  // Check the transfer against the counters read two cycles earlier
  // The read misses picks of both cycles and transfers and credit grants of
  // the last one, so the transfer is dropped on those. The queue state takes
  // a transfer or grant of the cycle of the address from its flops. The head
  // flags were sampled one cycle earlier, and missed a grant of that cycle,
  // which may have taken the queue to the head target, so a grantless
  // transfer then waits. The replenisher drops a grant that meets a
  // grantless transfer about to go.
  assign grantless_next = transfer2_valid_q && !transfer2_credit_q && transfer2_cells_q != '0;
  assign transfer_conflict = (last_pick_valid_q && last_pick_queue_q == transfer2_queue_q)
      || (older_pick_valid_q && older_pick_queue_q == transfer2_queue_q)
      || (last_transfer_valid_q && last_transfer_queue_q == transfer2_queue_q)
      || (last_credit_valid_q && last_credit_queue_q == transfer2_queue_q)
      || (grantless_next && last_grant_valid_q && last_grant_queue_q == transfer2_queue_q);
  assign transfer_flushing = flushing(transfer2_queue_q);

  // Transfers wait while a grant is decided or replayed
  assign transfer_go = transfer2_valid_q && transfer2_cells_q != '0 && ring_available_i != '0
      && !transfer_conflict
      && !transfer_flushing && !grant_deciding_i && cell_job_ready_i && !clear_i;
  assign transfer_retry = transfer2_valid_q && transfer2_cells_q != '0
      && !transfer_go
      && !transfer_flushing && !clear_i;

  // Pick pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick1_valid_q         <= 1'b0;
      pick1_queue_q         <= '0;
      size_valid_q          <= 1'b0;
      size_queue_q          <= '0;
      retry_valid_q         <= 1'b0;
      retry_queue_q         <= '0;
      retry_urgent_q        <= 1'b0;
      size_urgent_q         <= 1'b0;
      transfer2_urgent_q    <= 1'b0;
      urgent_busy_q         <= 1'b0;
      urgent_short_q        <= 1'b0;
      urgent_again_q        <= 1'b0;
      listed_q              <= '0;
      transfer2_valid_q     <= 1'b0;
      transfer2_queue_q     <= '0;
      transfer2_cells_q     <= '0;
      transfer2_credit_q    <= 1'b0;
      last_pick_valid_q     <= 1'b0;
      last_pick_queue_q     <= '0;
      last_transfer_valid_q <= 1'b0;
      last_transfer_queue_q <= '0;
      last_credit_valid_q   <= 1'b0;
      last_credit_queue_q   <= '0;
      last_grant_valid_q    <= 1'b0;
      last_grant_queue_q    <= '0;
      older_pick_valid_q    <= 1'b0;
      older_pick_queue_q    <= '0;
      backoff_q             <= '0;
      ahead_q               <= '0;
      cell_reads_q          <= '0;
      owed_reads_q          <= '0;
    end else begin
      pick1_valid_q <= writeback_pick_valid && !clear_i;
      pick1_queue_q <= writeback_pick_queue;
      size_valid_q <= size_pick_valid && !clear_i;
      size_queue_q <= size_pick_queue;
      retry_valid_q <= transfer_retry;
      retry_queue_q <= transfer2_queue_q;
      retry_urgent_q <= transfer2_urgent_q;
      size_urgent_q <= urgent_pick || (retry_valid_q && retry_urgent_q);
      transfer2_urgent_q <= size_urgent_q;
      transfer2_valid_q <= size_valid_q && !clear_i;
      transfer2_queue_q <= size_queue_q;
      transfer2_cells_q     <= (transfer_cells > credit_t'(RING_ENTRIES))
          ? ring_count_t'(RING_ENTRIES) : ring_count_t'(transfer_cells);
      transfer2_credit_q <= transfer_uses_credit;
      last_pick_valid_q <= pick_go;
      last_pick_queue_q <= pick1_queue_q;
      last_transfer_valid_q <= transfer_go;
      last_transfer_queue_q <= transfer2_queue_q;
      last_credit_valid_q <= credit_valid_i;
      last_credit_queue_q <= decide_queue_i;
      last_grant_valid_q <= grant_valid_i;
      last_grant_queue_q <= grant_queue_i;
      older_pick_valid_q <= last_pick_valid_q;
      older_pick_queue_q <= last_pick_queue_q;
      if (clear_i) begin
        urgent_busy_q  <= 1'b0;
        urgent_short_q <= 1'b0;
        urgent_again_q <= 1'b0;
        listed_q       <= '0;
      end else begin
        if (urgent_renewed) begin
          urgent_again_q <= 1'b1;
        end else if (urgent_pick) begin
          urgent_again_q <= 1'b0;
        end
        if (urgent_push) begin
          listed_q[decide_queue_i] <= 1'b1;
        end
        if (urgent_pop) begin
          listed_q[urgent_queue] <= 1'b0;
        end
        if (urgent_pick) begin
          urgent_busy_q <= 1'b1;
        end else if (urgent_resolve) begin
          urgent_busy_q <= 1'b0;
        end
        if (urgent_pop) begin
          urgent_short_q <= 1'b0;
        end else if (transfer2_valid_q && transfer2_urgent_q) begin
          urgent_short_q <= urgent_short;
        end
      end
      if (clear_i) begin
        ahead_q      <= '0;
        cell_reads_q <= '0;
        owed_reads_q <= '0;
      end else begin
        ahead_q <= ahead_q + ahead_t'(pick_go) - ahead_t'(write_start_i) - ahead_t'(append_fail_i);
        cell_reads_q <= cell_reads_next;
        if (cell_job_valid_i && transfer2_credit_q) begin
          owed_reads_q <= cell_reads_next;
        end else if (cell_data_valid_i && owed_reads_q != '0) begin
          owed_reads_q <= owed_reads_q - 1'b1;
        end
      end
      // A failed append means no page was free, so picks pause for a while
      // rather than repeat the request at once.
      if (append_fail_i) begin
        backoff_q <= backoff_t'(BACKOFF_CYCLES);
      end else if (backoff_q != '0) begin
        backoff_q <= backoff_q - 1'b1;
      end
    end
  end

  // Outputs
  assign writeback_read_queue_o = writeback_pick_queue;
  assign transfer_read_queue_o = size_pick_queue;
  assign pick_go_o = pick_go;
  assign pick_queue_o = pick1_queue_q;
  assign transfer_go_o = transfer_go;
  assign transfer_queue_o = transfer2_queue_q;
  assign transfer_count_o = transfer_count;
  assign transfer_credit_o = transfer2_credit_q;
  assign grantless_next_o = grantless_next;

  assign match_o = (pick1_valid_q && pick1_queue_q == flush_i.queue)
      || (retry_valid_q && retry_queue_q == flush_i.queue)
      || (size_valid_q && size_queue_q == flush_i.queue)
      || (transfer2_valid_q && transfer2_queue_q == flush_i.queue);
  assign idle_o = !pick1_valid_q && !size_valid_q && !transfer2_valid_q && !writeback_pick_valid
      && !transfer_pick_valid && !retry_valid_q && !urgent_valid;

  // Assertions
  `PBM_ASSERT(ahead_range_a, ahead_q <= ahead_t'(WRITE_AHEAD))
  `PBM_ASSERT(cell_reads_range_a, cell_reads_q <= ring_count_t'(RING_ENTRIES))
  `PBM_ASSERT(owed_reads_range_a, owed_reads_q <= cell_reads_q)
  `PBM_ASSERT_NEVER(cell_reads_underflow_a, cell_data_valid_i && cell_reads_q == '0)
  `PBM_ASSERT_NEVER(ahead_underflow_a, ahead_q < ahead_t'(write_start_i) + ahead_t'(append_fail_i))
  `PBM_ASSERT(urgent_count_a, urgent_valid == (urgent_count != '0))
  `PBM_ASSERT_NEVER(urgent_twice_a, urgent_pick && urgent_busy_q)
  `PBM_ASSERT_NEVER(urgent_lost_a, urgent_busy_q && !urgent_valid)
  `PBM_ASSERT_NEVER(urgent_stray_a, transfer2_valid_q && transfer2_urgent_q && !urgent_busy_q)
  `PBM_COVER(grantless_c, transfer_go && !transfer2_credit_q)
  `PBM_COVER(urgent_short_c, urgent_short && transfer_go)
  `PBM_ASSERT_NEVER(urgent_overflow_a, urgent_push && !urgent_room)
  `PBM_ASSERT(urgent_listed_a, urgent_valid |-> listed_q[urgent_queue])
  `PBM_COVER(urgent_renewed_c, urgent_renewed && urgent_busy_q)

endmodule
