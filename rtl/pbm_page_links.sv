// Page link RAM and its port selection

`include "pbm_assert.svh"

module pbm_page_links
  import pbm_pkg::*;
  import pbm_page_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic  lookup_read_i,
    input page_t lookup_page_i,
    input logic  refill_i,
    input page_t free_head_i,

    input logic       update_write_i,
    input page_t      update_page_i,
    input page_link_t update_data_i,
    input logic       init_valid_i,
    input page_t      init_page_i,
    input logic       splice_write_i,
    input logic       splice_live_i,
    input page_t      splice_tail_page_i,
    input logic       recycle_i,
    input page_t      recycle_page_i,

    output page_link_t link_word_o
);

  logic       link_read;
  page_t      link_read_page;
  page_link_t link_ram;
  logic       link_write;
  page_t      link_write_page;
  page_link_t link_write_data;
  logic       ram_write_q;
  page_t      ram_write_page_q;
  page_link_t ram_write_data_q;
  logic       lookup_hit;
  logic       refill_hit;
  logic       read_hit_new;
  logic       read_hit_old;
  logic       link_hit_q;
  page_link_t link_hit_word_q;

  // Select the read
  // Request lookups and refills share the read port.
  assign link_read = lookup_read_i || refill_i;
  assign link_read_page = lookup_read_i ? lookup_page_i : free_head_i;

  // Select the write
  // Writes come from the update stage, from the clear of a newly allocated
  // page's word one cycle later, which removes any poison left from its
  // last use, from the splice, which runs only with the request pipeline
  // empty, and from a waiting page returned to the list.
  always_comb begin
    link_write = 1'b0;
    link_write_page = update_page_i;
    link_write_data = '0;
    if (update_write_i) begin
      link_write = 1'b1;
      link_write_data = update_data_i;
    end else if (init_valid_i) begin
      link_write = 1'b1;
      link_write_page = init_page_i;
    end else if (splice_write_i && splice_live_i) begin
      link_write = 1'b1;
      link_write_page = splice_tail_page_i;
      link_write_data = '{next: free_head_i, poisoned: 1'b0, first_bad: '0};
    end else if (recycle_i) begin
      link_write = 1'b1;
      link_write_page = recycle_page_i;
      link_write_data = '{next: free_head_i, poisoned: 1'b0, first_bad: '0};
    end
  end

  // Register the write
  // The write address fans out to every macro through a deep buffer tree,
  // so the selected write lands in the RAM one cycle later and the read
  // side forwards it for two cycles instead of one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_write_q <= 1'b0;
    end else begin
      ram_write_q <= link_write;
    end
  end

  // Delayed write address and data
  // Qualified by ram_write_q, so they need no reset.
  always_ff @(posedge clk_i) begin
    if (link_write) begin
      ram_write_page_q <= link_write_page;
      ram_write_data_q <= link_write_data;
    end
  end

  pbm_ram_1r1w #(
      .DEPTH(NUM_PAGES),
      .WIDTH($bits(page_link_t))
  ) u_link_ram (
      .clk_i       (clk_i),
      .write_en_i  (ram_write_q),
      .write_addr_i(ram_write_page_q),
      .write_data_i(ram_write_data_q),
      .read_en_i   (link_read),
      .read_addr_i (link_read_page),
      .read_data_o (link_ram)
  );

  // Forward the writes that a read of the same page missed
  // A read returns the old word both in the cycle a write is selected and in
  // the next one, when the write lands, so the word is taken from flops
  // instead, the newer write first. The read and write addresses fan out to
  // every macro, so the pages are compared ahead of both selects.
  always_comb begin
    lookup_hit = 1'b0;
    refill_hit = 1'b0;
    if (update_write_i) begin
      lookup_hit = lookup_page_i == update_page_i;
      refill_hit = free_head_i == update_page_i;
    end else if (init_valid_i) begin
      lookup_hit = lookup_page_i == init_page_i;
      refill_hit = free_head_i == init_page_i;
    end else if (splice_write_i && splice_live_i) begin
      lookup_hit = lookup_page_i == splice_tail_page_i;
      refill_hit = free_head_i == splice_tail_page_i;
    end else if (recycle_i) begin
      lookup_hit = lookup_page_i == recycle_page_i;
      refill_hit = free_head_i == recycle_page_i;
    end
  end

  assign read_hit_new = lookup_read_i ? lookup_hit : (refill_i && refill_hit);

  always_comb begin
    read_hit_old = 1'b0;
    if (ram_write_q) begin
      read_hit_old = lookup_read_i ? (lookup_page_i == ram_write_page_q)
          : (refill_i && (free_head_i == ram_write_page_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_hit_q      <= 1'b0;
      link_hit_word_q <= '0;
    end else begin
      link_hit_q <= read_hit_new || read_hit_old;
      if (read_hit_new) begin
        link_hit_word_q <= link_write_data;
      end else if (read_hit_old) begin
        link_hit_word_q <= ram_write_data_q;
      end
    end
  end

  assign link_word_o = link_hit_q ? link_hit_word_q : link_ram;

  // Assertions
  `PBM_ASSERT_NEVER(recycle_link_clash_a,
                    recycle_i && (update_write_i || init_valid_i || splice_write_i))
  `PBM_ASSERT_NEVER(link_read_clash_a, lookup_read_i && refill_i)
  `PBM_ASSERT_NEVER(link_write_clash_a, init_valid_i && update_write_i)

endmodule
