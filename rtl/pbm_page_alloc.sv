// Page chains, page free list and flush sequencing

`include "pbm_assert.svh"

module pbm_page_alloc
  import pbm_pkg::*;
  import pbm_page_pkg::*;
#(
    parameter int unsigned FLUSH_HOLD_CYCLES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input pbm_cfg_t cfg_i,
    input logic     clear_i,

    input  logic      page_req_valid_i,
    output logic      page_req_ready_o,
    input  page_req_t page_req_i,
    output logic      page_rsp_valid_o,
    output page_rsp_t page_rsp_o,

    input read_seq_t   read_retired_i,
    input unit_flags_t unit_idle_i,

    output page_count_t free_pages_o,
    output logic        pages_exhausted_o,

    input  logic         flush_start_i,
    input  queue_t       flush_queue_i,
    output flush_state_t flush_o,
    output logic         flush_detach_o,
    input  unit_flags_t  flush_quiet_i,
    output logic         flush_done_o,

    output logic idle_o
);

  // Pages wait here for the reads of their blocks. A release comes with at
  // most one request every other cycle, and the oldest read outstanding
  // retires within about 230 cycles of its CONSUME (the latency path with
  // its budgets, plus the read deadline and synthesized beats), so 128
  // entries cover every release made meanwhile. Past that, requests wait.
  localparam int unsigned RELEASE_ENTRIES = 128;
  localparam int unsigned RELEASE_COUNT_BITS = $clog2(RELEASE_ENTRIES + 1);

  // Request pipeline
  logic                                  accept;
  logic                                  read_consume;
  logic                                  lookup_valid;
  logic                                  update_valid;
  logic                                  init_valid;
  page_t                                 init_page;
  logic                                  queue_busy;
  page_t                                 flush_head_page;
  page_t                                 flush_tail_page;
  page_count_t                           flush_pages;
  logic                                  flush_live;

  // Page take
  logic                                  limit_reached;
  logic                                  page_available;
  logic                                  allocate;
  page_t                                 new_page;

  // Link RAM ports
  logic                                  lookup_link_read;
  page_t                                 lookup_link_page;
  page_link_t                            link_word;
  logic                                  update_link_write;
  page_t                                 update_link_page;
  page_link_t                            update_link_data;

  // Free list
  logic                                  refill;
  logic                                  refill_pending;
  page_t                                 free_head;
  logic                                  settled;
  logic                                  free_list_idle;

  // Release queue
  read_seq_t                             read_issued_d;
  logic                                  read_window_full;
  logic                                  read_path_idle;
  logic                                  release_room;
  logic                                  release_page;
  page_t                                 release_chain_page;
  read_seq_t                             release_tag;
  logic                                  take_pending;
  logic                                  release_valid;
  page_t                                 release_head_page;
  logic                                  release_reached;
  logic         [RELEASE_COUNT_BITS-1:0] release_count;
  logic                                  recycle;
  logic                                  recycle_to_list;

  // Flush
  splice_step_e                          splice;
  logic                                  splice_busy;
  logic                                  splice_read;
  logic                                  splice_write;
  logic                                  splice_idle;

  // Run requests against the chains
  pbm_page_chains u_chains (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .page_blocks_i      (cfg_i.mode_cfg.page_blocks),
      .clear_i            (clear_i),
      .page_req_valid_i   (page_req_valid_i),
      .page_req_ready_o   (page_req_ready_o),
      .page_req_i         (page_req_i),
      .page_rsp_valid_o   (page_rsp_valid_o),
      .page_rsp_o         (page_rsp_o),
      .splice_busy_i      (splice_busy),
      .release_room_i     (release_room),
      .window_full_i      (read_window_full),
      .accept_o           (accept),
      .consume_o          (read_consume),
      .read_issued_i      (read_issued_d),
      .flush_queue_i      (flush_o.queue),
      .splice_read_i      (splice_read),
      .splice_write_i     (splice_write),
      .flush_head_page_o  (flush_head_page),
      .flush_tail_page_o  (flush_tail_page),
      .flush_pages_o      (flush_pages),
      .flush_live_o       (flush_live),
      .queue_busy_o       (queue_busy),
      .limit_reached_i    (limit_reached),
      .page_available_i   (page_available),
      .allocate_o         (allocate),
      .new_page_i         (new_page),
      .lookup_link_read_o (lookup_link_read),
      .lookup_link_page_o (lookup_link_page),
      .link_word_i        (link_word),
      .update_link_write_o(update_link_write),
      .update_link_page_o (update_link_page),
      .update_link_data_o (update_link_data),
      .init_valid_o       (init_valid),
      .init_page_o        (init_page),
      .release_o          (release_page),
      .release_page_o     (release_chain_page),
      .release_tag_o      (release_tag),
      .take_pending_o     (take_pending),
      .lookup_valid_o     (lookup_valid),
      .update_valid_o     (update_valid),
      .refill_pending_i   (refill_pending),
      .recycle_i          (recycle),
      .recycle_page_i     (release_head_page)
  );

  // Hold released pages until their reads retire
  assign read_path_idle = unit_idle_i.tail_writer && unit_idle_i.head_egress
      && unit_idle_i.mem_port && !lookup_valid && !update_valid && !page_rsp_valid_o;

  pbm_page_release #(
      .ENTRIES(RELEASE_ENTRIES)
  ) u_release (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .consume_i       (read_consume),
      .reads_issued_o  (read_issued_d),
      .window_full_o   (read_window_full),
      .read_retired_i  (read_retired_i),
      .read_path_idle_i(read_path_idle),
      .pending_i       (take_pending),
      .room_o          (release_room),
      .push_i          (release_page),
      .push_page_i     (release_chain_page),
      .push_tag_i      (release_tag),
      .head_valid_o    (release_valid),
      .head_page_o     (release_head_page),
      .head_reached_o  (release_reached),
      .pop_i           (recycle),
      .count_o         (release_count)
  );

  // Hand out and take back pages
  pbm_page_free_list #(
      .RELEASE_ENTRIES(RELEASE_ENTRIES)
  ) u_free_list (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .page_limit_i      (cfg_i.page_limit),
      .clear_i           (clear_i),
      .limit_reached_o   (limit_reached),
      .page_available_o  (page_available),
      .allocate_i        (allocate),
      .new_page_o        (new_page),
      .release_i         (release_page),
      .release_count_i   (release_count),
      .release_valid_i   (release_valid),
      .release_reached_i (release_reached),
      .release_page_i    (release_head_page),
      .recycle_o         (recycle),
      .recycle_to_list_o (recycle_to_list),
      .lookup_link_read_i(lookup_link_read),
      .link_write_busy_i (update_link_write || init_valid),
      .link_next_i       (link_word.next),
      .refill_o          (refill),
      .refill_pending_o  (refill_pending),
      .free_head_o       (free_head),
      .splice_i          (splice),
      .splice_live_i     (flush_live),
      .splice_head_page_i(flush_head_page),
      .splice_pages_i    (flush_pages),
      .settled_o         (settled),
      .free_pages_o      (free_pages_o),
      .pages_exhausted_o (pages_exhausted_o),
      .idle_o            (free_list_idle)
  );

  // Keep the page links
  pbm_page_links u_links (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_read_i     (lookup_link_read),
      .lookup_page_i     (lookup_link_page),
      .refill_i          (refill),
      .free_head_i       (free_head),
      .update_write_i    (update_link_write),
      .update_page_i     (update_link_page),
      .update_data_i     (update_link_data),
      .init_valid_i      (init_valid),
      .init_page_i       (init_page),
      .splice_write_i    (splice_write),
      .splice_live_i     (flush_live),
      .splice_tail_page_i(flush_tail_page),
      .recycle_i         (recycle_to_list),
      .recycle_page_i    (release_head_page),
      .link_word_o       (link_word)
  );

  // Splice flushed chains
  pbm_page_splice #(
      .FLUSH_HOLD_CYCLES(FLUSH_HOLD_CYCLES)
  ) u_splice (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .flush_start_i (flush_start_i),
      .flush_queue_i (flush_queue_i),
      .flush_o       (flush_o),
      .flush_detach_o(flush_detach_o),
      .flush_quiet_i (flush_quiet_i),
      .flush_done_o  (flush_done_o),
      .accept_i      (accept),
      .queue_busy_i  (queue_busy),
      .lookup_valid_i(lookup_valid),
      .update_valid_i(update_valid),
      .init_valid_i  (init_valid),
      .settled_i     (settled),
      .splice_o      (splice),
      .busy_o        (splice_busy),
      .read_o        (splice_read),
      .write_o       (splice_write),
      .idle_o        (splice_idle)
  );

  // Report idle
  // A page in use or waiting for release holds cells or reads in DRAM, so
  // the block is not idle while one is out.
  assign idle_o = !lookup_valid && !update_valid && !init_valid && !page_rsp_valid_o
      && free_list_idle && !release_valid && splice_idle && (release_count == '0);

  // Unused configuration and idle flags
  pbm_cfg_t unused_cfg;
  unit_flags_t unused_idle;

  assign unused_cfg  = cfg_i;
  assign unused_idle = unit_idle_i;

  // Assertions
  `PBM_ASSERT_NEVER(recycle_unreached_a, recycle && !(release_valid && release_reached))
  `PBM_ASSERT_KNOWN(idle_known_a, idle_o)

endmodule
