// Page requests of the tail writer

`include "pbm_assert.svh"

module pbm_tail_page_requests
  import pbm_pkg::*;
#(
    parameter int unsigned RING_ENTRIES = 64,
    parameter int unsigned APPEND_ENTRIES = 4,
    parameter int unsigned DECISION_ENTRIES = 4,
    parameter int unsigned TAG_ENTRIES = 8,
    localparam int unsigned RING_BITS = $clog2(RING_ENTRIES),
    localparam type record_t = logic [WRITE_INDEX_BITS-1:0],
    localparam type ring_index_t = logic [RING_BITS-1:0]
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic    append_valid_i,
    output logic    append_ready_o,
    input  queue_t  append_queue_i,
    input  record_t append_record_i,

    input  logic        block_valid_i,
    input  logic        claim_valid_i,
    input  logic        poison_valid_i,
    input  queue_t      decision_queue_i,
    input  record_t     decision_record_i,
    input  ring_index_t decision_index_i,
    input  page_t       poison_page_i,
    input  page_block_t poison_block_i,
    output logic        decision_room_o,
    output logic        decision_room_two_o,

    output logic      page_req_valid_o,
    input  logic      page_req_ready_i,
    output page_req_t page_req_o,
    input  logic      page_rsp_valid_i,
    input  page_rsp_t page_rsp_i,

    output queue_t      rsp_queue_o,
    output record_t     rsp_record_o,
    output ring_index_t rsp_index_o,
    output logic        rsp_append_o,
    output logic        rsp_append_ok_o,
    output logic        rsp_append_fail_o,
    output logic        rsp_block_o,

    input  queue_t match_queue_i,
    output logic   match_o,
    output logic   idle_o
);

  localparam int unsigned DECISION_BITS = $clog2(DECISION_ENTRIES);

  typedef logic [DECISION_BITS-1:0] decision_index_t;
  typedef logic [DECISION_BITS:0] decision_count_t;

  typedef enum logic [1:0] {
    TAG_NONE,
    TAG_APPEND,
    TAG_BLOCK,
    TAG_CLAIM
  } page_tag_e;

  // A page request and what its response is for
  typedef struct packed {
    page_req_t   request;
    page_tag_e   tag;
    record_t     record;
    ring_index_t index;
  } page_entry_t;

  typedef struct packed {
    page_tag_e   tag;
    queue_t      queue;
    record_t     record;
    ring_index_t index;
  } page_tag_t;

  // Request queues
  page_entry_t append_entry;
  page_entry_t decision_entry;
  logic append_fifo_valid;
  page_entry_t append_fifo_head;
  logic [$clog2(APPEND_ENTRIES+1)-1:0] append_fifo_count;
  page_entry_t decision_q[DECISION_ENTRIES];
  logic [DECISION_ENTRIES-1:0] decision_live_q;
  decision_index_t decision_write_q;
  decision_index_t decision_read_q;
  decision_count_t decision_count_q;
  logic decision_push;
  logic [DECISION_ENTRIES-1:0] decision_match;

  // Output register and response tags
  logic page_out_valid_q;
  page_req_t page_out_q;
  logic prefer_append_q;
  logic page_fire;
  logic take_decision;
  logic take_append;
  page_entry_t page_next;
  logic page_load;
  logic tag_ready;
  logic tag_valid;
  page_tag_t tag_head;
  logic [$clog2(TAG_ENTRIES+1)-1:0] tag_count;
  logic rsp_mismatch;
  logic unused_rsp;

  // Queue appends from picks
  assign append_entry = '{
          request: '{op: PAGE_OP_APPEND, queue: append_queue_i, page: '0, block: '0},
          tag: TAG_APPEND,
          record: append_record_i,
          index: '0
      };

  pbm_fifo #(
      .T    (page_entry_t),
      .DEPTH(APPEND_ENTRIES)
  ) u_append_requests (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(append_valid_i),
      .push_ready_o(append_ready_o),
      .push_data_i (append_entry),
      .pop_valid_o (append_fifo_valid),
      .pop_ready_i (page_load && take_append),
      .pop_data_o  (append_fifo_head),
      .count_o     (append_fifo_count)
  );

  // Queue requests from decisions
  always_comb begin
    decision_push = block_valid_i || claim_valid_i || poison_valid_i;
    decision_entry = '{
        request: '{
            op: block_valid_i ? PAGE_OP_CONSUME : PAGE_OP_CLAIM,
            queue: decision_queue_i,
            page: '0,
            block: '0
        },
        tag: block_valid_i ? TAG_BLOCK : TAG_CLAIM,
        record: decision_record_i,
        index: decision_index_i
    };
    if (poison_valid_i) begin
      decision_entry = '{
          request: '{
              op: PAGE_OP_POISON,
              queue: decision_queue_i,
              page: poison_page_i,
              block: poison_block_i
          },
          tag: TAG_NONE,
          record: '0,
          index: '0
      };
    end
  end

  assign decision_room_o = decision_count_q != decision_count_t'(DECISION_ENTRIES);
  assign decision_room_two_o = decision_count_q <= decision_count_t'(DECISION_ENTRIES - 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_live_q  <= '0;
      decision_write_q <= '0;
      decision_read_q  <= '0;
      decision_count_q <= '0;
    end else if (clear_i) begin
      decision_live_q  <= '0;
      decision_write_q <= '0;
      decision_read_q  <= '0;
      decision_count_q <= '0;
    end else begin
      if (decision_push) begin
        decision_live_q[decision_write_q] <= 1'b1;
      end
      if (page_load && take_decision) begin
        decision_live_q[decision_read_q] <= 1'b0;
      end
      decision_write_q <= decision_write_q + decision_index_t'(decision_push);
      decision_read_q <= decision_read_q + decision_index_t'(page_load && take_decision);
      decision_count_q <= decision_count_q + decision_count_t'(decision_push)
          - decision_count_t'(page_load && take_decision);
    end
  end

  always_ff @(posedge clk_i) begin
    if (decision_push) begin
      decision_q[decision_write_q] <= decision_entry;
    end
  end

  // Send page requests
  // Decisions go first unless appends lost the last contest. The response
  // tag is queued as the request is loaded, so it is in place before any
  // response.
  assign page_fire = page_out_valid_q && page_req_ready_i;
  assign take_decision = decision_count_q != '0 && (!append_fifo_valid || !prefer_append_q);
  assign take_append = append_fifo_valid && !take_decision;
  assign page_next = take_decision ? decision_q[decision_read_q] : append_fifo_head;
  assign page_load = (!page_out_valid_q || page_fire) && (take_decision || take_append)
      && (page_next.tag == TAG_NONE || tag_ready) && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_out_valid_q <= 1'b0;
      page_out_q       <= '0;
      prefer_append_q  <= 1'b0;
    end else if (clear_i) begin
      page_out_valid_q <= 1'b0;
      prefer_append_q  <= 1'b0;
    end else begin
      if (page_load) begin
        page_out_valid_q <= 1'b1;
        page_out_q       <= page_next.request;
        prefer_append_q  <= take_decision;
      end else if (page_fire) begin
        page_out_valid_q <= 1'b0;
      end
    end
  end

  assign page_req_valid_o = page_out_valid_q;
  assign page_req_o = page_out_q;

  pbm_fifo #(
      .T    (page_tag_t),
      .DEPTH(TAG_ENTRIES)
  ) u_tags (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_i),
      .push_valid_i(page_load && page_next.tag != TAG_NONE),
      .push_ready_o(tag_ready),
      .push_data_i(
      '{
          tag: page_next.tag,
          queue: page_next.request.queue,
          record: page_next.record,
          index: page_next.index
      }
      ),
      .pop_valid_o(tag_valid),
      .pop_ready_i(page_rsp_valid_i),
      .pop_data_o(tag_head),
      .count_o(tag_count)
  );

  // Route page responses
  assign rsp_queue_o = tag_head.queue;
  assign rsp_record_o = tag_head.record;
  assign rsp_index_o = tag_head.index;
  assign rsp_append_o = page_rsp_valid_i && tag_head.tag == TAG_APPEND;
  assign rsp_append_ok_o = rsp_append_o && page_rsp_i.ok;
  assign rsp_append_fail_o = rsp_append_o && !page_rsp_i.ok;
  assign rsp_block_o = page_rsp_valid_i && tag_head.tag == TAG_BLOCK;

  // The page, block and poison go straight to the append ring
  assign unused_rsp = ^{page_rsp_i.page, page_rsp_i.block, page_rsp_i.poison};

  // Flush and idle
  always_comb begin
    for (int unsigned i = 0; i < DECISION_ENTRIES; i++) begin
      decision_match[i] = decision_live_q[i] && decision_q[i].request.queue == match_queue_i;
    end
  end

  assign match_o = |decision_match || (page_out_valid_q && page_out_q.queue == match_queue_i);
  assign idle_o = !append_fifo_valid && decision_count_q == '0 && !page_out_valid_q && !tag_valid;

  // Assertions
  assign rsp_mismatch = page_rsp_valid_i && tag_valid
      && (tag_head.tag == TAG_APPEND) != (page_rsp_i.op == PAGE_OP_APPEND);

  `PBM_ASSERT(append_fifo_range_a, append_fifo_count <= ($bits(append_fifo_count))'(APPEND_ENTRIES))
  `PBM_ASSERT(tag_range_a, tag_count <= ($bits(tag_count))'(TAG_ENTRIES))
  `PBM_ASSERT_NEVER(decision_overflow_a,
                    decision_push && decision_count_q == decision_count_t'(DECISION_ENTRIES))
  `PBM_ASSERT_NEVER(page_rsp_unexpected_a, page_rsp_valid_i && !tag_valid)
  `PBM_ASSERT_NEVER(page_rsp_op_a, rsp_mismatch)
  `PBM_ASSERT_NEVER(
      consume_failed_a,
      page_rsp_valid_i && !page_rsp_i.ok && (page_rsp_i.op == PAGE_OP_CONSUME || page_rsp_i.op == PAGE_OP_CLAIM))
  `PBM_ASSERT_STABLE(page_req_stable_a, page_req_valid_o, page_req_ready_i, page_req_o)
  `PBM_ASSERT_KNOWN(page_req_valid_known_a, page_req_valid_o)
  `PBM_COVER(append_fail_c, rsp_append_fail_o)

endmodule
