// Per-queue tail lists

`include "pbm_assert.svh"

module pbm_tail_lists
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    input logic   lookup_valid_i,
    input queue_t lookup_queue_i,

    input logic   append_valid_i,
    input queue_t append_queue_i,
    input slot_t  append_slot_i,

    input logic           read_valid_i,
    input tail_read_req_t read_i,

    output logic  cell_read_en_o,
    output slot_t cell_read_slot_o,

    output logic   read_valid_o,
    output queue_t read_queue_o,
    output slot_t  read_slot_o,
    output logic   read_free_o,

    input logic   detach_valid_i,
    input queue_t detach_queue_i,

    output logic  reclaim_valid_o,
    output slot_t reclaim_slot_o,

    input  queue_t watch_queue_i,
    output logic   watch_busy_o,
    output logic   reclaim_idle_o,
    output logic   empty_o,
    output logic   busy_o
);

  // The append side keeps {tail, first} per queue, where first is the slot
  // that started the list after it was last empty. The pop side keeps the
  // head it advances to. A select flop per queue says which of the two is
  // the head, so each RAM has exactly one writer.
  typedef struct packed {
    slot_t tail;
    slot_t first;
  } list_word_t;

  typedef struct packed {
    logic   valid;
    logic   pop;
    logic   from_first;
    queue_t queue;
    slot_t  slot;
    logic   free;
  } read_stage_t;

  typedef struct packed {
    logic   valid;
    logic   pop;
    logic   last;
    queue_t queue;
    slot_t  slot;
    logic   free;
  } data_stage_t;

  // Per-queue flags
  logic        [MAX_QUEUES-1:0] nonempty_d;
  logic        [MAX_QUEUES-1:0] nonempty_q;
  logic        [MAX_QUEUES-1:0] from_first_d;
  logic        [MAX_QUEUES-1:0] from_first_q;
  logic                         empty_q;

  // RAM read data
  list_word_t                   lookup_word_ram;
  list_word_t                   pop_word_ram;
  list_word_t                   detach_word_ram;
  slot_t                        pop_head_ram;
  slot_t                        detach_head_ram;
  slot_t                        link_pop_data;
  slot_t                        link_reclaim_data;

  // Writes of the previous cycle, which reads issued in that cycle missed
  logic                         append_last_valid_q;
  queue_t                       append_last_queue_q;
  list_word_t                   append_last_word_q;
  logic                         append_last_empty_q;
  logic                         lookup_nonempty_q;
  logic                         append_nonempty;
  logic                         head_last_valid_q;
  queue_t                       head_last_queue_q;
  slot_t                        head_last_slot_q;

  // Read pipeline
  read_stage_t                  read_q;
  data_stage_t                  data_q;
  logic                         pop_request;
  list_word_t                   pop_word;
  logic                         pop_chase;
  logic                         pop_recent;
  slot_t                        pop_head;
  slot_t                        read_slot;
  logic                         pop_last;
  logic                         pop_tail_match;
  logic                         pop_from_first;
  logic                         first_is_tail;
  logic                         link_is_tail;
  logic                         recent_is_tail;
  logic                         ram_is_tail;
  logic                         head_write;

  // Append
  list_word_t                   append_base;
  logic                         append_empty;
  list_word_t                   append_word;
  logic                         link_write;

  // Detach and reclaim
  logic                         detach_pending_q;
  logic                         detach_first_q;
  slot_t                        detach_head;
  logic                         walk_active_q;
  logic                         walk_chase_q;
  slot_t                        walk_slot_q;
  slot_t                        walk_last_q;
  slot_t                        walk_slot;
  logic                         walk_done;
  logic                         walk_read;

  // Start a read
  assign pop_request = read_valid_i && (read_i.mode == TAIL_READ_POP);

  // Resolve the head of a pop
  // A pop right behind a pop of the same queue takes its slot from the link
  // RAM output of the one ahead, a one-cycle pointer chase. A head written in
  // the previous cycle and an append word written in the previous cycle come
  // from flops, because the RAM reads issued then returned the old values.
  assign pop_word = (append_last_valid_q && (append_last_queue_q == read_q.queue))
      ? append_last_word_q : pop_word_ram;
  assign pop_chase = data_q.valid && data_q.pop && !data_q.last && (data_q.queue == read_q.queue);
  assign pop_recent = head_last_valid_q && (head_last_queue_q == read_q.queue);

  // Take the select flop of the popped queue at the request, so no 512-way
  // mux sits on the chase path, and apply the updates of the cycle between.
  always_comb begin
    pop_from_first = read_q.from_first;
    if (data_q.valid && data_q.pop && (data_q.queue == read_q.queue)) begin
      pop_from_first = 1'b0;
    end
    if (append_last_valid_q && append_last_empty_q && (append_last_queue_q == read_q.queue)) begin
      pop_from_first = 1'b1;
    end
  end

  always_comb begin
    if (pop_from_first) begin
      pop_head = pop_word.first;
      pop_tail_match = first_is_tail;
    end else if (pop_chase) begin
      pop_head = link_pop_data;
      pop_tail_match = link_is_tail;
    end else if (pop_recent) begin
      pop_head = head_last_slot_q;
      pop_tail_match = recent_is_tail;
    end else begin
      pop_head = pop_head_ram;
      pop_tail_match = ram_is_tail;
    end
  end

  // Compare every head candidate with the tail in parallel, because the last
  // pop decision feeds the append of the same cycle.
  assign first_is_tail = pop_word.first == pop_word.tail;
  assign link_is_tail = link_pop_data == pop_word.tail;
  assign recent_is_tail = head_last_slot_q == pop_word.tail;
  assign ram_is_tail = pop_head_ram == pop_word.tail;

  assign read_slot = read_q.pop ? pop_head : read_q.slot;
  assign pop_last = read_q.valid && read_q.pop && pop_tail_match;

  assign cell_read_en_o = read_q.valid;
  assign cell_read_slot_o = read_slot;

  // Advance the pop side
  assign head_write = data_q.valid && data_q.pop && !data_q.last;

  // Link the append
  // A pop that empties the list in this cycle is ordered before the append,
  // so the append then starts a new list instead of linking to a freed slot.
  assign append_base = (append_last_valid_q && (append_last_queue_q == append_queue_i))
      ? append_last_word_q : lookup_word_ram;
  assign append_empty = !append_nonempty || (pop_last && (read_q.queue == append_queue_i));

  // Take the flag of the appended queue at the lookup and apply the updates
  // of the cycle between, as for the pop select.
  always_comb begin
    append_nonempty = lookup_nonempty_q;
    if (data_q.valid && data_q.pop && data_q.last && (data_q.queue == append_queue_i)) begin
      append_nonempty = 1'b0;
    end
    if (append_last_valid_q && (append_last_queue_q == append_queue_i)) begin
      append_nonempty = 1'b1;
    end
  end

  // Build the new list word
  assign append_word.tail = append_slot_i;
  assign append_word.first = append_empty ? append_slot_i : append_base.first;
  assign link_write = append_valid_i && !append_empty;

  // Update the per-queue flags
  always_comb begin
    nonempty_d   = nonempty_q;
    from_first_d = from_first_q;
    if (read_q.valid && read_q.pop) begin
      from_first_d[read_q.queue] = 1'b0;
      if (pop_last) begin
        nonempty_d[read_q.queue] = 1'b0;
      end
    end
    if (append_valid_i) begin
      nonempty_d[append_queue_i] = 1'b1;
      if (append_empty) begin
        from_first_d[append_queue_i] = 1'b1;
      end
    end
    if (detach_valid_i) begin
      nonempty_d[detach_queue_i]   = 1'b0;
      from_first_d[detach_queue_i] = 1'b0;
    end
    if (clear_i) begin
      nonempty_d   = '0;
      from_first_d = '0;
    end
  end

  // Walk the reclaim chain
  assign walk_slot = walk_chase_q ? link_reclaim_data : walk_slot_q;
  assign walk_done = walk_slot == walk_last_q;
  assign walk_read = walk_active_q && !walk_done;
  assign detach_head = detach_first_q ? detach_word_ram.first : detach_head_ram;

  assign reclaim_valid_o = walk_active_q;
  assign reclaim_slot_o = walk_slot;

  // Append words
  pbm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH($bits(list_word_t))
  ) u_append_lookup (
      .clk_i       (clk_i),
      .write_en_i  (append_valid_i),
      .write_addr_i(append_queue_i),
      .write_data_i(append_word),
      .read_en_i   (lookup_valid_i),
      .read_addr_i (lookup_queue_i),
      .read_data_o (lookup_word_ram)
  );

  pbm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH($bits(list_word_t))
  ) u_append_pop (
      .clk_i       (clk_i),
      .write_en_i  (append_valid_i),
      .write_addr_i(append_queue_i),
      .write_data_i(append_word),
      .read_en_i   (pop_request),
      .read_addr_i (read_i.queue),
      .read_data_o (pop_word_ram)
  );

  pbm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH($bits(list_word_t))
  ) u_append_detach (
      .clk_i       (clk_i),
      .write_en_i  (append_valid_i),
      .write_addr_i(append_queue_i),
      .write_data_i(append_word),
      .read_en_i   (detach_valid_i),
      .read_addr_i (detach_queue_i),
      .read_data_o (detach_word_ram)
  );

  // Pop-side heads
  pbm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH(SLOT_BITS)
  ) u_head_pop (
      .clk_i       (clk_i),
      .write_en_i  (head_write),
      .write_addr_i(data_q.queue),
      .write_data_i(link_pop_data),
      .read_en_i   (pop_request),
      .read_addr_i (read_i.queue),
      .read_data_o (pop_head_ram)
  );

  pbm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH(SLOT_BITS)
  ) u_head_detach (
      .clk_i       (clk_i),
      .write_en_i  (head_write),
      .write_addr_i(data_q.queue),
      .write_data_i(link_pop_data),
      .read_en_i   (detach_valid_i),
      .read_addr_i (detach_queue_i),
      .read_data_o (detach_head_ram)
  );

  // Links
  pbm_ram_1r1w #(
      .DEPTH(CELL_SLOTS),
      .WIDTH(SLOT_BITS)
  ) u_link_pop (
      .clk_i       (clk_i),
      .write_en_i  (link_write),
      .write_addr_i(append_base.tail),
      .write_data_i(append_slot_i),
      .read_en_i   (read_q.valid && read_q.pop),
      .read_addr_i (read_slot),
      .read_data_o (link_pop_data)
  );

  pbm_ram_1r1w #(
      .DEPTH(CELL_SLOTS),
      .WIDTH(SLOT_BITS)
  ) u_link_reclaim (
      .clk_i       (clk_i),
      .write_en_i  (link_write),
      .write_addr_i(append_base.tail),
      .write_data_i(append_slot_i),
      .read_en_i   (walk_read),
      .read_addr_i (walk_slot),
      .read_data_o (link_reclaim_data)
  );

  // Look up the list flags
  typedef struct packed {
    logic nonempty;
    logic from_first;
  } list_flags_t;

  logic from_first_entries[MAX_QUEUES];
  logic nonempty_entries[MAX_QUEUES];
  list_flags_t flags_entries[MAX_QUEUES];
  logic read_from_first;
  logic lookup_nonempty;
  list_flags_t detach_flags;

  always_comb begin
    for (int queue = 0; queue < MAX_QUEUES; queue++) begin
      from_first_entries[queue] = from_first_q[queue];
      nonempty_entries[queue] = nonempty_q[queue];
      flags_entries[queue].nonempty = nonempty_q[queue];
      flags_entries[queue].from_first = from_first_q[queue];
    end
  end

  pbm_mux #(
      .T      (logic),
      .ENTRIES(MAX_QUEUES)
  ) u_read_from_first (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .entries_i(from_first_entries),
      .select_i (read_i.queue),
      .entry_o  (read_from_first)
  );

  pbm_mux #(
      .T      (list_flags_t),
      .ENTRIES(MAX_QUEUES)
  ) u_detach_flags (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .entries_i(flags_entries),
      .select_i (detach_queue_i),
      .entry_o  (detach_flags)
  );

  pbm_mux #(
      .T      (logic),
      .ENTRIES(MAX_QUEUES)
  ) u_lookup_nonempty (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .entries_i(nonempty_entries),
      .select_i (lookup_queue_i),
      .entry_o  (lookup_nonempty)
  );

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q          <= '0;
      from_first_q        <= '0;
      empty_q             <= 1'b1;
      append_last_valid_q <= 1'b0;
      head_last_valid_q   <= 1'b0;
      read_q              <= '0;
      data_q              <= '0;
      detach_pending_q    <= 1'b0;
      detach_first_q      <= 1'b0;
      walk_active_q       <= 1'b0;
      walk_chase_q        <= 1'b0;
    end else begin
      nonempty_q          <= nonempty_d;
      from_first_q        <= from_first_d;
      empty_q             <= ~|nonempty_q;
      append_last_valid_q <= append_valid_i;
      head_last_valid_q   <= head_write;

      // Advance the read pipeline
      read_q.valid        <= read_valid_i;
      if (read_valid_i) begin
        read_q.pop        <= pop_request;
        read_q.from_first <= read_from_first;
        read_q.queue      <= read_i.queue;
        read_q.slot       <= read_i.slot;
        read_q.free       <= read_i.free_slot;
      end
      data_q.valid <= read_q.valid;
      if (read_q.valid) begin
        data_q.pop   <= read_q.pop;
        data_q.last  <= pop_last;
        data_q.queue <= read_q.queue;
        data_q.slot  <= read_slot;
        data_q.free  <= read_q.free;
      end

      detach_pending_q <= detach_valid_i && detach_flags.nonempty && !clear_i;
      detach_first_q   <= detach_flags.from_first;

      // Reclaim one slot per cycle
      if (walk_active_q) begin
        walk_chase_q <= !walk_done;
        if (walk_done) begin
          walk_active_q <= 1'b0;
        end
      end
      if (detach_pending_q) begin
        walk_active_q <= 1'b1;
        walk_chase_q  <= 1'b0;
      end
      if (clear_i) begin
        walk_active_q <= 1'b0;
        walk_chase_q  <= 1'b0;
      end
    end
  end

  // Forwarding and walk registers
  // These flops are qualified by the valid flops above and need no reset.
  always_ff @(posedge clk_i) begin
    if (append_valid_i) begin
      append_last_queue_q <= append_queue_i;
      append_last_word_q  <= append_word;
      append_last_empty_q <= append_empty;
    end
    if (lookup_valid_i) begin
      lookup_nonempty_q <= lookup_nonempty;
    end
    if (head_write) begin
      head_last_queue_q <= data_q.queue;
      head_last_slot_q  <= link_pop_data;
    end
    if (detach_pending_q) begin
      walk_slot_q <= detach_head;
      walk_last_q <= detach_word_ram.tail;
    end
  end

  // Read results
  assign read_valid_o = data_q.valid;
  assign read_queue_o = data_q.queue;
  assign read_slot_o = data_q.slot;
  assign read_free_o = data_q.free;

  // Status
  assign watch_busy_o = (read_q.valid && (read_q.queue == watch_queue_i))
      || (data_q.valid && (data_q.queue == watch_queue_i));
  assign reclaim_idle_o = !walk_active_q && !detach_pending_q;
  // The reduction of the flags is registered, so an append of the previous
  // cycle is counted separately.
  assign empty_o = empty_q && !append_last_valid_q;
  assign busy_o = read_q.valid || data_q.valid;

  // Assertions
  `PBM_ASSERT_KNOWN(read_valid_known_a, read_valid_i)
  `PBM_ASSERT_KNOWN(append_valid_known_a, append_valid_i)
  `PBM_ASSERT_KNOWN(detach_known_a, detach_valid_i)
  `PBM_ASSERT_KNOWN(read_request_known_a, read_valid_i ? read_i : '0)
  `PBM_ASSERT(append_after_lookup_a, append_valid_i |-> $past(lookup_valid_i) && ($past
                                     (lookup_queue_i) == append_queue_i))
  `PBM_ASSERT_NEVER(pop_empty_list_a, read_q.valid && read_q.pop && !nonempty_q[read_q.queue])
  `PBM_ASSERT_NEVER(link_read_clash_a,
                    link_write && read_q.valid && read_q.pop && (append_base.tail == read_slot))
  `PBM_ASSERT_NEVER(reclaim_link_clash_a,
                    link_write && walk_read && (append_base.tail == walk_slot))
  `PBM_ASSERT_NEVER(detach_while_walking_a, detach_valid_i && !reclaim_idle_o)
`ifndef SYNTHESIS
  // A detached queue has no append or read under way
  logic detach_list_busy;
  assign detach_list_busy = (append_valid_i && (append_queue_i == detach_queue_i))
      || (append_last_valid_q && (append_last_queue_q == detach_queue_i))
      || (read_q.valid && (read_q.queue == detach_queue_i))
      || (data_q.valid && (data_q.queue == detach_queue_i));

  `PBM_ASSERT_NEVER(detach_list_busy_a, detach_valid_i && detach_list_busy)
`endif
  `PBM_ASSERT_NEVER(reclaim_into_list_a,
                    link_write && walk_active_q && (append_base.tail == walk_last_q))

endmodule
