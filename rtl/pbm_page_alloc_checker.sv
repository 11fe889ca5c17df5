// Page ownership checker for simulation

`include "pbm_assert.svh"

module pbm_page_alloc_checker
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic   alloc_valid_i,
    input page_t  alloc_page_i,
    input queue_t alloc_queue_i,

    input queue_t update_queue_i,
    input page_t  update_head_page_i,
    input page_t  update_tail_page_i,
    input logic   release_valid_i,
    input logic   consume_valid_i,
    input logic   append_valid_i,
    input logic   poison_valid_i,
    input page_t  poison_page_i,

    input logic        splice_valid_i,
    input queue_t      splice_queue_i,
    input logic        splice_live_i,
    input page_count_t splice_pages_i,
    input page_t       splice_head_page_i,
    input page_t       splice_tail_page_i,

    input logic  recycle_valid_i,
    input page_t recycle_page_i
);

  // Which queue owns each page, and which pages wait for their reads
  int page_owner_q[NUM_PAGES];
  int queue_pages_q[MAX_QUEUES];
  logic page_waiting_q[NUM_PAGES];
  logic splice_chain_waiting_q;

  logic alloc_owned;
  logic release_foreign;
  logic consume_foreign;
  logic append_foreign;
  logic poison_free;
  logic splice_miscount;
  logic release_twice;
  logic recycle_idle;
  logic alloc_waiting;
  logic splice_waiting;

  // Check each event against the owners
  assign alloc_owned = alloc_valid_i && (page_owner_q[alloc_page_i] >= 0);
  assign release_foreign = release_valid_i
      && (page_owner_q[update_head_page_i] != 32'(update_queue_i));
  assign consume_foreign = consume_valid_i
      && (page_owner_q[update_head_page_i] != 32'(update_queue_i));
  assign append_foreign = append_valid_i
      && (page_owner_q[update_tail_page_i] != 32'(update_queue_i));
  assign poison_free = poison_valid_i && (page_owner_q[poison_page_i] < 0);
  assign splice_miscount = splice_valid_i
      && (queue_pages_q[splice_queue_i] != (splice_live_i ? 32'(splice_pages_i) : 0));
  assign release_twice = release_valid_i && !clear_i && page_waiting_q[update_head_page_i];
  assign recycle_idle = recycle_valid_i && !page_waiting_q[recycle_page_i];
  assign alloc_waiting = alloc_valid_i && page_waiting_q[alloc_page_i];
  assign splice_waiting = splice_valid_i && splice_live_i
      && (page_waiting_q[splice_head_page_i] || page_waiting_q[splice_tail_page_i]);

  // Track waiting pages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int page = 0; page < NUM_PAGES; page++) begin
        page_waiting_q[page] <= 1'b0;
      end
      splice_chain_waiting_q <= 1'b0;
    end else if (clear_i) begin
      for (int page = 0; page < NUM_PAGES; page++) begin
        page_waiting_q[page] <= 1'b0;
      end
      splice_chain_waiting_q <= 1'b0;
    end else begin
      if (release_valid_i) begin
        page_waiting_q[update_head_page_i] <= 1'b1;
      end
      if (recycle_valid_i) begin
        page_waiting_q[recycle_page_i] <= 1'b0;
      end

      // Check every page the splice frees against the queue
      splice_chain_waiting_q <= 1'b0;
      if (splice_valid_i) begin
        for (int page = 0; page < NUM_PAGES; page++) begin
          if ((page_owner_q[page] == 32'(splice_queue_i)) && page_waiting_q[page]) begin
            splice_chain_waiting_q <= 1'b1;
          end
        end
      end
    end
  end

  // Track owners
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int page = 0; page < NUM_PAGES; page++) begin
        page_owner_q[page] <= -1;
      end
      for (int queue = 0; queue < MAX_QUEUES; queue++) begin
        queue_pages_q[queue] <= 0;
      end
    end else if (clear_i) begin
      for (int page = 0; page < NUM_PAGES; page++) begin
        page_owner_q[page] <= -1;
      end
      for (int queue = 0; queue < MAX_QUEUES; queue++) begin
        queue_pages_q[queue] <= 0;
      end
    end else begin
      if (alloc_valid_i) begin
        page_owner_q[alloc_page_i]   <= 32'(alloc_queue_i);
        queue_pages_q[alloc_queue_i] <= queue_pages_q[alloc_queue_i] + 1;
      end
      if (release_valid_i) begin
        page_owner_q[update_head_page_i] <= -1;
        queue_pages_q[update_queue_i] <= queue_pages_q[update_queue_i] - 1;
      end
      if (splice_valid_i) begin
        queue_pages_q[splice_queue_i] <= 0;
        for (int page = 0; page < NUM_PAGES; page++) begin
          if (page_owner_q[page] == 32'(splice_queue_i)) begin
            page_owner_q[page] <= -1;
          end
        end
      end
    end
  end

  `PBM_ASSERT_NEVER(alloc_owned_a, alloc_owned)
  `PBM_ASSERT_NEVER(release_foreign_a, release_foreign)
  `PBM_ASSERT_NEVER(consume_foreign_a, consume_foreign)
  `PBM_ASSERT_NEVER(append_foreign_a, append_foreign)
  `PBM_ASSERT_NEVER(poison_free_a, poison_free)
  `PBM_ASSERT_NEVER(splice_count_a, splice_miscount)
  `PBM_ASSERT_NEVER(release_twice_a, release_twice)
  `PBM_ASSERT_NEVER(recycle_idle_a, recycle_idle)
  `PBM_ASSERT_NEVER(alloc_waiting_a, alloc_waiting)
  `PBM_ASSERT_NEVER(splice_waiting_a, splice_waiting)
  `PBM_ASSERT_NEVER(splice_chain_waiting_a, splice_chain_waiting_q)

endmodule
