// Per-queue head lists

`include "pbm_assert.svh"

module pbm_head_lists
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        [QUEUE_BITS:0] num_queues_i,
    input slot_count_t                head_target_i,
    input logic                       clear_i,

    // Queue popped in the next cycle
    input logic   lookup_valid_i,
    input queue_t lookup_queue_i,

    // Pop of the oldest slot
    input  queue_t pop_queue_i,
    output logic   pop_ready_o,
    output slot_t  pop_slot_o,
    input  logic   pop_en_i,

    // Append of one slot or a linked group
    input logic         append_en_i,
    input queue_t       append_queue_i,
    input slot_t        append_first_i,
    input slot_t        append_last_i,
    input block_cells_t append_cells_i,

    // Detach by a flush, reported in the next cycle
    input  logic        detach_en_i,
    input  queue_t      detach_queue_i,
    output logic        detach_valid_o,
    output slot_t       detach_head_o,
    output slot_t       detach_tail_o,
    output slot_count_t detach_count_o,

    // Link RAM, one bank per slot parity
    output logic        link_read_en_o,
    output slot_t       link_read_slot_o,
    input  slot_t [1:0] link_data_i,
    output logic        link_write_en_o,
    output slot_t       link_write_slot_o,
    output slot_t       link_write_data_o,

    output logic [MAX_QUEUES-1:0] head_short_o
);

  // The append side writes {tail, first, pushed} and the pop side writes
  // {head, popped}, so each word has one writer. Both counts start with the
  // list. Until the first pop that leaves slots, the head is the first slot
  // and the popped count is zero, and the head word is not read, so no word
  // is read before it has been written for the list.
  typedef struct packed {
    slot_count_t pushed;
    slot_t       first;
    slot_t       tail;
  } tail_word_t;

  typedef struct packed {
    slot_count_t popped;
    slot_t       head;
  } head_word_t;

  typedef struct packed {
    queue_t       queue;
    slot_t        first;
    slot_t        last;
    block_cells_t cells;
    logic         empty;
    logic         advanced;
    logic         popped;
  } append_stage_t;

  // Per-queue flags
  logic [MAX_QUEUES-1:0] nonempty_d;
  logic [MAX_QUEUES-1:0] nonempty_q;
  logic [MAX_QUEUES-1:0] advanced_d;
  logic [MAX_QUEUES-1:0] advanced_q;
  logic [MAX_QUEUES-1:0] low_d;
  logic [MAX_QUEUES-1:0] low_q;
  logic [MAX_QUEUES-1:0] head_short_d;
  logic [MAX_QUEUES-1:0] head_short_q;

  // RAM read data
  tail_word_t tail_pop_ram;
  tail_word_t tail_append_ram;
  head_word_t head_pop_ram;
  head_word_t head_append_ram;

  // Writes of the previous cycle, which reads issued in that cycle missed
  logic tail_last_valid_q;
  tail_word_t tail_last_word_q;
  logic head_last_valid_q;
  head_word_t head_last_word_q;

  // Queue matches and flags taken a cycle ahead, so no compare or select
  // sits on the pop path
  logic lookup_pop;
  logic lookup_append;
  logic lookup_detach;
  logic lookup_nonempty;
  logic lookup_advanced;
  logic lookup_nonempty_q;
  logic lookup_advanced_q;
  logic lookup_stage_q;
  logic lookup_apply_q;
  logic lookup_append_q;
  logic lookup_pop_q;
  logic port_stage_q;
  logic port_apply_q;

  // Pop
  logic pop_stage_match;
  logic pop_stage_fresh;
  tail_word_t pop_tail_word;
  head_word_t pop_head_word;
  logic pop_from_first;
  slot_count_t pop_popped;
  slot_count_t pop_word_count;
  slot_count_t pop_count;
  logic pop_last;
  logic pop_same_queue;
  logic unused_pop_tail;

  // Next pointer of the last pop
  logic apply_valid_d;
  logic apply_valid_q;
  queue_t apply_queue_q;
  logic apply_bank_q;
  slot_count_t apply_popped_q;
  logic link_forward_d;
  logic link_forward_q;
  slot_t link_forward_data_q;
  slot_t link_next;
  head_word_t apply_word;

  // Count after a pop that leaves slots
  logic pop_low_valid_q;
  queue_t pop_low_queue_q;
  slot_count_t pop_low_count_q;

  // Append stage and append-side port
  logic append_empty;
  logic stage_valid_q;
  append_stage_t stage_q;
  logic port_detach;
  queue_t port_queue;
  tail_word_t port_tail_word;
  head_word_t port_head_word;
  slot_count_t stage_popped;
  slot_count_t stage_pushed;
  slot_count_t stage_count;
  tail_word_t stage_word;

  // Detach stage
  logic detach_valid_q;
  logic detach_nonempty_q;
  logic detach_advanced_q;
  slot_count_t detach_popped;

  // Resolve the words of the popped queue
  // An append to the queue in the last cycle is still in the append stage,
  // and the next pointer of a pop of the queue in the last cycle is on the
  // link RAM output. Writes of the cycle before come from flops.
  assign pop_tail_word = (tail_last_valid_q && lookup_stage_q) ? tail_last_word_q : tail_pop_ram;

  always_comb begin
    pop_head_word = head_pop_ram;
    if (head_last_valid_q && lookup_apply_q) begin
      pop_head_word = head_last_word_q;
    end
    if (apply_valid_q && lookup_pop_q) begin
      pop_head_word = apply_word;
    end
  end

  assign pop_stage_match = stage_valid_q && lookup_append_q;
  assign pop_stage_fresh = pop_stage_match && stage_q.empty;
  assign pop_from_first = !lookup_advanced_q;
  assign pop_popped = pop_from_first ? '0 : pop_head_word.popped;
  assign pop_word_count = pop_tail_word.pushed - pop_popped;

  // Tie off the tail, which only the append side uses
  assign unused_pop_tail = ^pop_tail_word.tail;

  // Decide the last slot without the append-stage sum, which is late
  assign pop_count = pop_stage_match ? stage_count : pop_word_count;
  assign pop_last = pop_stage_match ?
      (stage_q.empty && (stage_q.cells == block_cells_t'(1))) :
      (pop_word_count == slot_count_t'(1));

  assign pop_ready_o = lookup_nonempty_q;
  assign pop_slot_o = pop_stage_fresh ? stage_q.first :
      (pop_from_first ? pop_tail_word.first : pop_head_word.head);

  // Read the next pointer only while the list continues
  assign link_read_en_o = pop_en_i && !pop_last;
  assign link_read_slot_o = pop_slot_o;
  assign apply_valid_d = link_read_en_o && !clear_i;

  // Take the next pointer
  // The append stage writes a link in the cycle a pop may read it, so that
  // link is taken from a flop instead of the RAM.
  assign link_next = link_forward_q ? link_forward_data_q : link_data_i[apply_bank_q];
  assign apply_word = '{popped: apply_popped_q, head: link_next};
  assign link_forward_d = link_read_en_o && link_write_en_o &&
      (link_write_slot_o == link_read_slot_o);

  // Register the append
  // A pop that takes the last slot in the cycle of an append to the same
  // queue leaves an empty list, so the append starts a new one.
  assign pop_same_queue = pop_en_i && (pop_queue_i == append_queue_i);
  assign append_empty = !nonempty_q[append_queue_i] || (pop_same_queue && pop_last);

  // Share the append-side port with a detach
  // No append is taken in the cycle of a detach.
  assign port_detach = detach_en_i;
  assign port_queue = port_detach ? detach_queue_i : append_queue_i;

  // Resolve the words of the append stage or detach
  assign port_tail_word = (tail_last_valid_q && port_stage_q) ? tail_last_word_q : tail_append_ram;
  assign port_head_word = (head_last_valid_q && port_apply_q) ? head_last_word_q : head_append_ram;

  // Build the new tail word
  assign stage_popped = (stage_q.empty || !stage_q.advanced) ? '0 : port_head_word.popped;
  assign stage_pushed = (stage_q.empty ? '0 : port_tail_word.pushed) + slot_count_t'(stage_q.cells);
  assign stage_count = stage_pushed - stage_popped - slot_count_t'(stage_q.popped);

  assign stage_word = '{
          pushed: stage_pushed,
          first: stage_q.empty ? stage_q.first : port_tail_word.first,
          tail: stage_q.last
      };

  // Link the append after the old tail
  assign link_write_en_o = stage_valid_q && !stage_q.empty;
  assign link_write_slot_o = port_tail_word.tail;
  assign link_write_data_o = stage_q.first;

  // Read out a detached list
  assign detach_valid_o = detach_valid_q;
  assign detach_popped = detach_advanced_q ? port_head_word.popped : '0;
  assign detach_head_o = detach_advanced_q ? port_head_word.head : port_tail_word.first;
  assign detach_tail_o = port_tail_word.tail;
  assign detach_count_o = detach_nonempty_q ? port_tail_word.pushed - detach_popped : '0;

  // Tail words, one copy per read port
  pbm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH($bits(tail_word_t))
  ) u_tail_pop (
      .clk_i       (clk_i),
      .write_en_i  (stage_valid_q),
      .write_addr_i(stage_q.queue),
      .write_data_i(stage_word),
      .read_en_i   (lookup_valid_i),
      .read_addr_i (lookup_queue_i),
      .read_data_o (tail_pop_ram)
  );

  pbm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH($bits(tail_word_t))
  ) u_tail_append (
      .clk_i       (clk_i),
      .write_en_i  (stage_valid_q),
      .write_addr_i(stage_q.queue),
      .write_data_i(stage_word),
      .read_en_i   (append_en_i || port_detach),
      .read_addr_i (port_queue),
      .read_data_o (tail_append_ram)
  );

  // Head words, one copy per read port
  pbm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH($bits(head_word_t))
  ) u_head_pop (
      .clk_i       (clk_i),
      .write_en_i  (apply_valid_q),
      .write_addr_i(apply_queue_q),
      .write_data_i(apply_word),
      .read_en_i   (lookup_valid_i),
      .read_addr_i (lookup_queue_i),
      .read_data_o (head_pop_ram)
  );

  pbm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH($bits(head_word_t))
  ) u_head_append (
      .clk_i       (clk_i),
      .write_en_i  (apply_valid_q),
      .write_addr_i(apply_queue_q),
      .write_data_i(apply_word),
      .read_en_i   (append_en_i || port_detach),
      .read_addr_i (port_queue),
      .read_data_o (head_append_ram)
  );

  // Update the non-empty flags
  always_comb begin
    nonempty_d = nonempty_q;
    if (pop_en_i && pop_last) begin
      nonempty_d[pop_queue_i] = 1'b0;
    end
    if (append_en_i) begin
      nonempty_d[append_queue_i] = 1'b1;
    end
    if (detach_en_i) begin
      nonempty_d[detach_queue_i] = 1'b0;
    end
    if (clear_i) begin
      nonempty_d = '0;
    end
  end

  // Take the flags of the next popped queue with this cycle's updates
  assign lookup_pop = pop_queue_i == lookup_queue_i;
  assign lookup_append = append_queue_i == lookup_queue_i;
  assign lookup_detach = detach_queue_i == lookup_queue_i;

  always_comb begin
    lookup_nonempty = nonempty_q[lookup_queue_i];
    lookup_advanced = advanced_q[lookup_queue_i];
    if (pop_en_i && lookup_pop) begin
      lookup_nonempty = lookup_nonempty && !pop_last;
      lookup_advanced = lookup_advanced || !pop_last;
    end
    if (append_en_i && lookup_append) begin
      lookup_nonempty = 1'b1;
      lookup_advanced = lookup_advanced && !append_empty;
    end
    if (detach_en_i && lookup_detach) begin
      lookup_nonempty = 1'b0;
    end
    if (clear_i) begin
      lookup_nonempty = 1'b0;
      lookup_advanced = 1'b0;
    end
  end

  // Record the first pop that leaves slots
  always_comb begin
    advanced_d = advanced_q;
    if (link_read_en_o) begin
      advanced_d[pop_queue_i] = 1'b1;
    end
    if (append_en_i && append_empty) begin
      advanced_d[append_queue_i] = 1'b0;
    end
    if (clear_i) begin
      advanced_d = '0;
    end
  end

  // Flag short heads in low-latency mode
  // The new counts of a cycle's appends and pops are known in the next
  // cycle, still in time for the registered flags. The flag of an empty list
  // is taken from the target, because the target changes only while every
  // list is empty.
  always_comb begin
    low_d = low_q;
    if (pop_low_valid_q) begin
      low_d[pop_low_queue_q] = pop_low_count_q < head_target_i;
    end
    if (stage_valid_q) begin
      low_d[stage_q.queue] = stage_count < head_target_i;
    end
  end

  always_comb begin
    for (int q = 0; q < MAX_QUEUES; q++) begin
      head_short_d[q] = ((QUEUE_BITS + 1)'(q) < num_queues_i) &&
          (nonempty_q[q] ? low_d[q] : (head_target_i != '0));
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q        <= '0;
      advanced_q        <= '0;
      low_q             <= '0;
      head_short_q      <= '0;
      stage_valid_q     <= 1'b0;
      apply_valid_q     <= 1'b0;
      link_forward_q    <= 1'b0;
      pop_low_valid_q   <= 1'b0;
      tail_last_valid_q <= 1'b0;
      head_last_valid_q <= 1'b0;
      detach_valid_q    <= 1'b0;
    end else begin
      nonempty_q        <= nonempty_d;
      advanced_q        <= advanced_d;
      low_q             <= low_d;
      head_short_q      <= head_short_d;
      stage_valid_q     <= append_en_i && !clear_i;
      apply_valid_q     <= apply_valid_d;
      link_forward_q    <= link_forward_d;
      pop_low_valid_q   <= pop_en_i && !pop_last && !clear_i;
      tail_last_valid_q <= stage_valid_q;
      head_last_valid_q <= apply_valid_q;
      detach_valid_q    <= detach_en_i && !clear_i;
    end
  end

  // Stage payloads are qualified by their valid flops above
  always_ff @(posedge clk_i) begin
    if (append_en_i) begin
      stage_q <= '{
          queue: append_queue_i,
          first: append_first_i,
          last: append_last_i,
          cells: append_cells_i,
          empty: append_empty,
          advanced: advanced_q[append_queue_i],
          popped: pop_same_queue && !pop_last
      };
    end
    if (lookup_valid_i) begin
      lookup_nonempty_q <= lookup_nonempty;
      lookup_advanced_q <= lookup_advanced;
      lookup_stage_q    <= stage_q.queue == lookup_queue_i;
      lookup_apply_q    <= apply_queue_q == lookup_queue_i;
      lookup_append_q   <= lookup_append;
      lookup_pop_q      <= lookup_pop;
    end
    if (append_en_i || port_detach) begin
      port_stage_q <= stage_q.queue == port_queue;
      port_apply_q <= apply_queue_q == port_queue;
    end
    if (detach_en_i) begin
      detach_nonempty_q <= nonempty_q[detach_queue_i];
      detach_advanced_q <= advanced_q[detach_queue_i];
    end
    if (link_read_en_o) begin
      apply_queue_q <= pop_queue_i;
      apply_bank_q <= pop_slot_o[0];
      apply_popped_q <= pop_popped + 1'b1;
      pop_low_queue_q <= pop_queue_i;
      pop_low_count_q <= pop_count - 1'b1;
    end
    link_forward_data_q <= link_write_data_o;
    if (stage_valid_q) begin
      tail_last_word_q <= stage_word;
    end
    if (apply_valid_q) begin
      head_last_word_q <= apply_word;
    end
  end

  assign head_short_o = head_short_q;

  // Assertions
  `PBM_ASSERT_KNOWN(append_en_known_a, append_en_i)
  `PBM_ASSERT_KNOWN(pop_en_known_a, pop_en_i)
  `PBM_ASSERT_KNOWN(detach_en_known_a, detach_en_i)
  `PBM_ASSERT_NEVER(pop_empty_a, pop_en_i && !nonempty_q[pop_queue_i])
  `PBM_ASSERT_NEVER(pop_flags_a, pop_en_i && (pop_from_first == advanced_q[pop_queue_i]))
  `PBM_ASSERT(pop_looked_up_a, pop_en_i |-> $past(lookup_valid_i) && ($past(lookup_queue_i)
                               == pop_queue_i))
  `PBM_ASSERT_NEVER(append_cells_zero_a, append_en_i && (append_cells_i == '0))
  `PBM_ASSERT_NEVER(append_overflow_a, stage_valid_q && (stage_count > slot_count_t'(CELL_SLOTS)))
  `PBM_ASSERT_NEVER(pop_count_zero_a, pop_en_i && (pop_count == '0))
  `PBM_ASSERT_NEVER(detach_append_a, detach_en_i && append_en_i)
  `PBM_ASSERT_NEVER(detach_pop_a, detach_en_i && pop_en_i && (pop_queue_i == detach_queue_i))
  `PBM_ASSERT_NEVER(detach_apply_a,
                    detach_en_i && apply_valid_q && (apply_queue_q == detach_queue_i))
  `PBM_ASSERT_NEVER(pop_during_clear_a,
                    clear_i && (pop_en_i || append_en_i || apply_valid_q || stage_valid_q))
  `PBM_ASSERT(target_stable_a, (nonempty_q != '0) |-> $stable(head_target_i))

endmodule
