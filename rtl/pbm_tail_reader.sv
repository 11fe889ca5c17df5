// Ordered tail reads for writeback and transfer

`include "pbm_assert.svh"

module pbm_tail_reader
  import pbm_pkg::*;
#(
    parameter int unsigned RING_ENTRIES = 64,
    parameter int unsigned JOB_ENTRIES = 64,
    parameter int unsigned CELL_JOB_LIMIT = 32,
    parameter int unsigned STARVE_LIMIT = 3,
    parameter int unsigned WRITE_CELLS = 32,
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

    input  logic        cell_job_valid_i,
    output logic        cell_job_ready_o,
    input  logic        cell_job_claim_i,
    input  queue_t      cell_job_queue_i,
    input  record_t     cell_job_record_i,
    input  ring_index_t cell_job_base_i,
    input  job_cells_t  cell_job_cells_i,

    input logic [WRITE_RECORDS-1:0] filled_i,
    input logic [WRITE_RECORDS-1:0] issued_i,
    input logic                     writes_stopped_i,
    input logic                     write_sent_i,

    input  logic    release_valid_i,
    input  record_t release_index_i,
    input  logic    release_wait_i,
    output logic    release_done_o,

    output logic write_start_o,

    output logic    claim_done_valid_o,
    output record_t claim_done_index_o,

    output logic           tail_read_valid_o,
    output tail_read_req_t tail_read_o,
    input  logic           tail_data_valid_i,
    input  tail_read_rsp_t tail_data_i,
    output logic           tail_free_valid_o,
    output slot_t          tail_free_slot_o,

    output logic    fill_valid_o,
    output record_t fill_index_o,

    output logic       write_data_valid_o,
    output logic       write_data_buffer_o,
    output logic       write_data_shared_o,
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

  localparam int unsigned JOB_BITS = $clog2(JOB_ENTRIES);
  localparam int unsigned JOB_COUNT_BITS = JOB_BITS + 1;
  localparam int unsigned LIMIT_BITS = $clog2(CELL_JOB_LIMIT + 1);
  localparam int unsigned SLOT_ENTRIES = WRITE_RECORDS * MAX_BLOCK_CELLS;
  localparam int unsigned SLOT_ADDR_BITS = $clog2(SLOT_ENTRIES);
  localparam int unsigned STARVE_BITS = $clog2(STARVE_LIMIT + 1);
  localparam int unsigned SPACE_BITS = $clog2(WRITE_CELLS + 1);

  typedef logic [JOB_BITS-1:0] job_index_t;
  typedef logic [JOB_COUNT_BITS-1:0] job_count_t;
  typedef logic [LIMIT_BITS-1:0] limit_count_t;
  typedef logic [STARVE_BITS-1:0] starve_t;
  typedef logic [SPACE_BITS-1:0] space_t;

  typedef enum logic [1:0] {
    JOB_WRITE,
    JOB_CLAIM,
    JOB_TRANSFER
  } job_kind_e;

  // A job holds the index of its last read, so the sequencer compares
  // without a subtraction.
  typedef struct packed {
    job_kind_e   kind;
    queue_t      queue;
    record_t     record;
    ring_index_t base;
    job_cells_t  last;
  } job_t;

  // Destination of a read in flight
  typedef struct packed {
    logic        valid;
    logic        write;
    logic        buffer;
    logic        append;
    queue_t      queue;
    record_t     record;
    beat_t       beat;
    ring_index_t index;
  } destination_t;

  // Job queue with a registered head
  job_t jobs_q[JOB_ENTRIES];
  logic [JOB_ENTRIES-1:0] job_live_q;
  job_index_t job_write_q;
  job_index_t job_read_q;
  job_count_t job_count_q;
  limit_count_t cell_jobs_q;
  job_t write_job;
  job_t cell_job;
  job_t head_q;
  logic head_valid_q;
  logic head_open;
  logic head_from_store;
  logic head_from_write;
  logic head_from_cell;
  logic store_write;
  logic store_cell;
  job_index_t cell_job_slot;
  logic [JOB_ENTRIES-1:0] job_match;
  logic [JOB_ENTRIES-1:0] job_write;
  logic write_jobs_queued;

  // Claims that share a writeback's pops
  logic [WRITE_RECORDS-1:0] claimed_q;
  logic [WRITE_RECORDS-1:0] shared_q;
  ring_index_t claim_base_q[WRITE_RECORDS];
  logic job_shared_q;
  logic head_shared;
  logic head_skip;
  logic head_buffered;

  // Sequencer
  job_t head;
  logic head_valid;
  logic head_ready;
  logic head_frees;
  logic head_last;
  logic head_pop;
  job_cells_t progress_q;
  logic issue;
  logic release_go;
  logic release_last;
  beat_t release_beat_q;
  starve_t starve_q;
  logic starving;
  space_t write_space_q;

  // Slot RAM
  logic slot_read_en;
  logic [SLOT_ADDR_BITS-1:0] slot_read_addr;
  slot_t slot_read_data;
  logic slot_write_en;
  logic [SLOT_ADDR_BITS-1:0] slot_write_addr;

  // Read pipeline
  logic read1_valid_q;
  job_kind_e read1_kind_q;
  logic read1_shared_q;
  logic read1_buffered_q;
  queue_t read1_queue_q;
  record_t read1_record_q;
  beat_t read1_beat_q;
  ring_index_t read1_index_q;
  logic release1_q;
  logic read_valid_q;
  tail_read_req_t read_q;
  logic free_valid_q;
  slot_t free_slot_q;
  destination_t issue_destination_q;
  destination_t flight_q[TAIL_READ_LATENCY];
  destination_t return_destination;
  logic [TAIL_READ_LATENCY-1:0] flight_match;
  logic [TAIL_READ_LATENCY-1:0] flight_valid;
  logic beat_last;

  // Push jobs
  // A write job and a cell job may arrive together; the write job goes
  // first.
  assign write_job = '{
          kind: JOB_WRITE,
          queue: write_job_queue_i,
          record: write_job_record_i,
          base: '0,
          last: job_cells_t'(block_cells_i) - 1'b1
      };
  assign cell_job = '{
          kind: cell_job_claim_i ? JOB_CLAIM : JOB_TRANSFER,
          queue: cell_job_queue_i,
          record: cell_job_record_i,
          base: cell_job_base_i,
          last: cell_job_cells_i - 1'b1
      };
  assign cell_job_ready_o = cell_jobs_q != limit_count_t'(CELL_JOB_LIMIT);

  // Fill the head register
  // When the head is free, it takes the oldest stored job, or else the
  // first job pushed in this cycle; the other pushes go to the store.
  assign head_open = !head_valid_q || head_pop;
  assign head_from_store = head_open && job_count_q != '0;
  assign head_from_write = head_open && job_count_q == '0 && write_job_valid_i;
  assign head_from_cell = head_open && job_count_q == '0 && !write_job_valid_i && cell_job_valid_i;
  assign store_write = write_job_valid_i && !head_from_write;
  assign store_cell = cell_job_valid_i && !head_from_cell;
  assign cell_job_slot = job_write_q + job_index_t'(store_write);

  // Choose the next read
  // A writeback pop needs a free entry in the write buffer, which is counted
  // here from pop to beat. Once writes have stopped, a block whose command
  // was never issued is still popped, so a claim can read its copies, but
  // its cells skip the write buffer, whose beats could never be sent.
  assign head = head_q;
  assign head_valid = head_valid_q;
  assign head_buffered = !writes_stopped_i || issued_i[head.record];
  always_comb begin
    case (head.kind)
      JOB_WRITE: head_ready = !head_buffered || write_space_q != '0;
      JOB_CLAIM: head_ready = filled_i[head.record];
      default:   head_ready = 1'b1;
    endcase
  end

  // Share a writeback with its claim
  // A record claimed before its writeback starts is popped once, with the
  // slot freed, and each cell goes both to the write buffer and to the
  // claim's append entries. Its claim job then reads nothing. The choice is
  // made at the first pop and held for the job.
  assign head_shared = (progress_q == '0) ? claimed_q[head.record] : job_shared_q;
  assign head_skip = head_valid && head.kind == JOB_CLAIM && shared_q[head.record];

  // Free released copies
  // A release shares the cycle with a read that frees nothing. After it has
  // waited STARVE_LIMIT cycles with no writeback pop queued to carry it, the
  // next freeing read holds for one cycle so the release can go. While
  // transfers wait below the high watermark, the release takes only cycles
  // that transfers leave, since freeing retained copies early gains nothing
  // there.
  assign head_frees = head.kind != JOB_WRITE || head_shared;
  assign starving = release_valid_i && starve_q == starve_t'(STARVE_LIMIT) && !write_jobs_queued
      && !release_wait_i;
  assign issue = head_valid && head_ready && !head_skip && !(head_frees && starving);
  assign head_last = progress_q == head.last;
  assign head_pop = (issue && head_last) || head_skip;
  assign release_go = release_valid_i && !(issue && head_frees);
  assign write_jobs_queued = |job_write || (head_valid_q && head_q.kind == JOB_WRITE);
  assign release_last = release_beat_q == beat_t'(block_cells_i - 1'b1);

  assign slot_read_en = (issue && head.kind == JOB_CLAIM) || release_go;
  assign slot_read_addr = (issue && head.kind == JOB_CLAIM)
      ? {head.record, beat_t'(progress_q)} : {release_index_i, release_beat_q};

  assign release_done_o = release_go && release_last;
  assign write_start_o = issue && progress_q == '0 && head.kind == JOB_WRITE;
  assign claim_done_valid_o = head_pop && head.kind == JOB_CLAIM;
  assign claim_done_index_o = head.record;

  // Job queue state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_live_q     <= '0;
      head_valid_q   <= 1'b0;
      job_write_q    <= '0;
      job_read_q     <= '0;
      job_count_q    <= '0;
      cell_jobs_q    <= '0;
      progress_q     <= '0;
      release_beat_q <= '0;
      starve_q       <= '0;
      write_space_q  <= space_t'(WRITE_CELLS);
      job_shared_q   <= 1'b0;
      claimed_q      <= '0;
      shared_q       <= '0;
    end else if (clear_i) begin
      job_live_q     <= '0;
      head_valid_q   <= 1'b0;
      job_write_q    <= '0;
      job_read_q     <= '0;
      job_count_q    <= '0;
      cell_jobs_q    <= '0;
      progress_q     <= '0;
      release_beat_q <= '0;
      starve_q       <= '0;
      write_space_q  <= space_t'(WRITE_CELLS);
      job_shared_q   <= 1'b0;
      claimed_q      <= '0;
      shared_q       <= '0;
    end else begin
      write_space_q <= write_space_q + space_t'(write_sent_i)
          - space_t'(issue && head.kind == JOB_WRITE && head_buffered);
      if (store_write) begin
        job_live_q[job_write_q] <= 1'b1;
      end
      if (store_cell) begin
        job_live_q[cell_job_slot] <= 1'b1;
      end
      if (head_from_store) begin
        job_live_q[job_read_q] <= 1'b0;
      end
      head_valid_q <= head_valid_q && !head_pop || head_from_store || head_from_write
          || head_from_cell;
      job_write_q <= job_write_q + job_index_t'(store_write) + job_index_t'(store_cell);
      job_read_q <= job_read_q + job_index_t'(head_from_store);
      job_count_q <= job_count_q + job_count_t'(store_write) + job_count_t'(store_cell)
          - job_count_t'(head_from_store);
      cell_jobs_q <= cell_jobs_q + limit_count_t'(cell_job_valid_i)
          - limit_count_t'(head_pop && head.kind != JOB_WRITE);
      if (head_pop) begin
        progress_q <= '0;
      end else if (issue) begin
        progress_q <= progress_q + 1'b1;
      end
      if (issue && progress_q == '0) begin
        job_shared_q <= head.kind == JOB_WRITE && claimed_q[head.record];
      end
      if (write_job_valid_i) begin
        claimed_q[write_job_record_i] <= 1'b0;
        shared_q[write_job_record_i]  <= 1'b0;
      end
      if (cell_job_valid_i && cell_job_claim_i) begin
        claimed_q[cell_job_record_i] <= 1'b1;
      end
      if (issue && progress_q == '0 && head.kind == JOB_WRITE && claimed_q[head.record]) begin
        shared_q[head.record] <= 1'b1;
      end
      if (release_done_o) begin
        release_beat_q <= '0;
      end else if (release_go) begin
        release_beat_q <= release_beat_q + 1'b1;
      end
      if (!release_valid_i || release_go) begin
        starve_q <= '0;
      end else if (starve_q != starve_t'(STARVE_LIMIT)) begin
        starve_q <= starve_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_write) begin
      jobs_q[job_write_q] <= write_job;
    end
    if (store_cell) begin
      jobs_q[cell_job_slot] <= cell_job;
    end
    if (head_from_store) begin
      head_q <= jobs_q[job_read_q];
    end else if (head_from_write) begin
      head_q <= write_job;
    end else if (head_from_cell) begin
      head_q <= cell_job;
    end
    if (cell_job_valid_i && cell_job_claim_i) begin
      claim_base_q[cell_job_record_i] <= cell_job_base_i;
    end
  end

  // Retained slot numbers, one row per write record
  pbm_ram_1r1w #(
      .DEPTH(SLOT_ENTRIES),
      .WIDTH(SLOT_BITS)
  ) u_slots (
      .clk_i       (clk_i),
      .write_en_i  (slot_write_en),
      .write_addr_i(slot_write_addr),
      .write_data_i(tail_data_i.slot),
      .read_en_i   (slot_read_en),
      .read_addr_i (slot_read_addr),
      .read_data_o (slot_read_data)
  );

  // Register the chosen read while the slot RAM is read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read1_valid_q    <= 1'b0;
      read1_kind_q     <= JOB_WRITE;
      read1_shared_q   <= 1'b0;
      read1_buffered_q <= 1'b0;
      read1_queue_q    <= '0;
      read1_record_q   <= '0;
      read1_beat_q     <= '0;
      read1_index_q    <= '0;
      release1_q       <= 1'b0;
    end else begin
      read1_valid_q <= issue && !clear_i;
      release1_q    <= release_go && !clear_i;
      if (issue) begin
        read1_kind_q <= head.kind;
        read1_shared_q <= head.kind == JOB_WRITE && head_shared;
        read1_buffered_q <= head.kind == JOB_WRITE && head_buffered;
        read1_queue_q <= head.queue;
        read1_record_q <= head.record;
        read1_beat_q <= beat_t'(progress_q);
        read1_index_q  <= (head.kind == JOB_WRITE ? claim_base_q[head.record] : head.base)
            + ring_index_t'(progress_q);
      end
    end
  end

  // Drive the tail port from registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q        <= 1'b0;
      read_q              <= '0;
      free_valid_q        <= 1'b0;
      free_slot_q         <= '0;
      issue_destination_q <= '0;
      for (int unsigned i = 0; i < TAIL_READ_LATENCY; i++) begin
        flight_q[i] <= '0;
      end
    end else begin
      read_valid_q <= read1_valid_q;
      if (read1_valid_q) begin
        read_q <= '{
            mode: read1_kind_q == JOB_CLAIM ? TAIL_READ_SLOT : TAIL_READ_POP,
            queue: read1_queue_q,
            slot: read1_kind_q == JOB_CLAIM ? slot_read_data : '0,
            free_slot: read1_kind_q != JOB_WRITE || read1_shared_q
        };
      end
      free_valid_q <= release1_q;
      if (release1_q) begin
        free_slot_q <= slot_read_data;
      end
      issue_destination_q <= '{
          valid: read1_valid_q,
          write: read1_kind_q == JOB_WRITE,
          buffer: read1_buffered_q,
          append: read1_kind_q != JOB_WRITE || read1_shared_q,
          queue: read1_queue_q,
          record: read1_record_q,
          beat: read1_beat_q,
          index: read1_index_q
      };
      flight_q[0] <= issue_destination_q;
      for (int unsigned i = 1; i < TAIL_READ_LATENCY; i++) begin
        flight_q[i] <= flight_q[i-1];
      end
    end
  end

  // The tail data of a read arrives TAIL_READ_LATENCY cycles after it
  assign return_destination = flight_q[TAIL_READ_LATENCY-1];

  assign tail_read_valid_o = read_valid_q;
  assign tail_read_o = read_q;
  assign tail_free_valid_o = free_valid_q;
  assign tail_free_slot_o = free_slot_q;

  // Route the returned cell
  assign beat_last = return_destination.beat == beat_t'(block_cells_i - 1'b1);
  assign slot_write_en = tail_data_valid_i && return_destination.write
      && !return_destination.append;
  assign slot_write_addr = {return_destination.record, return_destination.beat};
  assign fill_valid_o = tail_data_valid_i && return_destination.write && beat_last;
  assign fill_index_o = return_destination.record;
  assign write_data_valid_o = tail_data_valid_i && return_destination.write;
  assign write_data_buffer_o = tail_data_valid_i && return_destination.buffer;
  assign write_data_shared_o = return_destination.append;
  assign write_data_record_o = return_destination.record;
  assign write_data_beat_o = return_destination.beat;
  assign write_data_tag_o = tail_data_i.tag;
  assign write_data_o = tail_data_i.data;
  assign cell_data_valid_o = tail_data_valid_i && return_destination.append;
  assign cell_data_index_o = return_destination.index;
  assign cell_data_queue_o = return_destination.queue;
  assign cell_data_tag_o = tail_data_i.tag;
  assign cell_data_o = tail_data_i.data;

  // Flush match and idle
  always_comb begin
    for (int unsigned i = 0; i < JOB_ENTRIES; i++) begin
      job_match[i] = job_live_q[i] && jobs_q[i].queue == match_queue_i;
      job_write[i] = job_live_q[i] && jobs_q[i].kind == JOB_WRITE;
    end
    for (int unsigned i = 0; i < TAIL_READ_LATENCY; i++) begin
      flight_valid[i] = flight_q[i].valid;
      flight_match[i] = flight_q[i].valid && flight_q[i].queue == match_queue_i;
    end
  end

  assign match_o = |job_match || |flight_match || (head_valid_q && head_q.queue == match_queue_i)
      || (read1_valid_q && read1_queue_q == match_queue_i)
      || (issue_destination_q.valid && issue_destination_q.queue == match_queue_i);
  assign idle_o = !head_valid_q && job_count_q == '0 && !read1_valid_q && !release1_q
      && !read_valid_q && !free_valid_q && !issue_destination_q.valid && flight_valid == '0;

  // Assertions
  logic job_overflow;

  assign job_overflow = job_count_q + job_count_t'(store_write) + job_count_t'(store_cell)
      > job_count_t'(JOB_ENTRIES);

  `PBM_ASSERT(job_count_range_a, job_count_q <= job_count_t'(JOB_ENTRIES))
  `PBM_ASSERT_NEVER(job_overflow_a, job_overflow)
  `PBM_ASSERT_NEVER(cell_job_refused_a, cell_job_valid_i && !cell_job_ready_o)
  `PBM_ASSERT_NEVER(empty_job_a, cell_job_valid_i && cell_job_cells_i == '0)
  `PBM_ASSERT_NEVER(double_free_a, tail_free_valid_o && tail_read_valid_o && tail_read_o.free_slot)
  `PBM_ASSERT(write_space_range_a, write_space_q <= space_t'(WRITE_CELLS))
  `PBM_ASSERT_NEVER(skip_unshared_a, head_skip && !claimed_q[head.record])
  `PBM_ASSERT_NEVER(slot_port_conflict_a, issue && head.kind == JOB_CLAIM && release_go)
  `PBM_ASSERT(return_expected_a, tail_data_valid_i == return_destination.valid)
  `PBM_ASSERT_NEVER(return_queue_a,
                    tail_data_valid_i && tail_data_i.queue != return_destination.queue)
  `PBM_ASSERT_KNOWN(read_valid_known_a, tail_read_valid_o)
  `PBM_ASSERT_KNOWN(free_valid_known_a, tail_free_valid_o)

endmodule
