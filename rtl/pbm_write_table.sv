// In-order table of DRAM block writes

`include "pbm_assert.svh"

module pbm_write_table
  import pbm_pkg::*;
#(
    localparam type record_t = logic [WRITE_INDEX_BITS-1:0]
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic    alloc_valid_i,
    input  queue_t  alloc_queue_i,
    output logic    alloc_ready_o,
    output record_t alloc_index_o,

    input logic        append_valid_i,
    input record_t     append_index_i,
    input logic        append_ok_i,
    input page_t       append_page_i,
    input page_block_t append_block_i,

    input  logic                        fill_valid_i,
    input  record_t                     fill_index_i,
    output logic    [WRITE_RECORDS-1:0] filled_o,

    input  queue_t  claim_query_queue_i,
    output logic    claim_found_o,
    output record_t claim_found_index_o,
    input  record_t claim_check_index_i,
    input  queue_t  claim_check_queue_i,
    output logic    claim_check_ok_o,
    input  logic    claim_valid_i,
    input  record_t claim_index_i,
    input  logic    claim_done_valid_i,
    input  record_t claim_done_index_i,
    input  record_t claimed_query_index_i,
    output logic    claimed_query_o,

    output logic       write_cmd_valid_o,
    input  logic       write_cmd_ready_i,
    output write_cmd_t write_cmd_o,
    output record_t    write_cmd_record_o,
    input  logic       write_rsp_valid_i,
    input  write_rsp_t write_rsp_i,
    output logic       writes_stopped_o,

    output logic        retire_valid_o,
    input  logic        retire_ready_i,
    output record_t     retire_index_o,
    output queue_t      retire_queue_o,
    output page_t       retire_page_o,
    output page_block_t retire_block_o,
    output logic        retire_error_o,
    input  logic        retire_result_valid_i,
    input  record_t     retire_result_index_i,
    input  logic        retire_result_acked_i,

    output logic free_valid_o,

    input logic   detach_valid_i,
    input queue_t detach_queue_i,

    input  queue_t match_queue_i,
    output logic   match_o,
    output logic   empty_o
);

  localparam int unsigned COUNT_BITS = WRITE_INDEX_BITS + 1;
  localparam logic [COUNT_BITS-1:0] FULL = COUNT_BITS'(WRITE_RECORDS);

  typedef logic [COUNT_BITS-1:0] count_t;

  // Record fields
  logic [WRITE_RECORDS-1:0] live_q;
  logic [WRITE_RECORDS-1:0] appended_q;
  logic [WRITE_RECORDS-1:0] failed_q;
  logic [WRITE_RECORDS-1:0] passed_q;
  logic [WRITE_RECORDS-1:0] filled_q;
  logic [WRITE_RECORDS-1:0] responded_q;
  logic [WRITE_RECORDS-1:0] error_q;
  logic [WRITE_RECORDS-1:0] claimed_q;
  logic [WRITE_RECORDS-1:0] claim_done_q;
  logic [WRITE_RECORDS-1:0] acked_q;
  logic [WRITE_RECORDS-1:0] retired_q;
  logic [WRITE_RECORDS-1:0] decided_q;
  logic [WRITE_RECORDS-1:0] dropped_q;
  queue_t queue_q[WRITE_RECORDS];
  page_t page_q[WRITE_RECORDS];
  page_block_t block_q[WRITE_RECORDS];

  // Pointers
  record_t tail_q;
  record_t head_q;
  record_t retire_q;
  record_t issue_q;
  record_t resolve_q;
  count_t count_q;
  logic stopped_q;

  logic alloc;
  logic free_head;
  logic issue_skip;
  logic issue_fire;
  logic retire_open;
  logic retire_written;
  logic retire_pass;
  logic retire_skip;
  logic issued_valid;
  logic [WRITE_RECORDS-1:0] stranded;
  logic [WRITE_RECORDS-1:0] unfilled;
  logic [WRITE_RECORDS-1:0] dead;
  logic issued_ready;
  count_t issued_count;
  record_t issued_index;

  // Claim search
  logic [WRITE_RECORDS-1:0] claimable;
  logic [WRITE_RECORDS-1:0] claim_match;
  logic [WRITE_RECORDS-1:0] from_head;
  logic [WRITE_RECORDS-1:0] claim_upper;
  logic [WRITE_RECORDS-1:0] claim_lower;
  record_t upper_first;
  record_t lower_first;
  logic [WRITE_RECORDS-1:0] queue_match;

  assign alloc = alloc_valid_i && alloc_ready_o;
  assign alloc_ready_o = count_q != FULL;
  assign alloc_index_o = tail_q;

  // Lowest set bit
  // A prefix OR marks every bit above the first one, and the one-hot result
  // is encoded by OR trees, so the depth grows with the log of the width.
  function automatic record_t lowest_record(logic [WRITE_RECORDS-1:0] bits);
    logic [WRITE_RECORDS-1:0] prefix;
    logic [WRITE_RECORDS-1:0] first;
    record_t index;
    prefix = bits;
    for (int unsigned shift = 1; shift < WRITE_RECORDS; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    first = bits & ~(prefix << 1);
    index = '0;
    for (int unsigned i = 0; i < WRITE_RECORDS; i++) begin
      index = index | (first[i] ? record_t'(i) : '0);
    end
    return index;
  endfunction

  // Search for the oldest claimable record of a queue
  // Records at or after the head are older than those before it, so the
  // first match of the upper part wins, and no rotation is needed.
  always_comb begin
    claimable = live_q & appended_q & ~claimed_q & ~acked_q & ~dropped_q;
    claimable = claimable | (live_q & ~appended_q & ~failed_q & ~claimed_q);
    for (int unsigned i = 0; i < WRITE_RECORDS; i++) begin
      claim_match[i] = claimable[i] && queue_q[i] == claim_query_queue_i;
      from_head[i]   = record_t'(i) >= head_q;
    end
    claim_upper = claim_match & from_head;
    claim_lower = claim_match & ~from_head;
  end

  assign upper_first = lowest_record(claim_upper);
  assign lower_first = lowest_record(claim_lower);
  assign claim_found_index_o = (claim_upper != '0) ? upper_first : lower_first;
  assign claim_found_o = |claim_match;
  assign claim_check_ok_o = live_q[claim_check_index_i] && appended_q[claim_check_index_i]
      && !claimed_q[claim_check_index_i] && !acked_q[claim_check_index_i]
      && !dropped_q[claim_check_index_i]
      && queue_q[claim_check_index_i] == claim_check_queue_i;
  assign claimed_query_o = claimed_q[claimed_query_index_i];

  // Issue write commands in order, skipping failed records
  // With every record issued and the table full, the issue pointer meets the
  // head again, so a record already passed is never issued twice. The memory
  // port takes no command once it has timed a write out, so a command shown
  // then is withdrawn when the time-out response arrives. Held, it would keep
  // the port busy for a flush of its queue.
  assign write_cmd_valid_o = live_q[issue_q] && appended_q[issue_q] && !passed_q[issue_q]
      && !stopped_q;
  assign write_cmd_o = '{
          queue: queue_q[issue_q],
          page: page_q[issue_q],
          block: block_q[issue_q]
      };
  assign issue_fire = write_cmd_valid_o && write_cmd_ready_i;
  assign issue_skip = live_q[issue_q] && failed_q[issue_q] && !passed_q[issue_q];

  pbm_fifo #(
      .T    (record_t),
      .DEPTH(WRITE_RECORDS)
  ) u_issued (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(issue_fire),
      .push_ready_o(issued_ready),
      .push_data_i (issue_q),
      .pop_valid_o (issued_valid),
      .pop_ready_i (write_rsp_valid_i),
      .pop_data_o  (issued_index),
      .count_o     (issued_count)
  );

  // Retire records in order, one per cycle
  // A failed record passes once the issue pointer has passed it. A claimed
  // record frees nothing and its counts moved at the claim, so it passes
  // without a decision. Any other record goes to the decision pipeline,
  // which may still find it claimed, while later records follow it.
  assign retire_open = live_q[retire_q] && !retired_q[retire_q];
  assign retire_written = responded_q[retire_q] && filled_q[retire_q];
  assign retire_skip = retire_open && ((failed_q[retire_q] && passed_q[retire_q])
      || (retire_written && claimed_q[retire_q]));
  assign retire_valid_o = retire_open && retire_written && !claimed_q[retire_q];
  assign retire_pass = retire_skip || (retire_valid_o && retire_ready_i);

  assign retire_index_o = retire_q;
  assign retire_queue_o = queue_q[retire_q];
  assign retire_page_o = page_q[retire_q];
  assign retire_block_o = block_q[retire_q];
  assign retire_error_o = error_q[retire_q];

  // Free the head record
  // A record taken by a claim waits until the claim has sent its copies.
  // Its block in the copy buffer is freed with it.
  always_comb begin
    free_head = 1'b0;
    if (live_q[head_q] && decided_q[head_q]) begin
      if (failed_q[head_q] || acked_q[head_q]) begin
        free_head = 1'b1;
      end else begin
        free_head = claim_done_q[head_q];
      end
    end
  end

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q    <= '0;
      head_q    <= '0;
      retire_q  <= '0;
      issue_q   <= '0;
      resolve_q <= '0;
      count_q   <= '0;
      stopped_q <= 1'b0;
    end else begin
      if (clear_i) begin
        tail_q    <= '0;
        head_q    <= '0;
        retire_q  <= '0;
        issue_q   <= '0;
        resolve_q <= '0;
        count_q   <= '0;
      end else begin
        tail_q    <= tail_q + record_t'(alloc);
        head_q    <= head_q + record_t'(free_head);
        retire_q  <= retire_q + record_t'(retire_pass);
        issue_q   <= issue_q + record_t'(issue_fire || issue_skip);
        resolve_q <= resolve_q + record_t'(append_valid_i);
        count_q   <= count_q + count_t'(alloc) - count_t'(free_head);
      end
      // No new write is taken after a write time-out, until reset
      if (write_rsp_valid_i && write_rsp_i.timeout) begin
        stopped_q <= 1'b1;
      end
    end
  end

  // Record flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= '0;
      appended_q   <= '0;
      failed_q     <= '0;
      passed_q     <= '0;
      filled_q     <= '0;
      responded_q  <= '0;
      error_q      <= '0;
      claimed_q    <= '0;
      claim_done_q <= '0;
      acked_q      <= '0;
      retired_q    <= '0;
      decided_q    <= '0;
      dropped_q    <= '0;
    end else if (clear_i) begin
      live_q    <= '0;
      dropped_q <= '0;
    end else begin
      if (alloc) begin
        live_q[tail_q]       <= 1'b1;
        appended_q[tail_q]   <= 1'b0;
        failed_q[tail_q]     <= 1'b0;
        passed_q[tail_q]     <= 1'b0;
        filled_q[tail_q]     <= 1'b0;
        responded_q[tail_q]  <= 1'b0;
        error_q[tail_q]      <= 1'b0;
        claimed_q[tail_q]    <= 1'b0;
        claim_done_q[tail_q] <= 1'b0;
        acked_q[tail_q]      <= 1'b0;
        retired_q[tail_q]    <= 1'b0;
        decided_q[tail_q]    <= 1'b0;
        dropped_q[tail_q]    <= 1'b0;
      end
      if (append_valid_i) begin
        appended_q[append_index_i] <= append_ok_i;
        failed_q[append_index_i]   <= !append_ok_i;
      end
      if (issue_fire || issue_skip) begin
        passed_q[issue_q] <= 1'b1;
      end
      if (fill_valid_i) begin
        filled_q[fill_index_i] <= 1'b1;
      end
      if (write_rsp_valid_i) begin
        responded_q[issued_index] <= 1'b1;
        error_q[issued_index]     <= write_rsp_i.timeout || write_rsp_i.resp[1];
      end
      if (claim_valid_i) begin
        claimed_q[claim_index_i] <= 1'b1;
      end
      if (claim_done_valid_i) begin
        claim_done_q[claim_done_index_i] <= 1'b1;
      end
      if (retire_pass) begin
        retired_q[retire_q] <= 1'b1;
      end
      if (retire_skip) begin
        decided_q[retire_q] <= 1'b1;
      end
      if (retire_result_valid_i) begin
        decided_q[retire_result_index_i] <= 1'b1;
        acked_q[retire_result_index_i]   <= retire_result_acked_i;
      end
      if (free_head) begin
        live_q[head_q] <= 1'b0;
      end
      if (detach_valid_i) begin
        dropped_q <= dropped_q | stranded;
      end
    end
  end

  // Record contents
  always_ff @(posedge clk_i) begin
    if (alloc) begin
      queue_q[tail_q] <= alloc_queue_i;
    end
    if (append_valid_i && append_ok_i) begin
      page_q[append_index_i]  <= append_page_i;
      block_q[append_index_i] <= append_block_i;
    end
  end

  // Flush match
  // After writes stop, a block whose command was never issued will never
  // finish, so it does not hold a flush back. Unless a claim took it, the
  // flush detach drops it. The record and its copy stay until reset.
  always_comb begin
    for (int unsigned i = 0; i < WRITE_RECORDS; i++) begin
      queue_match[i] = live_q[i] && queue_q[i] == match_queue_i
          && !(stopped_q && appended_q[i] && !passed_q[i]);
      stranded[i] = live_q[i] && queue_q[i] == detach_queue_i && stopped_q && appended_q[i]
          && !passed_q[i] && filled_q[i] && !claimed_q[i] && !dropped_q[i];
      unfilled[i] = live_q[i] && queue_q[i] == detach_queue_i && stopped_q && appended_q[i]
          && !passed_q[i] && !filled_q[i] && !claimed_q[i];
    end
  end

  // A record that can never finish counts as gone
  assign dead = {WRITE_RECORDS{stopped_q}} & ~passed_q & (failed_q | claim_done_q | dropped_q);

  assign match_o = |queue_match;
  assign empty_o = (live_q & ~dead) == '0;
  assign filled_o = filled_q;
  assign free_valid_o = free_head;
  assign write_cmd_record_o = issue_q;
  assign writes_stopped_o = stopped_q;

  // Assertions
  logic append_unknown;
  logic claim_invalid;
  logic result_unexpected;
  record_t retired_span;
  record_t live_span;

  assign append_unknown = append_valid_i && (!live_q[append_index_i]
      || appended_q[append_index_i] || failed_q[append_index_i]);
  assign claim_invalid = claim_valid_i && (!live_q[claim_index_i] || !appended_q[claim_index_i]
      || claimed_q[claim_index_i] || acked_q[claim_index_i]);

  assign result_unexpected = retire_result_valid_i && (!live_q[retire_result_index_i]
      || !retired_q[retire_result_index_i] || decided_q[retire_result_index_i]);
  assign retired_span = retire_q - head_q;
  assign live_span = tail_q - head_q;

  `PBM_ASSERT(count_range_a, count_q <= FULL)
  `PBM_ASSERT(retire_range_a, count_q == FULL || retired_span <= live_span)
  `PBM_ASSERT_NEVER(result_unexpected_a, result_unexpected)
  `PBM_ASSERT_NEVER(free_undecided_a, free_head && !decided_q[head_q])
  `PBM_ASSERT_NEVER(alloc_full_a, alloc_valid_i && !alloc_ready_o)
  `PBM_ASSERT_NEVER(append_order_a, append_valid_i && append_index_i != resolve_q)
  `PBM_ASSERT_NEVER(append_unknown_a, append_unknown)
  `PBM_ASSERT_NEVER(fill_unappended_a,
                    fill_valid_i && (!live_q[fill_index_i] || !appended_q[fill_index_i]))
  `PBM_ASSERT_NEVER(claim_invalid_a, claim_invalid)
  `PBM_ASSERT_NEVER(
      claim_done_unclaimed_a,
      claim_done_valid_i && (!live_q[claim_done_index_i] || !claimed_q[claim_done_index_i]))
  `PBM_ASSERT_NEVER(issued_overflow_a, issue_fire && !issued_ready)
  `PBM_ASSERT(issued_range_a, issued_count <= count_q)
  `PBM_ASSERT_NEVER(response_unissued_a, write_rsp_valid_i && !issued_valid)
  `PBM_ASSERT_NEVER(
      retire_claimed_a,
      retire_result_valid_i && retire_result_acked_i && claimed_q[retire_result_index_i])
  `PBM_ASSERT_NEVER(free_unfinished_a,
                    free_head && !failed_q[head_q] && claimed_q[head_q] && !claim_done_q[head_q])
  `PBM_ASSERT_NEVER(drop_unfilled_a, detach_valid_i && unfilled != '0)
  `PBM_ASSERT_NEVER(claim_dropped_a, claim_valid_i && dropped_q[claim_index_i])
  `PBM_ASSERT_NEVER(issue_stalled_ack_a, write_cmd_valid_o && passed_q[issue_q])
  `PBM_ASSERT(write_cmd_stable_a,
              write_cmd_valid_o && !write_cmd_ready_i |=> stopped_q || (write_cmd_valid_o && $stable
              (write_cmd_o)))

endmodule
