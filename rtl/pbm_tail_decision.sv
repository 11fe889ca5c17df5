// Grant and retirement decisions

`include "pbm_assert.svh"

module pbm_tail_decision
  import pbm_pkg::*;
#(
    parameter int unsigned GRANT_ENTRIES = 8,
    parameter int unsigned RING_ENTRIES = 64,
    localparam int unsigned RING_BITS = $clog2(RING_ENTRIES),
    localparam type record_t = logic [WRITE_INDEX_BITS-1:0],
    localparam type ring_count_t = logic [RING_BITS:0]
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input block_cells_t block_cells_i,
    input flush_state_t flush_i,

    input logic   grant_valid_i,
    input queue_t grant_queue_i,

    input  logic        retire_valid_i,
    output logic        retire_ready_o,
    input  record_t     retire_index_i,
    input  queue_t      retire_queue_i,
    input  page_t       retire_page_i,
    input  page_block_t retire_block_i,
    input  logic        retire_error_i,

    output queue_t  claim_query_queue_o,
    input  logic    claim_found_i,
    input  record_t claim_found_index_i,
    input  logic    claim_check_ok_i,
    input  logic    claimed_query_i,

    input logic queue_acked_i,
    input logic queue_unacked_i,

    input queue_t transfer_queue_i,

    input logic        decision_room_i,
    input logic        decision_room_two_i,
    input ring_count_t ring_free_i,

    output logic        decide_valid_o,
    output queue_t      decide_queue_o,
    output record_t     decide_record_o,
    output page_t       decide_page_o,
    output page_block_t decide_block_o,
    output record_t     decide_candidate_o,
    output logic        grant_deciding_o,

    output logic done_block_o,
    output logic done_claim_o,
    output logic done_retire_o,
    output logic abort_retire_o,
    output logic take_credit_o,
    output logic grant_settled_o,
    output logic poison_o,
    output logic event_o,
    output logic acked_clear_o,

    output logic match_o,
    output logic idle_o
);

  localparam int unsigned GRANT_BITS = $clog2(GRANT_ENTRIES);
  localparam int unsigned ACKED_BITS = PAGE_BITS + PAGE_BLOCK_BITS + 1;

  typedef logic [ACKED_BITS-1:0] acked_t;
  typedef logic [GRANT_BITS-1:0] grant_index_t;
  typedef logic [GRANT_BITS:0] grant_count_t;

  typedef enum logic {
    OP_GRANT,
    OP_RETIRE
  } op_kind_e;

  // An operation of the block-rate decision pipeline
  typedef struct packed {
    op_kind_e    kind;
    queue_t      queue;
    record_t     record;
    page_t       page;
    page_block_t block;
    logic        error;
  } op_t;

  // Grant queue
  queue_t grant_queue_q[GRANT_ENTRIES];
  logic [GRANT_ENTRIES-1:0] grant_live_q;
  grant_index_t grant_write_q;
  grant_index_t grant_read_q;
  grant_count_t grant_count_q;
  logic grant_push;
  logic grant_pop;
  logic [GRANT_ENTRIES-1:0] grant_match;

  // Select and decide
  op_t select_op;
  logic select_valid;
  logic retire_room;
  logic replay_valid_q;
  op_t replay_q;
  logic decide_valid_q;
  op_t decide_q;
  logic decide_found_q;
  record_t decide_candidate_q;
  acked_t acked_read_data;
  acked_t acked_raw;
  acked_t acked_count;
  acked_t acked_write_data;
  logic acked_write;
  logic forward_valid_q;
  queue_t forward_queue_q;
  acked_t forward_count_q;
  logic is_grant;
  logic is_retire;
  logic discard;
  logic take_block;
  logic take_claim;
  logic take_credit;
  logic block_ok;
  logic claim_ok;
  logic done_block;
  logic done_claim;
  logic done_retire;
  logic abort_retire;
  logic complete;
  logic replay;

  function automatic logic flushing(queue_t target);
    return flush_i.active && flush_i.queue == target;
  endfunction

  // Grant queue
  assign grant_push = grant_valid_i && !flushing(grant_queue_i) && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_live_q  <= '0;
      grant_write_q <= '0;
      grant_read_q  <= '0;
      grant_count_q <= '0;
    end else if (clear_i) begin
      grant_live_q  <= '0;
      grant_write_q <= '0;
      grant_read_q  <= '0;
      grant_count_q <= '0;
    end else begin
      if (grant_push) begin
        grant_live_q[grant_write_q] <= 1'b1;
      end
      if (grant_pop) begin
        grant_live_q[grant_read_q] <= 1'b0;
      end
      grant_write_q <= grant_write_q + grant_index_t'(grant_push);
      grant_read_q  <= grant_read_q + grant_index_t'(grant_pop);
      grant_count_q <= grant_count_q + grant_count_t'(grant_push) - grant_count_t'(grant_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_push) begin
      grant_queue_q[grant_write_q] <= grant_queue_i;
    end
  end

  // Select the next decision
  // A replayed operation goes first, then grants, then write retirements.
  // Retirements follow each other in consecutive cycles and must stay in
  // order, so one that will poison a page is taken only while the decision
  // FIFO has room for it and for the operation ahead of it, and never
  // replays.
  assign retire_room = !retire_error_i || decision_room_two_i;

  always_comb begin
    select_op      = replay_q;
    select_valid   = replay_valid_q;
    grant_pop      = 1'b0;
    retire_ready_o = 1'b0;
    if (!replay_valid_q && grant_count_q != '0) begin
      select_op = '{
          kind: OP_GRANT,
          queue: grant_queue_q[grant_read_q],
          record: '0,
          page: '0,
          block: '0,
          error: 1'b0
      };
      select_valid = 1'b1;
      grant_pop = 1'b1;
    end else if (!replay_valid_q && retire_valid_i && retire_room) begin
      select_op = '{
          kind: OP_RETIRE,
          queue: retire_queue_i,
          record: retire_index_i,
          page: retire_page_i,
          block: retire_block_i,
          error: retire_error_i
      };
      select_valid = 1'b1;
      retire_ready_o = 1'b1;
    end
    if (clear_i) begin
      select_valid   = 1'b0;
      grant_pop      = 1'b0;
      retire_ready_o = 1'b0;
    end
  end

  // Only a grant needs a claim candidate, so the search takes its queue
  // from the replay register or the grant queue head, not from a retirement.
  assign claim_query_queue_o = replay_valid_q ? replay_q.queue : grant_queue_q[grant_read_q];

  // Acknowledged block counts
  pbm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH(ACKED_BITS)
  ) u_acked (
      .clk_i       (clk_i),
      .write_en_i  (acked_write),
      .write_addr_i(decide_q.queue),
      .write_data_i(acked_write_data),
      .read_en_i   (select_valid),
      .read_addr_i (select_op.queue),
      .read_data_o (acked_read_data)
  );

  // Decide
  // The count is forwarded from the write of the last cycle, which the RAM
  // read missed, and is zero while the queue's flag says so because a flush
  // or clear resets only the flag.
  assign acked_raw = (forward_valid_q && forward_queue_q == decide_q.queue)
      ? forward_count_q : acked_read_data;
  assign acked_count = queue_acked_i ? acked_raw : '0;

  assign is_grant = decide_valid_q && decide_q.kind == OP_GRANT;
  assign is_retire = decide_valid_q && decide_q.kind == OP_RETIRE;
  assign discard = is_grant && flushing(decide_q.queue);
  assign take_block = is_grant && !discard && queue_acked_i;
  assign take_claim = is_grant && !discard && !queue_acked_i && queue_unacked_i;
  assign take_credit = is_grant && !discard && !queue_acked_i && !queue_unacked_i;
  assign block_ok = decision_room_i && ring_free_i != '0;
  assign claim_ok = decide_found_q && claim_check_ok_i && decision_room_i
      && ring_free_i >= ring_count_t'(block_cells_i);
  assign done_block = take_block && block_ok;
  assign done_claim = take_claim && claim_ok;
  assign abort_retire = is_retire && claimed_query_i;
  assign done_retire = is_retire && !claimed_query_i && (!decide_q.error || decision_room_i);
  assign complete = discard || take_credit || done_block || done_claim || done_retire
      || abort_retire;
  assign replay = decide_valid_q && !complete && !clear_i;

  assign acked_write = done_block || done_retire;
  assign acked_write_data = done_retire ? acked_count + 1'b1 : acked_count - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_valid_q     <= 1'b0;
      replay_q           <= '0;
      decide_valid_q     <= 1'b0;
      decide_q           <= '0;
      decide_found_q     <= 1'b0;
      decide_candidate_q <= '0;
      forward_valid_q    <= 1'b0;
      forward_queue_q    <= '0;
      forward_count_q    <= '0;
    end else begin
      replay_valid_q  <= replay;
      decide_valid_q  <= select_valid;
      forward_valid_q <= acked_write;
      if (replay) begin
        replay_q <= decide_q;
      end
      if (select_valid) begin
        decide_q           <= select_op;
        decide_found_q     <= claim_found_i;
        decide_candidate_q <= claim_found_index_i;
      end
      if (acked_write) begin
        forward_queue_q <= decide_q.queue;
        forward_count_q <= acked_write_data;
      end
    end
  end

  // Outputs
  assign decide_valid_o = decide_valid_q;
  assign decide_queue_o = decide_q.queue;
  assign decide_record_o = decide_q.record;
  assign decide_page_o = decide_q.page;
  assign decide_block_o = decide_q.block;
  assign decide_candidate_o = decide_candidate_q;

  // Transfers also wait while a grant that can take ring entries is decided
  // or replayed, so that a claim waiting for b free entries is not starved by
  // transfers refilling the ring, and so that the two never allocate in one
  // cycle. A grant that only gives credit to another queue lets the transfer
  // go, because low-latency mode grants every b cycles and would otherwise
  // lose a quarter of its transfer picks.
  assign grant_deciding_o = (is_grant && (!take_credit || decide_q.queue == transfer_queue_i))
      || (replay_valid_q && replay_q.kind == OP_GRANT);

  assign done_block_o = done_block;
  assign done_claim_o = done_claim;
  assign done_retire_o = done_retire;
  assign abort_retire_o = abort_retire;
  assign take_credit_o = take_credit;
  assign grant_settled_o = discard || take_credit || done_claim;
  assign poison_o = done_retire && decide_q.error;
  assign event_o = take_credit || done_block || done_claim || done_retire;
  assign acked_clear_o = done_block && acked_count == acked_t'(1);

  // Flush and idle
  always_comb begin
    for (int unsigned i = 0; i < GRANT_ENTRIES; i++) begin
      grant_match[i] = grant_live_q[i] && grant_queue_q[i] == flush_i.queue;
    end
  end

  assign match_o = |grant_match || (replay_valid_q && replay_q.queue == flush_i.queue)
      || (decide_valid_q && decide_q.queue == flush_i.queue);
  assign idle_o = grant_count_q == '0 && !replay_valid_q && !decide_valid_q;

  // Assertions
  `PBM_ASSERT_NEVER(grant_overflow_a,
                    grant_push && !grant_pop && grant_count_q == grant_count_t'(GRANT_ENTRIES))
  `PBM_ASSERT_NEVER(acked_overflow_a, done_retire && acked_count == '1)
  `PBM_ASSERT_NEVER(retire_replay_a, replay && is_retire)
  `PBM_COVER(claim_c, done_claim)
  `PBM_COVER(replay_c, replay)

`ifndef SYNTHESIS
  // Replay progress
  // A replayed decision waits only for an append response or buffer room,
  // so a long streak means a lost record.
  int unsigned replay_streak_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_streak_q <= 0;
    end else if (replay) begin
      replay_streak_q <= replay_streak_q + 1;
    end else if (decide_valid_q) begin
      replay_streak_q <= 0;
    end
  end

  `PBM_ASSERT(replay_progress_a, replay_streak_q < 1024)
`endif

endmodule
