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

    // Detach by a flush
    input  logic        detach_en_i,
    input  queue_t      detach_queue_i,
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

  slot_t head_q[MAX_QUEUES];
  slot_t tail_q[MAX_QUEUES];
  slot_count_t count_q[MAX_QUEUES];
  logic [MAX_QUEUES-1:0] head_short_q;

  logic apply_valid_d;
  logic apply_valid_q;
  queue_t apply_queue_q;
  logic apply_bank_q;
  slot_t link_next;

  slot_count_t pop_count;
  slot_count_t pop_count_next;
  slot_count_t append_count;
  slot_count_t append_base;
  slot_count_t append_count_next;
  logic same_queue;
  logic append_to_empty;

  // Pop with forwarding
  // The next pointer of a pop reaches the head flops one cycle later, so a
  // pop of the same queue in that cycle takes it straight from the RAM.
  assign link_next = link_data_i[apply_bank_q];
  assign pop_count = count_q[pop_queue_i];
  assign pop_count_next = pop_count - 1'b1;
  assign pop_ready_o = pop_count != '0;
  assign pop_slot_o = (apply_valid_q && (apply_queue_q == pop_queue_i)) ? link_next :
      head_q[pop_queue_i];

  // Read the next pointer only while the list continues
  assign link_read_en_o = pop_en_i && (pop_count > slot_count_t'(1));
  assign link_read_slot_o = pop_slot_o;
  assign apply_valid_d = link_read_en_o && !clear_i;

  // Link appends
  // A pop that takes the last slot in the cycle of an append to the same
  // queue leaves an empty list, so the append sets the head directly and
  // the link of the departing slot is never needed.
  assign append_count = count_q[append_queue_i];
  assign same_queue = pop_en_i && (pop_queue_i == append_queue_i);
  assign append_base = append_count - slot_count_t'(same_queue);
  assign append_to_empty = append_base == '0;
  assign append_count_next = append_base + slot_count_t'(append_cells_i);

  assign link_write_en_o = append_en_i && !append_to_empty;
  assign link_write_slot_o = tail_q[append_queue_i];
  assign link_write_data_o = append_first_i;

  // Read out a detached list
  assign detach_head_o = head_q[detach_queue_i];
  assign detach_tail_o = tail_q[detach_queue_i];
  assign detach_count_o = count_q[detach_queue_i];

  // Update the counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < MAX_QUEUES; q++) begin
        count_q[q] <= '0;
      end
    end else begin
      for (int q = 0; q < MAX_QUEUES; q++) begin
        if (clear_i || (detach_en_i && (detach_queue_i == queue_t'(q)))) begin
          count_q[q] <= '0;
        end else if (append_en_i && (append_queue_i == queue_t'(q))) begin
          count_q[q] <= append_count_next;
        end else if (pop_en_i && (pop_queue_i == queue_t'(q))) begin
          count_q[q] <= pop_count_next;
        end
      end
    end
  end

  // Pointers are qualified by the counts
  always_ff @(posedge clk_i) begin
    for (int q = 0; q < MAX_QUEUES; q++) begin
      if (append_en_i && append_to_empty && (append_queue_i == queue_t'(q))) begin
        head_q[q] <= append_first_i;
      end else if (apply_valid_q && (apply_queue_q == queue_t'(q))) begin
        head_q[q] <= link_next;
      end
      if (append_en_i && (append_queue_i == queue_t'(q))) begin
        tail_q[q] <= append_last_i;
      end
    end
  end

  // Track the pending next pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_valid_q <= 1'b0;
      apply_queue_q <= '0;
      apply_bank_q  <= 1'b0;
    end else begin
      apply_valid_q <= apply_valid_d;
      if (link_read_en_o) begin
        apply_queue_q <= pop_queue_i;
        apply_bank_q  <= pop_slot_o[0];
      end
    end
  end

  // Flag short heads in low-latency mode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_short_q <= '0;
    end else begin
      for (int q = 0; q < MAX_QUEUES; q++) begin
        head_short_q[q] <= ((QUEUE_BITS + 1)'(q) < num_queues_i) && (count_q[q] < head_target_i);
      end
    end
  end

  assign head_short_o = head_short_q;

  // Assertions
  `PBM_ASSERT_NEVER(pop_empty_a, pop_en_i && (pop_count == '0))
  `PBM_ASSERT_NEVER(append_cells_zero_a, append_en_i && (append_cells_i == '0))
  `PBM_ASSERT_NEVER(
      append_overflow_a,
      append_en_i && (slot_count_t'(append_cells_i) > slot_count_t'(CELL_SLOTS) - append_base))
  `PBM_ASSERT_NEVER(detach_pop_a, detach_en_i && pop_en_i && (pop_queue_i == detach_queue_i))
  `PBM_ASSERT_NEVER(detach_append_a,
                    detach_en_i && append_en_i && (append_queue_i == detach_queue_i))
  `PBM_ASSERT_NEVER(detach_apply_a,
                    detach_en_i && apply_valid_q && (apply_queue_q == detach_queue_i))
  `PBM_ASSERT_NEVER(pop_during_clear_a, clear_i && (pop_en_i || append_en_i || apply_valid_q))

endmodule
