// Armadale-PBM shared definitions

package pbm_pkg;

  // Sizes
`ifndef PBM_MAX_QUEUES
  `define PBM_MAX_QUEUES 512
`endif
`ifndef PBM_CELL_SLOTS
  `define PBM_CELL_SLOTS 4096
`endif
`ifndef PBM_NUM_PAGES
  `define PBM_NUM_PAGES 32768
`endif
`ifndef PBM_CELL_BITS
  `define PBM_CELL_BITS 1024
`endif

  localparam int unsigned MAX_QUEUES = `PBM_MAX_QUEUES;
  localparam int unsigned QUEUE_BITS = $clog2(MAX_QUEUES);
  localparam int unsigned PART_BITS = QUEUE_BITS + 1;
  localparam int unsigned CELL_SLOTS = `PBM_CELL_SLOTS;
  localparam int unsigned SLOT_BITS = $clog2(CELL_SLOTS);
  localparam int unsigned SLOT_COUNT_BITS = SLOT_BITS + 1;
  localparam int unsigned NUM_PAGES = `PBM_NUM_PAGES;
  localparam int unsigned PAGE_BITS = $clog2(NUM_PAGES);
  localparam int unsigned PAGE_COUNT_BITS = PAGE_BITS + 1;
  localparam int unsigned PAGE_BYTES = 65536;
  localparam int unsigned CELL_BYTES = 128;
  localparam int unsigned CELL_BITS = `PBM_CELL_BITS;
  localparam int unsigned TAG_BITS = 16;

  // Block geometry
  localparam int unsigned MAX_BLOCK_CELLS = 16;
  localparam int unsigned BEAT_BITS = $clog2(MAX_BLOCK_CELLS);
  localparam int unsigned BLOCK_CELL_BITS = BEAT_BITS + 1;
  localparam int unsigned MAX_PAGE_BLOCKS = 128;
  localparam int unsigned PAGE_BLOCK_BITS = $clog2(MAX_PAGE_BLOCKS);

  // Delay line
  localparam int unsigned DELAY_SLOTS = 4096;
  localparam int unsigned DL_BITS = $clog2(DELAY_SLOTS);

  // Per-queue cell counts reach every cell DRAM can hold
  localparam int unsigned QUEUE_COUNT_BITS = PAGE_BITS + $clog2(PAGE_BYTES / CELL_BYTES) + 1;

  // AXI4 manager
  localparam int unsigned AXI_ADDR_BITS = 40;
  localparam int unsigned AXI_DATA_BITS = CELL_BITS;
  localparam int unsigned AXI_STRB_BITS = AXI_DATA_BITS / 8;
  localparam int unsigned AXI_USER_BITS = TAG_BITS;
  localparam int unsigned AXI_ID_BITS = 5;
  localparam int unsigned READ_IDS = 1 << AXI_ID_BITS;
  localparam int unsigned READ_ID_COUNT_BITS = AXI_ID_BITS + 1;
  localparam int unsigned WRITE_RECORDS = 32;
  localparam int unsigned WRITE_INDEX_BITS = $clog2(WRITE_RECORDS);
  localparam int unsigned READ_SEQ_BITS = 16;
  localparam int unsigned DRAM_SPAN_BITS = 31;
  localparam int unsigned DRAM_BASE_BITS = AXI_ADDR_BITS - DRAM_SPAN_BITS;
  localparam logic [2:0] AXI_SIZE_CELL = 3'd7;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // APB4 subordinate
  localparam int unsigned APB_ADDR_BITS = 12;
  localparam int unsigned APB_DATA_BITS = 32;
  localparam int unsigned APB_STRB_BITS = APB_DATA_BITS / 8;

  // Counters seen by software
  localparam int unsigned COUNTER_BITS = 32;

  // Fixed timing seen at the ports
  localparam int unsigned REQUESTABLE_LAG = 3;
  localparam int unsigned EGRESS_DELAY = 4;
  localparam int unsigned TAIL_READ_LATENCY = 2;
  localparam int unsigned QUARANTINE_CYCLES = 129;
  localparam int unsigned READ_DEADLINE = 128;
  localparam int unsigned READ_DEADLINE_GRACE = 16;
  // Shortest path from a low-latency decision launch to its read command
  // at the read tracker: 3 tournament cycles and 10 from grant to command
  localparam int unsigned READ_ID_LEAD = 13;
  localparam int unsigned WRITE_RESP_DEADLINE = 64;
  localparam int unsigned WRITE_RESP_GRACE = 16;

  // Memory port time base, wide enough for the longer deadline
  localparam int unsigned TIME_BASE_BITS = $clog2(READ_DEADLINE + READ_DEADLINE_GRACE + 2);

  // Scalar types
  typedef logic [QUEUE_BITS-1:0] queue_t;
  typedef logic [PART_BITS-1:0] participant_t;
  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [SLOT_COUNT_BITS-1:0] slot_count_t;
  typedef logic [PAGE_BITS-1:0] page_t;
  typedef logic [PAGE_COUNT_BITS-1:0] page_count_t;
  typedef logic [PAGE_BLOCK_BITS-1:0] page_block_t;
  typedef logic [BEAT_BITS-1:0] beat_t;
  typedef logic [BLOCK_CELL_BITS-1:0] block_cells_t;
  typedef logic [DL_BITS-1:0] dl_slot_t;
  typedef logic [QUEUE_COUNT_BITS-1:0] queue_count_t;
  typedef logic [CELL_BITS-1:0] cell_data_t;
  typedef logic [TAG_BITS-1:0] tag_t;
  typedef logic [AXI_ID_BITS-1:0] axi_id_t;
  typedef logic [READ_ID_COUNT_BITS-1:0] id_count_t;
  typedef logic [READ_SEQ_BITS-1:0] read_seq_t;
  typedef logic [TIME_BASE_BITS-1:0] time_base_t;
  typedef logic [AXI_ADDR_BITS-1:0] axi_addr_t;
  typedef logic [DRAM_BASE_BITS-1:0] dram_base_t;
  typedef logic [COUNTER_BITS-1:0] counter_t;

  // Modes
  typedef enum logic [1:0] {
    MODE_LOOKAHEAD_512 = 2'd0,
    MODE_LOOKAHEAD_256 = 2'd1,
    MODE_LOW_LATENCY   = 2'd2
  } mode_e;

  localparam int unsigned NUM_MODES = 3;

  typedef enum logic {
    POLICY_ECQF = 1'b0,
    POLICY_MDQF = 1'b1
  } policy_e;

  typedef struct packed {
    policy_e policy;
    logic [QUEUE_BITS:0] num_queues;
    block_cells_t block_cells;
    logic [2:0] block_shift;
    logic [PAGE_BLOCK_BITS:0] page_blocks;
    dl_slot_t delay_entries;
    slot_count_t head_target;
    slot_count_t partial_cells;
  } mode_cfg_t;

  typedef mode_cfg_t [NUM_MODES-1:0] mode_table_t;

  // Delay-line entries D = (Q+1)(b-1) + 1 + L in lookahead modes, with
  // a latency cover L of 208 cycles.
  localparam int unsigned LATENCY_COVER = 208;
  localparam int unsigned DELAY_MODE0 = 513 * 7 + 1 + LATENCY_COVER;
  localparam int unsigned DELAY_MODE1 = 257 * 15 + 1 + LATENCY_COVER;
  localparam int unsigned DELAY_MODE2 = 132;

  // Low-latency head target: the MDQF deficit bound b(2 + ln Q) of 25 cells,
  // one cell for the request event, b for the tournament lag, 7 for the
  // grant-to-TVALID path beyond the request-to-cell delay, b for a decision
  // that waits for a read token and 2 for back-to-back requests, rounded up
  // to a multiple of b.
  localparam int unsigned HEAD_TARGET_MODE2 = 44;

  // Most unwritten cells that partial blocks can hold, Q(b-1)
  localparam int unsigned PARTIAL_CELLS_MODE0 = 512 * 7;
  localparam int unsigned PARTIAL_CELLS_MODE1 = 256 * 15;
  localparam int unsigned PARTIAL_CELLS_MODE2 = 64 * 3;

  localparam mode_table_t DEFAULT_MODE_TABLE = '{
      2: '{
          policy: POLICY_MDQF,
          num_queues: 10'd64,
          block_cells: 5'd4,
          block_shift: 3'd2,
          page_blocks: 8'd128,
          delay_entries: dl_slot_t'(DELAY_MODE2),
          head_target: slot_count_t'(HEAD_TARGET_MODE2),
          partial_cells: slot_count_t'(PARTIAL_CELLS_MODE2)
      },
      1: '{
          policy: POLICY_ECQF,
          num_queues: 10'd256,
          block_cells: 5'd16,
          block_shift: 3'd4,
          page_blocks: 8'd32,
          delay_entries: dl_slot_t'(DELAY_MODE1),
          head_target: '0,
          partial_cells: slot_count_t'(PARTIAL_CELLS_MODE1)
      },
      0: '{
          policy: POLICY_ECQF,
          num_queues: 10'd512,
          block_cells: 5'd8,
          block_shift: 3'd3,
          page_blocks: 8'd64,
          delay_entries: dl_slot_t'(DELAY_MODE0),
          head_target: '0,
          partial_cells: slot_count_t'(PARTIAL_CELLS_MODE0)
      }
  };

  // Configuration broadcast by pbm_regs
  typedef struct packed {
    mode_e mode;
    mode_cfg_t mode_cfg;
    slot_count_t lazy_threshold;
    slot_count_t high_watermark;
    dram_base_t dram_base;
    page_count_t page_limit;
  } pbm_cfg_t;

  // Cell status on m_axis TUSER
  typedef enum logic [2:0] {
    STATUS_OK = 3'd0,
    STATUS_POISON = 3'd1,
    STATUS_EMPTY = 3'd2,
    STATUS_INVALID = 3'd3,
    STATUS_FLUSHED = 3'd4
  } cell_status_e;

  localparam int unsigned OUT_USER_BITS = $bits(cell_status_e) + TAG_BITS;

  typedef struct packed {
    cell_status_e status;
    tag_t tag;
  } out_user_t;

  // AXI responses
  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // Intake
  typedef struct packed {
    queue_t queue;
    slot_t  slot;
  } commit_t;

  typedef enum logic [1:0] {
    DROP_INVALID = 2'd0,
    DROP_FLUSHING = 2'd1,
    DROP_TAIL_OVERFLOW = 2'd2,
    DROP_BUFFER_FULL = 2'd3
  } drop_cause_e;

  typedef struct packed {
    drop_cause_e cause;
    queue_t queue;
  } drop_t;

  // Tail RAM reads by the tail writer
  typedef enum logic {
    TAIL_READ_POP  = 1'b0,
    TAIL_READ_SLOT = 1'b1
  } tail_read_mode_e;

  typedef struct packed {
    tail_read_mode_e mode;
    queue_t queue;
    slot_t slot;
    logic free_slot;
  } tail_read_req_t;

  typedef struct packed {
    queue_t queue;
    slot_t slot;
    tag_t tag;
    cell_data_t data;
  } tail_read_rsp_t;

  // Page chains
  typedef enum logic [1:0] {
    PAGE_OP_APPEND  = 2'd0,
    PAGE_OP_CONSUME = 2'd1,
    PAGE_OP_POISON  = 2'd2,
    PAGE_OP_CLAIM   = 2'd3
  } page_op_e;

  typedef struct packed {
    page_op_e op;
    queue_t queue;
    page_t page;
    page_block_t block;
  } page_req_t;

  typedef struct packed {
    page_op_e op;
    logic ok;
    page_t page;
    page_block_t block;
    logic poison;
  } page_rsp_t;

  // DRAM writes
  typedef struct packed {
    queue_t queue;
    page_t page;
    page_block_t block;
  } write_cmd_t;

  typedef struct packed {
    logic last;
    tag_t tag;
    cell_data_t data;
  } write_beat_t;

  typedef struct packed {
    logic timeout;
    axi_resp_e resp;
  } write_rsp_t;

  // DRAM reads and landings
  typedef struct packed {
    queue_t queue;
    page_t page;
    page_block_t block;
    logic poison;
    slot_t [MAX_BLOCK_CELLS-1:0] slots;
  } read_cmd_t;

  typedef struct packed {
    slot_t slot;
    logic poison;
    tag_t tag;
    cell_data_t data;
  } landing_t;

  // Ordered head appends
  typedef enum logic {
    APPEND_CELL  = 1'b0,
    APPEND_BLOCK = 1'b1
  } append_kind_e;

  typedef struct packed {
    append_kind_e kind;
    queue_t queue;
    page_t page;
    page_block_t block;
    logic poison;
    tag_t tag;
    cell_data_t data;
  } head_append_t;

  // Requests and the delay line
  typedef enum logic [2:0] {
    ENTRY_IDLE = 3'd0,
    ENTRY_REAL = 3'd1,
    ENTRY_EMPTY = 3'd2,
    ENTRY_INVALID = 3'd3,
    ENTRY_FLUSHED = 3'd4
  } entry_kind_e;

  typedef struct packed {
    participant_t queue;
    dl_slot_t slot;
  } request_event_t;

  typedef struct packed {
    entry_kind_e kind;
    queue_t queue;
  } exit_t;

  // Flush sequencing
  typedef struct packed {
    logic   active;
    queue_t queue;
  } flush_state_t;

  // Events counted by pbm_regs
  typedef struct packed {
    logic accepted;
    logic dropped;
    drop_cause_e drop_cause;
  } ingress_events_t;

  typedef struct packed {
    logic accepted;
    logic real_request;
    logic refused_empty;
    logic refused_invalid;
    logic refused_flushed;
  } request_events_t;

  typedef struct packed {
    logic departed;
    logic poison_sent;
    logic placeholder_sent;
    logic head_miss;
  } egress_events_t;

  typedef struct packed {
    logic read_burst;
    logic write_burst;
    logic read_slverr;
    logic read_decerr;
    logic write_slverr;
    logic write_decerr;
    logic contract_violation;
    logic late_response;
    logic read_timeout;
    logic write_timeout;
  } memory_events_t;

  // Per-unit idle and flush quiet reports
  typedef struct packed {
    logic ingress;
    logic tail_writer;
    logic page_alloc;
    logic lookahead;
    logic replenish;
    logic mem_port;
    logic head_egress;
  } unit_flags_t;

endpackage
