// Free pages, prefetch and page counts

`include "pbm_assert.svh"

module pbm_page_free_list
  import pbm_pkg::*;
  import pbm_page_pkg::*;
#(
    parameter  int unsigned RELEASE_ENTRIES    = 128,
    localparam int unsigned RELEASE_COUNT_BITS = $clog2(RELEASE_ENTRIES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input page_count_t page_limit_i,
    input logic        clear_i,

    output logic  limit_reached_o,
    output logic  page_available_o,
    input  logic  allocate_i,
    output page_t new_page_o,

    input  logic                           release_i,
    input  logic  [RELEASE_COUNT_BITS-1:0] release_count_i,
    input  logic                           release_valid_i,
    input  logic                           release_reached_i,
    input  page_t                          release_page_i,
    output logic                           recycle_o,
    output logic                           recycle_to_list_o,

    input  logic  lookup_link_read_i,
    input  logic  link_write_busy_i,
    input  page_t link_next_i,
    output logic  refill_o,
    output logic  refill_pending_o,
    output page_t free_head_o,

    input  splice_step_e splice_i,
    input  logic         splice_live_i,
    input  page_t        splice_head_page_i,
    input  page_count_t  splice_pages_i,
    output logic         settled_o,

    output page_count_t free_pages_o,
    output logic        pages_exhausted_o,
    output logic        idle_o
);

  localparam int unsigned PREFETCH_PAGES = 2;
  localparam int unsigned PREFETCH_COUNT_BITS = $clog2(PREFETCH_PAGES + 1);
  localparam page_count_t ALL_PAGES = page_count_t'(NUM_PAGES);

  page_count_t                           region_d;
  page_count_t                           region_q;
  logic                                  below_limit;
  logic                                  page_source;
  page_count_t                           never_used_d;
  page_count_t                           never_used_q;
  logic                                  fresh;
  page_t                                 free_head_d;
  page_t                                 free_head_q;
  page_count_t                           list_count_d;
  page_count_t                           list_count_q;
  page_count_t                           in_use_d;
  page_count_t                           in_use_q;
  page_count_t                           taken_d;
  page_count_t                           taken_q;
  logic                                  refill;
  logic                                  refill_pending_q;
  logic                                  prefetch_push;
  page_t                                 prefetch_push_page;
  logic                                  prefetch_ready;
  logic                                  prefetch_valid;
  page_t                                 prefetch_page;
  logic        [PREFETCH_COUNT_BITS-1:0] prefetch_count;
  logic                                  exhausted_q;
  page_count_t                           free_pages_q;
  page_count_t                           pages_taken;
  logic                                  splice_busy;
  logic                                  splice_free;
  logic                                  recycle_ok;
  logic                                  recycle;
  logic                                  recycle_to_prefetch;
  logic                                  recycle_to_list;

  // Take the region at the clear
  // PAGE_LIMIT changes only through a clear, which also empties the list and
  // restarts the never-used count, so no page at or above the limit is ever
  // handed out.
  assign region_d = clear_i ? ((page_limit_i > ALL_PAGES) ? ALL_PAGES : page_limit_i) : region_q;

  // Offer a page
  // Pages on chains and pages waiting for reads are both taken. Their sum is
  // kept in its own register, because the limit compare feeds the page take
  // and through it the link RAM read address.
  assign pages_taken = taken_q;
  assign below_limit = pages_taken < region_q;
  assign fresh = never_used_q != region_q;
  assign page_source = fresh || prefetch_valid;
  assign limit_reached_o = !below_limit;
  assign page_available_o = below_limit && page_source;
  assign new_page_o = fresh ? page_t'(never_used_q) : prefetch_page;

  assign splice_busy = (splice_i == SPLICE_READ) || (splice_i == SPLICE_WRITE);
  assign splice_free = (splice_i == SPLICE_WRITE) && splice_live_i;

  // Return waiting pages to the free list
  // A page whose reads are done goes to the prefetch while it has room, and
  // otherwise onto the list in a cycle with the link RAM write port free.
  // Neither touches the list head that a refill or the splice is using.
  assign recycle_ok = release_valid_i && release_reached_i && !splice_busy && !clear_i;
  assign recycle_to_prefetch = recycle_ok && prefetch_ready;
  assign recycle_to_list = recycle_ok && !prefetch_ready && !link_write_busy_i && !refill_pending_q;
  assign recycle = recycle_to_prefetch || recycle_to_list;
  assign recycle_o = recycle;
  assign recycle_to_list_o = recycle_to_list;

  // Refill the prefetch from the list
  // A refill pops the list head and reads its link to find the next one. It
  // takes a cycle in which no request reads the link RAM, no waiting page is
  // returned and no refill is pending, so the list head it reads is always in
  // flops.
  assign refill = (list_count_q != '0) && prefetch_ready && !lookup_link_read_i && !recycle
      && !refill_pending_q && !splice_busy && !clear_i;
  assign prefetch_push = (refill || recycle_to_prefetch) && !clear_i;
  assign prefetch_push_page = recycle_to_prefetch ? release_page_i : free_head_q;
  assign refill_o = refill;
  assign refill_pending_o = refill_pending_q;
  assign free_head_o = free_head_q;

  pbm_fifo #(
      .T    (page_t),
      .DEPTH(PREFETCH_PAGES)
  ) u_prefetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(prefetch_push),
      .push_ready_o(prefetch_ready),
      .push_data_i (prefetch_push_page),
      .pop_valid_o (prefetch_valid),
      .pop_ready_i (allocate_i && !fresh && !clear_i),
      .pop_data_o  (prefetch_page),
      .count_o     (prefetch_count)
  );

  // Let the splice finish once the prefetch is refilled from the longer list
  assign settled_o = (!prefetch_ready || (list_count_q == '0)) && !refill_pending_q;

  // Count pages
  always_comb begin
    never_used_d = never_used_q;
    free_head_d = refill_pending_q ? link_next_i : free_head_q;
    list_count_d = list_count_q;
    in_use_d = in_use_q;
    taken_d = taken_q;
    if (allocate_i) begin
      in_use_d = in_use_d + 1'b1;
      taken_d  = taken_d + 1'b1;
      if (fresh) begin
        never_used_d = never_used_q + 1'b1;
      end
    end
    if (release_i) begin
      in_use_d = in_use_d - 1'b1;
    end
    if (recycle) begin
      taken_d = taken_d - 1'b1;
    end
    if (recycle_to_list) begin
      free_head_d  = release_page_i;
      list_count_d = list_count_d + 1'b1;
    end
    if (refill) begin
      list_count_d = list_count_d - 1'b1;
    end
    if (splice_free) begin
      free_head_d  = splice_head_page_i;
      list_count_d = list_count_d + splice_pages_i;
      in_use_d     = in_use_d - splice_pages_i;
      taken_d      = taken_d - splice_pages_i;
    end
    if (clear_i) begin
      never_used_d = '0;
      list_count_d = '0;
      in_use_d     = '0;
      taken_d      = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      never_used_q     <= '0;
      free_head_q      <= '0;
      list_count_q     <= '0;
      in_use_q         <= '0;
      taken_q          <= '0;
      refill_pending_q <= 1'b0;
      exhausted_q      <= 1'b0;
      free_pages_q     <= ALL_PAGES;
      region_q         <= ALL_PAGES;
    end else begin
      never_used_q     <= never_used_d;
      free_head_q      <= free_head_d;
      list_count_q     <= list_count_d;
      in_use_q         <= in_use_d;
      taken_q          <= taken_d;
      refill_pending_q <= refill;
      region_q         <= region_d;
      exhausted_q      <= pages_taken >= region_q;
      free_pages_q     <= region_q - pages_taken;
    end
  end

  assign free_pages_o = free_pages_q;
  assign pages_exhausted_o = exhausted_q;
  assign idle_o = !refill_pending_q && (in_use_q == '0);

  // Assertions
`ifndef SYNTHESIS
  int unsigned pages_free;

  assign pages_free = 32'(region_q - never_used_q) + 32'(list_count_q) + 32'(prefetch_count);

  `PBM_ASSERT_NEVER(recycle_refill_clash_a, recycle && refill)
  `PBM_ASSERT_NEVER(list_head_pending_a,
                    refill_pending_q && (recycle_to_list || (splice_i == SPLICE_WRITE)))
  `PBM_ASSERT(in_use_range_a, in_use_q <= ALL_PAGES)
  `PBM_ASSERT(taken_sum_a, taken_q == in_use_q + page_count_t'(release_count_i))
  `PBM_ASSERT(pages_conserved_a, 32'(in_use_q) + 32'(release_count_i) + pages_free == 32'(region_q))
  `PBM_ASSERT(region_range_a, region_q <= ALL_PAGES)
  `PBM_ASSERT_NEVER(page_outside_region_a, allocate_i && (32'(new_page_o) >= 32'(region_q)))
`endif

endmodule
