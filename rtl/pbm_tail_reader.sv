// Tail reads for transfers and writeback

`include "pbm_assert.svh"

module pbm_tail_reader
  import pbm_pkg::*;
#(
    parameter int unsigned RING_ENTRIES = 64,
    parameter int unsigned TRANSFER_ENTRIES = 32,
    parameter int unsigned WRITE_ENTRIES = 8,
    localparam int unsigned RING_BITS = $clog2(RING_ENTRIES),
    localparam type record_t = logic [WRITE_INDEX_BITS-1:0],
    localparam type ring_index_t = logic [RING_BITS-1:0],
    localparam type job_cells_t = logic [RING_BITS:0]
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input block_cells_t block_cells_i,

    input logic    write_job_valid_i,
    input record_t write_job_record_i,
    input queue_t  write_job_queue_i,

    input  logic        transfer_valid_i,
    output logic        transfer_ready_o,
    input  queue_t      transfer_queue_i,
    input  ring_index_t transfer_base_i,
    input  job_cells_t  transfer_cells_i,

    output logic write_start_o,

    output logic           tail_read_valid_o,
    output tail_read_req_t tail_read_o,
    input  logic           tail_data_valid_i,
    input  tail_read_rsp_t tail_data_i,

    output logic    fill_valid_o,
    output record_t fill_index_o,

    output logic       write_data_valid_o,
    output record_t    write_data_record_o,
    output beat_t      write_data_beat_o,
    output tag_t       write_data_tag_o,
    output cell_data_t write_data_o,

    output logic        cell_data_valid_o,
    output ring_index_t cell_data_index_o,
    output queue_t      cell_data_queue_o,
    output tag_t        cell_data_tag_o,
    output cell_data_t  cell_data_o,

    input  queue_t match_queue_i,
    output logic   match_o,
    output logic   idle_o
);

  localparam int unsigned TRANSFER_BITS = $clog2(TRANSFER_ENTRIES);
  localparam int unsigned WRITE_BITS = $clog2(WRITE_ENTRIES);
  localparam int unsigned STAMP_BITS = $clog2(TRANSFER_ENTRIES + WRITE_ENTRIES) + 1;

  typedef logic [TRANSFER_BITS-1:0] transfer_index_t;
  typedef logic [TRANSFER_BITS:0] transfer_count_t;
  typedef logic [WRITE_BITS-1:0] write_index_t;
  typedef logic [WRITE_BITS:0] write_count_t;
  typedef logic [STAMP_BITS-1:0] stamp_t;

  // A job holds the index of its last read, so the sequencer compares
  // without a subtraction. The stamp orders jobs of the two queues.
  typedef struct packed {
    queue_t      queue;
    ring_index_t base;
    job_cells_t  last;
    stamp_t      stamp;
  } transfer_job_t;

  typedef struct packed {
    queue_t  queue;
    record_t record;
    stamp_t  stamp;
  } write_job_t;

  // Destination of a read in flight
  typedef struct packed {
    logic        valid;
    logic        write;
    queue_t      queue;
    record_t     record;
    beat_t       beat;
    ring_index_t index;
  } destination_t;

  // Job queues
  transfer_job_t transfers_q[TRANSFER_ENTRIES];
  logic [TRANSFER_ENTRIES-1:0] transfer_live_q;
  transfer_index_t transfer_write_q;
  transfer_index_t transfer_read_q;
  transfer_count_t transfer_count_q;
  write_job_t writes_q[WRITE_ENTRIES];
  logic [WRITE_ENTRIES-1:0] write_live_q;
  write_index_t write_write_q;
  write_index_t write_read_q;
  write_count_t write_count_q;
  stamp_t stamp_q;
  logic [WRITE_RECORDS-1:0] unpopped_q;

  // Sequencer
  transfer_job_t transfer_head;
  write_job_t write_head;
  logic transfer_waiting;
  logic write_waiting;
  stamp_t stamp_gap;
  logic write_older;
  logic issue_transfer;
  logic issue_write;
  logic transfer_last;
  logic write_last;
  job_cells_t transfer_progress_q;
  beat_t write_progress_q;

  // Read pipeline
  logic read_valid_q;
  queue_t read_queue_q;
  destination_t issue_destination_q;
  destination_t flight_q[TAIL_READ_LATENCY];
  destination_t return_destination;
  logic [TRANSFER_ENTRIES-1:0] transfer_match;
  logic [WRITE_ENTRIES-1:0] write_match;
  logic [TAIL_READ_LATENCY-1:0] flight_match;
  logic [TAIL_READ_LATENCY-1:0] flight_valid;
  logic beat_last;
  logic unused_slot;

  assign transfer_ready_o = transfer_count_q != transfer_count_t'(TRANSFER_ENTRIES);
  assign transfer_head = transfers_q[transfer_read_q];
  assign write_head = writes_q[write_read_q];
  assign transfer_waiting = transfer_count_q != '0;
  assign write_waiting = write_count_q != '0;

  // Choose the next read
  // Jobs are served in the order they were queued.
  assign stamp_gap = write_head.stamp - transfer_head.stamp;
  assign write_older = stamp_gap[STAMP_BITS-1];
  assign issue_write = write_waiting && (!transfer_waiting || write_older);
  assign issue_transfer = transfer_waiting && !issue_write;
  assign transfer_last = transfer_progress_q == transfer_head.last;
  assign write_last = write_progress_q == beat_t'(block_cells_i - 1'b1);
  assign write_start_o = issue_write && write_progress_q == '0;

  // Job queues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfer_live_q     <= '0;
      transfer_write_q    <= '0;
      transfer_read_q     <= '0;
      transfer_count_q    <= '0;
      write_live_q        <= '0;
      write_write_q       <= '0;
      write_read_q        <= '0;
      write_count_q       <= '0;
      stamp_q             <= '0;
      unpopped_q          <= '0;
      transfer_progress_q <= '0;
      write_progress_q    <= '0;
    end else if (clear_i) begin
      transfer_live_q     <= '0;
      transfer_write_q    <= '0;
      transfer_read_q     <= '0;
      transfer_count_q    <= '0;
      write_live_q        <= '0;
      write_write_q       <= '0;
      write_read_q        <= '0;
      write_count_q       <= '0;
      stamp_q             <= '0;
      unpopped_q          <= '0;
      transfer_progress_q <= '0;
      write_progress_q    <= '0;
    end else begin
      // Queue new jobs
      if (transfer_valid_i) begin
        transfer_live_q[transfer_write_q] <= 1'b1;
      end
      if (write_job_valid_i) begin
        write_live_q[write_write_q]    <= 1'b1;
        unpopped_q[write_job_record_i] <= 1'b1;
      end
      transfer_write_q <= transfer_write_q + transfer_index_t'(transfer_valid_i);
      write_write_q <= write_write_q + write_index_t'(write_job_valid_i);
      stamp_q <= stamp_q + stamp_t'(transfer_valid_i) + stamp_t'(write_job_valid_i);

      // Step the transfer head
      if (issue_transfer && transfer_last) begin
        transfer_live_q[transfer_read_q] <= 1'b0;
        transfer_progress_q <= '0;
      end else if (issue_transfer) begin
        transfer_progress_q <= transfer_progress_q + 1'b1;
      end
      transfer_read_q <= transfer_read_q + transfer_index_t'(issue_transfer && transfer_last);
      transfer_count_q <= transfer_count_q + transfer_count_t'(transfer_valid_i)
          - transfer_count_t'(issue_transfer && transfer_last);

      // Step the write head
      if (issue_write && write_last) begin
        write_live_q[write_read_q] <= 1'b0;
        unpopped_q[write_head.record] <= 1'b0;
        write_progress_q <= '0;
      end else if (issue_write) begin
        write_progress_q <= write_progress_q + 1'b1;
      end
      write_read_q <= write_read_q + write_index_t'(issue_write && write_last);
      write_count_q <= write_count_q + write_count_t'(write_job_valid_i)
          - write_count_t'(issue_write && write_last);
    end
  end

  // A write job and a transfer may arrive together, and the write job takes
  // the older stamp.
  always_ff @(posedge clk_i) begin
    if (transfer_valid_i) begin
      transfers_q[transfer_write_q] <= '{
          queue: transfer_queue_i,
          base: transfer_base_i,
          last: transfer_cells_i - 1'b1,
          stamp: stamp_q + stamp_t'(write_job_valid_i)
      };
    end
    if (write_job_valid_i) begin
      writes_q[write_write_q] <= '{
          queue: write_job_queue_i,
          record: write_job_record_i,
          stamp: stamp_q
      };
    end
  end

  // Drive the tail port from registers
  // Every read pops the oldest cell of its queue and frees its slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q        <= 1'b0;
      read_queue_q        <= '0;
      issue_destination_q <= '0;
      for (int unsigned i = 0; i < TAIL_READ_LATENCY; i++) begin
        flight_q[i] <= '0;
      end
    end else begin
      read_valid_q <= (issue_transfer || issue_write) && !clear_i;
      if (issue_transfer || issue_write) begin
        read_queue_q <= issue_write ? write_head.queue : transfer_head.queue;
      end
      issue_destination_q <= '{
          valid: (issue_transfer || issue_write) && !clear_i,
          write: issue_write,
          queue: issue_write ? write_head.queue : transfer_head.queue,
          record: write_head.record,
          beat: write_progress_q,
          index: transfer_head.base + ring_index_t'(transfer_progress_q)
      };
      flight_q[0] <= issue_destination_q;
      for (int unsigned i = 1; i < TAIL_READ_LATENCY; i++) begin
        flight_q[i] <= flight_q[i-1];
      end
    end
  end

  assign tail_read_valid_o = read_valid_q;
  assign tail_read_o = '{mode: TAIL_READ_POP, queue: read_queue_q, slot: '0, free_slot: 1'b1};

  // Route the returned cell
  // The ingress pop frees the slot itself.
  assign unused_slot = ^tail_data_i.slot;
  // The tail data of a read arrives TAIL_READ_LATENCY cycles after it.
  assign return_destination = flight_q[TAIL_READ_LATENCY-1];
  assign beat_last = return_destination.beat == beat_t'(block_cells_i - 1'b1);
  assign fill_valid_o = tail_data_valid_i && return_destination.write && beat_last;
  assign fill_index_o = return_destination.record;
  assign write_data_valid_o = tail_data_valid_i && return_destination.write;
  assign write_data_record_o = return_destination.record;
  assign write_data_beat_o = return_destination.beat;
  assign write_data_tag_o = tail_data_i.tag;
  assign write_data_o = tail_data_i.data;
  assign cell_data_valid_o = tail_data_valid_i && !return_destination.write;
  assign cell_data_index_o = return_destination.index;
  assign cell_data_queue_o = return_destination.queue;
  assign cell_data_tag_o = tail_data_i.tag;
  assign cell_data_o = tail_data_i.data;

  // Flush match and idle
  always_comb begin
    for (int unsigned i = 0; i < TRANSFER_ENTRIES; i++) begin
      transfer_match[i] = transfer_live_q[i] && transfers_q[i].queue == match_queue_i;
    end
    for (int unsigned i = 0; i < WRITE_ENTRIES; i++) begin
      write_match[i] = write_live_q[i] && writes_q[i].queue == match_queue_i;
    end
    for (int unsigned i = 0; i < TAIL_READ_LATENCY; i++) begin
      flight_valid[i] = flight_q[i].valid;
      flight_match[i] = flight_q[i].valid && flight_q[i].queue == match_queue_i;
    end
  end

  assign match_o = |transfer_match || |write_match || |flight_match
      || (issue_destination_q.valid && issue_destination_q.queue == match_queue_i);
  assign idle_o = !transfer_waiting && !write_waiting && !issue_destination_q.valid
      && flight_valid == '0;

  // Assertions
  `PBM_ASSERT(transfer_count_range_a, transfer_count_q <= transfer_count_t'(TRANSFER_ENTRIES))
  `PBM_ASSERT(write_count_range_a, write_count_q <= write_count_t'(WRITE_ENTRIES))
  `PBM_ASSERT_NEVER(transfer_refused_a, transfer_valid_i && !transfer_ready_o)
  `PBM_ASSERT_NEVER(write_overflow_a,
                    write_job_valid_i && write_count_q == write_count_t'(WRITE_ENTRIES))
  `PBM_ASSERT_NEVER(empty_transfer_a, transfer_valid_i && transfer_cells_i == '0)
  `PBM_ASSERT_NEVER(write_job_twice_a, write_job_valid_i && unpopped_q[write_job_record_i])
  `PBM_ASSERT_NEVER(issue_both_a, issue_transfer && issue_write)
  `PBM_ASSERT(return_expected_a, tail_data_valid_i == return_destination.valid)
  `PBM_ASSERT_NEVER(return_queue_a,
                    tail_data_valid_i && tail_data_i.queue != return_destination.queue)
  `PBM_ASSERT_KNOWN(read_valid_known_a, tail_read_valid_o)

endmodule
