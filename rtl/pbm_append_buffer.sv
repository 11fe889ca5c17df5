// Ordered head append buffer

`include "pbm_assert.svh"

module pbm_append_buffer
  import pbm_pkg::*;
#(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned RESERVE = 16,
    parameter int unsigned BLOCK_ENTRIES = 8,
    localparam int unsigned INDEX_BITS = $clog2(ENTRIES),
    localparam type index_t = logic [INDEX_BITS-1:0],
    localparam type count_t = logic [INDEX_BITS:0],
    localparam type record_t = logic [WRITE_INDEX_BITS-1:0]
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic         alloc_valid_i,
    input  append_kind_e alloc_kind_i,
    input  queue_t       alloc_queue_i,
    input  count_t       alloc_cells_i,
    input  logic         alloc_grantless_i,
    input  logic         alloc_copy_i,
    input  record_t      alloc_record_i,
    output index_t       alloc_base_o,
    output count_t       free_o,
    output count_t       spare_o,

    input logic       cell_valid_i,
    input index_t     cell_index_i,
    input tag_t       cell_tag_i,
    input cell_data_t cell_data_i,

    input logic        block_valid_i,
    input index_t      block_index_i,
    input page_t       block_page_i,
    input page_block_t block_block_i,
    input logic        block_poison_i,

    input  logic       [WRITE_RECORDS-1:0] record_filled_i,
    output logic                           copy_valid_o,
    output record_t                        copy_record_o,
    output beat_t                          copy_beat_o,
    input  logic                           copy_ready_i,
    output logic                           copy_hold_o,
    input  tag_t                           copy_tag_i,
    input  cell_data_t                     copy_data_i,

    output logic         append_valid_o,
    input  logic         append_ready_i,
    output head_append_t append_o,
    output index_t       append_index_o,
    output logic         append_copy_o,
    output record_t      append_record_o,
    output beat_t        append_beat_o,

    output logic   grantless_done_valid_o,
    output queue_t grantless_done_queue_o,

    output logic    claim_done_valid_o,
    output record_t claim_done_index_o,

    input  queue_t match_queue_i,
    output logic   match_o,
    output logic   empty_o
);

  localparam int unsigned WORD_BITS = TAG_BITS + CELL_BITS;
  localparam int unsigned BLOCK_COUNT_BITS = $clog2(BLOCK_ENTRIES + 1);

  typedef logic [BLOCK_COUNT_BITS-1:0] block_count_t;

  // A block reservation waiting to leave
  typedef struct packed {
    index_t index;
    queue_t queue;
  } pending_block_t;

  // Entry state
  logic [ENTRIES-1:0] used_q;
  logic [ENTRIES-1:0] filled_q;
  logic [ENTRIES-1:0] sent_q;
  logic [ENTRIES-1:0] block_kind_q;
  logic [ENTRIES-1:0] grantless_q;
  logic [ENTRIES-1:0] last_q;
  logic [ENTRIES-1:0] copy_q;
  record_t record_q[ENTRIES];
  beat_t beat_q[ENTRIES];
  queue_t queue_q[ENTRIES];
  page_t page_q[ENTRIES];
  page_block_t block_q[ENTRIES];
  logic [ENTRIES-1:0] poison_q;
  logic [ENTRIES-1:0] in_range;
  index_t alloc_last;
  count_t spare_d;
  index_t offset[ENTRIES];
  logic [ENTRIES-1:0] queue_match;

  // Ring and output register
  index_t tail_q;
  index_t head_q;
  count_t count_d;
  count_t count_q;
  count_t free_q;
  count_t spare_q;
  logic out_valid_q;
  index_t out_index_q;
  logic out_block_q;
  logic out_grantless_q;
  logic out_last_q;
  logic out_copy_q;
  record_t out_record_q;
  beat_t out_beat_q;
  queue_t out_queue_q;
  page_t out_page_q;
  page_block_t out_block_index_q;
  logic out_poison_q;
  logic fire;
  logic out_free;
  logic head_block;
  logic head_copy;
  logic copy_filled;
  logic load;
  logic skip;
  index_t head_next;
  logic step_over;
  logic out_gap_q;
  count_t released;
  logic [WORD_BITS-1:0] read_word;

  // Block reservations
  logic block_push;
  logic block_push_ready;
  pending_block_t block_entry;
  logic block_pending;
  pending_block_t block_oldest;
  block_count_t block_count;
  logic block_full_d;
  index_t head_offset[ENTRIES];
  index_t block_offset;
  logic [ENTRIES-1:0] block_wait;
  logic block_checked_q;
  logic block_blocked_q;
  logic block_go;

  // Mark the entries of a new allocation
  assign alloc_last = tail_q + index_t'(alloc_cells_i - 1'b1);

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      offset[i]   = index_t'(i) - tail_q;
      in_range[i] = {1'b0, offset[i]} < alloc_cells_i;
    end
  end

  // Queue block reservations in allocation order
  // Each reservation also keeps its ring entry, so the ring indices, the
  // fills and the free count work as for a cell. The reservation leaves from
  // this FIFO and the ring head later steps over its entry.
  assign block_push  = alloc_valid_i && alloc_kind_i == APPEND_BLOCK && !clear_i;
  assign block_entry = '{index: tail_q, queue: alloc_queue_i};

  pbm_fifo #(
      .T    (pending_block_t),
      .DEPTH(BLOCK_ENTRIES)
  ) u_blocks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(block_push),
      .push_ready_o(block_push_ready),
      .push_data_i (block_entry),
      .pop_valid_o (block_pending),
      .pop_ready_i (block_go),
      .pop_data_o  (block_oldest),
      .count_o     (block_count)
  );

  // Check the oldest reservation against older ring entries of its queue
  // The compare is registered. The older entries can only leave, never
  // arrive, so a result one cycle old may hold a reservation back but never
  // lets it pass. A result is used only for the reservation it was taken for.
  assign block_offset = block_oldest.index - head_q;

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      head_offset[i] = index_t'(i) - head_q;
      block_wait[i] = used_q[i] && !block_kind_q[i] && head_offset[i] < block_offset
          && queue_q[i] == block_oldest.queue;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_checked_q <= 1'b0;
      block_blocked_q <= 1'b0;
    end else begin
      block_checked_q <= block_pending && !block_go && !clear_i;
      block_blocked_q <= |block_wait;
    end
  end

  // Free entries, and those beyond a reserve, are registered from the next
  // count, so they are exact in every cycle.
  // No entry is offered while the reservation FIFO is full, because a
  // block reservation takes one entry of each.
  assign released = (fire && !out_block_q) ? count_t'(out_gap_q) + 1'b1 : '0;
  assign count_d = count_q + (alloc_valid_i ? alloc_cells_i : '0) - released - count_t'(skip);
  assign spare_d = (count_d < count_t'(ENTRIES - RESERVE))
      ? count_t'(ENTRIES - RESERVE) - count_d : '0;
  assign block_full_d = block_count + block_count_t'(block_push) - block_count_t'(block_go)
      == block_count_t'(BLOCK_ENTRIES);

  // Pick the next append
  // A filled reservation goes ahead of the ring head. The ring head waits at
  // a reservation that has not left, and steps over one whose append has been
  // taken, in the same cycle as it loads the entry before it. A stepped-over
  // entry is freed with the older entry in the output register, so the
  // entries in use stay contiguous from the oldest one to the tail. The head
  // steps on its own only while the output register holds no older ring entry.
  // An entry stays in use until its append is taken, so its index is not
  // handed out again while it sits in the output register. A claimed cell
  // is read from the copy buffer once its whole block is there, and the
  // copy buffer keeps the word in its RAM output until the append is taken.
  assign fire = out_valid_q && append_ready_i;
  assign out_free = !out_valid_q || fire;
  assign block_go = out_free && block_pending && block_checked_q && !block_blocked_q
      && filled_q[block_oldest.index];
  assign head_block = block_kind_q[head_q];
  assign head_copy = copy_q[head_q];
  assign copy_filled = record_filled_i[record_q[head_q]];
  assign copy_valid_o = out_free && !block_go && used_q[head_q] && head_copy && copy_filled;
  assign copy_record_o = record_q[head_q];
  assign copy_beat_o = beat_q[head_q];
  assign copy_hold_o = out_valid_q && out_copy_q && !fire;
  assign load = out_free && !block_go && used_q[head_q] && !head_block
      && (head_copy ? copy_filled && copy_ready_i : filled_q[head_q]);
  assign skip = used_q[head_q] && head_block && sent_q[head_q]
      && (!out_valid_q || out_block_q || fire);
  assign head_next = head_q + 1'b1;
  assign step_over = load && used_q[head_next] && block_kind_q[head_next] && sent_q[head_next];

  pbm_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(WORD_BITS)
  ) u_cells (
      .clk_i       (clk_i),
      .write_en_i  (cell_valid_i),
      .write_addr_i(cell_index_i),
      .write_data_i({cell_tag_i, cell_data_i}),
      .read_en_i   (load && !head_copy),
      .read_addr_i (head_q),
      .read_data_o (read_word)
  );

  // Entry flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      filled_q <= '0;
      sent_q   <= '0;
    end else if (clear_i) begin
      used_q   <= '0;
      filled_q <= '0;
      sent_q   <= '0;
    end else begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        if (alloc_valid_i && in_range[i]) begin
          used_q[i]   <= 1'b1;
          filled_q[i] <= 1'b0;
          sent_q[i]   <= 1'b0;
        end
      end
      if (cell_valid_i) begin
        filled_q[cell_index_i] <= 1'b1;
      end
      if (block_valid_i) begin
        filled_q[block_index_i] <= 1'b1;
      end
      if (fire && out_block_q) begin
        sent_q[out_index_q] <= 1'b1;
      end
      if (fire && !out_block_q) begin
        used_q[out_index_q] <= 1'b0;
      end
      if (skip) begin
        used_q[head_q] <= 1'b0;
      end
      if (step_over) begin
        used_q[head_next] <= 1'b0;
      end
    end
  end

  // Entry fields
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (alloc_valid_i && in_range[i]) begin
        block_kind_q[i] <= alloc_kind_i == APPEND_BLOCK;
        queue_q[i] <= alloc_queue_i;
        grantless_q[i] <= alloc_grantless_i;
        last_q[i] <= index_t'(i) == alloc_last;
        copy_q[i] <= alloc_copy_i;
        record_q[i] <= alloc_record_i;
        beat_q[i] <= beat_t'(offset[i]);
      end
    end
    if (block_valid_i) begin
      page_q[block_index_i]   <= block_page_i;
      block_q[block_index_i]  <= block_block_i;
      poison_q[block_index_i] <= block_poison_i;
    end
  end

  // Ring pointers and output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q            <= '0;
      head_q            <= '0;
      count_q           <= '0;
      free_q            <= count_t'(ENTRIES);
      spare_q           <= count_t'(ENTRIES - RESERVE);
      out_valid_q       <= 1'b0;
      out_gap_q         <= 1'b0;
      out_index_q       <= '0;
      out_block_q       <= 1'b0;
      out_grantless_q   <= 1'b0;
      out_last_q        <= 1'b0;
      out_copy_q        <= 1'b0;
      out_record_q      <= '0;
      out_beat_q        <= '0;
      out_queue_q       <= '0;
      out_page_q        <= '0;
      out_block_index_q <= '0;
      out_poison_q      <= 1'b0;
    end else if (clear_i) begin
      tail_q      <= '0;
      head_q      <= '0;
      count_q     <= '0;
      free_q      <= count_t'(ENTRIES);
      spare_q     <= count_t'(ENTRIES - RESERVE);
      out_valid_q <= 1'b0;
      out_gap_q   <= 1'b0;
    end else begin
      if (alloc_valid_i) begin
        tail_q <= tail_q + index_t'(alloc_cells_i);
      end
      if (load || skip) begin
        head_q <= head_next + index_t'(step_over);
      end
      count_q <= count_d;
      free_q  <= block_full_d ? '0 : count_t'(ENTRIES) - count_d;
      spare_q <= spare_d;
      if (block_go) begin
        out_valid_q       <= 1'b1;
        out_gap_q         <= 1'b0;
        out_index_q       <= block_oldest.index;
        out_block_q       <= 1'b1;
        out_grantless_q   <= 1'b0;
        out_last_q        <= 1'b1;
        out_copy_q        <= 1'b0;
        out_record_q      <= '0;
        out_beat_q        <= '0;
        out_queue_q       <= block_oldest.queue;
        out_page_q        <= page_q[block_oldest.index];
        out_block_index_q <= block_q[block_oldest.index];
        out_poison_q      <= poison_q[block_oldest.index];
      end else if (load) begin
        out_valid_q     <= 1'b1;
        out_gap_q       <= step_over;
        out_index_q     <= head_q;
        out_block_q     <= 1'b0;
        out_grantless_q <= grantless_q[head_q];
        out_last_q      <= last_q[head_q];
        out_copy_q      <= head_copy;
        out_record_q    <= record_q[head_q];
        out_beat_q      <= beat_q[head_q];
        out_queue_q     <= queue_q[head_q];
      end else if (fire) begin
        out_valid_q <= 1'b0;
        out_gap_q   <= 1'b0;
      end
    end
  end

  // Output
  // A block reservation carries no tag or data.
  assign append_valid_o = out_valid_q;
  assign append_o = '{
          kind: out_block_q ? APPEND_BLOCK : APPEND_CELL,
          queue: out_queue_q,
          page: out_block_q ? out_page_q : '0,
          block: out_block_q ? out_block_index_q : '0,
          poison: out_block_q && out_poison_q,
          tag: out_block_q ? '0 : (out_copy_q ? copy_tag_i : read_word[CELL_BITS+:TAG_BITS]),
          data: out_block_q ? '0 : (out_copy_q ? copy_data_i : read_word[0+:CELL_BITS])
      };
  assign append_index_o = out_index_q;
  assign append_copy_o = out_copy_q;
  assign append_record_o = out_record_q;
  assign append_beat_o = out_beat_q;
  assign grantless_done_valid_o = fire && out_grantless_q && out_last_q;
  assign grantless_done_queue_o = out_queue_q;
  assign claim_done_valid_o = fire && out_copy_q && out_last_q;
  assign claim_done_index_o = out_record_q;

  // Flush match
  // A reservation whose append has been taken keeps its entry until the ring
  // head steps over it, but no longer counts as pending.
  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      queue_match[i] = used_q[i] && !sent_q[i] && queue_q[i] == match_queue_i;
    end
  end

  assign match_o = |queue_match;
  assign empty_o = count_q == '0;
  assign alloc_base_o = tail_q;
  assign free_o = free_q;
  assign spare_o = spare_q;

  // Assertions
  logic   cell_fill_bad;
  logic   block_fill_bad;
  logic   block_entry_bad;
  logic   out_ring_entry;
  logic   block_full;
  count_t ring_span;
  index_t oldest;

  assign cell_fill_bad = cell_valid_i && (!used_q[cell_index_i] || filled_q[cell_index_i]
      || block_kind_q[cell_index_i] || copy_q[cell_index_i]);
  assign block_fill_bad = block_valid_i && (!used_q[block_index_i] || filled_q[block_index_i]
      || !block_kind_q[block_index_i]);
  assign block_entry_bad = block_pending && (!used_q[block_oldest.index]
      || !block_kind_q[block_oldest.index] || sent_q[block_oldest.index]
      || queue_q[block_oldest.index] != block_oldest.queue);
  assign out_ring_entry = out_valid_q && !out_block_q;
  assign ring_span = count_q - (out_ring_entry ? count_t'(out_gap_q) + 1'b1 : '0);
  assign oldest = out_ring_entry ? out_index_q : head_q;
  assign block_full = block_count == block_count_t'(BLOCK_ENTRIES);

  `PBM_ASSERT_NEVER(alloc_overflow_a, alloc_valid_i && alloc_cells_i > free_o)
  `PBM_ASSERT_NEVER(alloc_empty_a, alloc_valid_i && alloc_cells_i == '0)
  `PBM_ASSERT_NEVER(copy_block_a, alloc_valid_i && alloc_copy_i && alloc_kind_i == APPEND_BLOCK)
  `PBM_ASSERT_NEVER(copy_grantless_a, alloc_valid_i && alloc_copy_i && alloc_grantless_i)
  `PBM_ASSERT_NEVER(block_shape_a,
                    block_push && (alloc_cells_i != count_t'(1) || alloc_grantless_i))
  `PBM_ASSERT_NEVER(block_overflow_a, block_push && !block_push_ready)
  `PBM_ASSERT_NEVER(cell_fill_a, cell_fill_bad)
  `PBM_ASSERT_NEVER(block_fill_a, block_fill_bad)
  `PBM_ASSERT_NEVER(fill_collision_a,
                    cell_valid_i && block_valid_i && cell_index_i == block_index_i)
  `PBM_ASSERT_NEVER(block_entry_a, block_entry_bad)
  `PBM_ASSERT_NEVER(block_order_a, block_go && |block_wait)
  `PBM_ASSERT(block_ahead_a, !block_pending || {1'b0, block_offset} < ring_span)
  `PBM_ASSERT(out_behind_head_a,
              !out_ring_entry || out_index_q == head_q - 1'b1 - index_t'(out_gap_q))
  `PBM_ASSERT(count_span_a, index_t'(count_q) == tail_q - oldest)
  `PBM_ASSERT_NEVER(gap_without_entry_a, out_gap_q && !out_ring_entry)
  `PBM_ASSERT(count_range_a, count_q <= count_t'(ENTRIES))
  `PBM_ASSERT(free_exact_a, free_q == (block_full ? '0 : count_t'(ENTRIES) - count_q))
  `PBM_ASSERT_STABLE(append_stable_a, append_valid_o, append_ready_i, append_o)
  `PBM_ASSERT_KNOWN(append_valid_known_a, append_valid_o)
  `PBM_COVER(block_bypass_c, block_go && block_oldest.index != head_q)
  `PBM_COVER(block_full_c, block_full)
  `PBM_COVER(step_over_c, step_over)

endmodule
