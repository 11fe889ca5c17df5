// APB4 registers, counters and mode control

`include "pbm_assert.svh"

module pbm_regs
  import pbm_pkg::*;
#(
    parameter mode_table_t MODE_TABLE = DEFAULT_MODE_TABLE
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic [APB_ADDR_BITS-1:0] paddr_i,
    input  logic [APB_DATA_BITS-1:0] pwdata_i,
    input  logic [APB_STRB_BITS-1:0] pstrb_i,
    input  logic [              2:0] pprot_i,
    output logic [APB_DATA_BITS-1:0] prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o,

    output pbm_cfg_t cfg_o,
    output logic     hold_o,
    output logic     clear_o,

    input logic cell_offered_i,
    input logic request_offered_i,
    input unit_flags_t idle_i,

    output logic flush_start_o,
    output queue_t flush_queue_o,
    input flush_state_t flush_i,
    input logic flush_done_i,

    input ingress_events_t ingress_events_i,
    input request_events_t request_events_i,
    input egress_events_t  egress_events_i,
    input memory_events_t  memory_events_i,

    input slot_count_t tail_occupancy_i,
    input slot_count_t tail_high_water_i,
    input slot_count_t head_occupancy_i,
    input slot_count_t head_high_water_i,
    input page_count_t free_pages_i,
    input logic        pages_exhausted_i,

    output queue_t       occupancy_queue_o,
    input  queue_count_t occupancy_i,

    output logic irq_o
);

  typedef logic [APB_DATA_BITS-1:0] word_t;

  // Register offsets
  localparam word_t ID_VALUE = 32'h5042_4D01;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_MODE = 12'h004;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_LAZY_THRESHOLD = 12'h00C;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_HIGH_WATERMARK = 12'h010;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_DRAM_BASE = 12'h018;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_PAGE_LIMIT = 12'h01C;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_FREE_PAGES = 12'h020;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_ERROR_STATUS = 12'h024;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_IRQ_ENABLE = 12'h028;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_FLUSH = 12'h02C;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_TAIL_OCCUPANCY = 12'h030;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_TAIL_HIGH_WATER = 12'h034;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_HEAD_OCCUPANCY = 12'h038;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_HEAD_HIGH_WATER = 12'h03C;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_COUNTERS = 12'h100;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_QUEUE_OCCUPANCY = 12'h800;

  // Counters in address order
  typedef enum int unsigned {
    COUNT_CELLS_ACCEPTED,
    COUNT_CELLS_DEPARTED,
    COUNT_DROP_INVALID,
    COUNT_DROP_FLUSHING,
    COUNT_DROP_TAIL_OVERFLOW,
    COUNT_DROP_BUFFER_FULL,
    COUNT_REQUESTS_ACCEPTED,
    COUNT_REFUSED_EMPTY,
    COUNT_REFUSED_INVALID,
    COUNT_REFUSED_FLUSHED,
    COUNT_HEAD_MISSES,
    COUNT_POISONED_SENT,
    COUNT_READ_SLVERR,
    COUNT_READ_DECERR,
    COUNT_WRITE_SLVERR,
    COUNT_WRITE_DECERR,
    COUNT_CONTRACT_VIOLATIONS,
    COUNT_LATE_RESPONSES,
    COUNT_READ_BURSTS,
    COUNT_WRITE_BURSTS,
    COUNT_FLUSHES,
    COUNT_MODE_REFUSED,
    COUNT_READ_TIMEOUTS,
    COUNT_WRITE_TIMEOUTS,
    NUM_COUNTERS
  } counter_e;

  localparam int unsigned COUNTER_INDEX_BITS = $clog2(NUM_COUNTERS);

  typedef logic [COUNTER_INDEX_BITS-1:0] counter_index_t;

  // Error status bits
  typedef enum int unsigned {
    ERROR_MODE_REFUSED,
    ERROR_READ,
    ERROR_WRITE,
    ERROR_CONTRACT,
    ERROR_READ_TIMEOUT,
    ERROR_WRITE_TIMEOUT,
    ERROR_LATE_RESPONSE,
    ERROR_PAGES_EXHAUSTED,
    ERROR_HEAD_MISS,
    ERROR_TAIL_OVERFLOW,
    ERROR_FLUSH_REFUSED,
    NUM_ERRORS
  } error_e;

  typedef logic [NUM_ERRORS-1:0] errors_t;

  // Mode change sequence
  // hold_o covers the configuration switch one cycle ahead of clear_o and
  // two cycles after it, so every unit clears under the new configuration.
  localparam int unsigned HOLD_CYCLES = 5;
  localparam int unsigned CLEAR_AT = 3;
  localparam int unsigned HOLD_BITS = $clog2(HOLD_CYCLES + 1);
  localparam int unsigned OCCUPANCY_WAIT = 2;

  typedef logic [HOLD_BITS-1:0] hold_count_t;

  localparam slot_count_t LAZY_THRESHOLD_RESET = slot_count_t'(1024);
  localparam slot_count_t HIGH_WATERMARK_RESET = slot_count_t'(3072);
  localparam page_count_t PAGE_LIMIT_MAX = page_count_t'(NUM_PAGES);

  // APB phases
  logic active_q;
  logic setup;
  logic access;
  logic write_fire;
  logic [APB_ADDR_BITS-1:0] write_addr_q;
  word_t write_mask;
  word_t read_data_d;
  word_t read_data_q;
  logic read_error_d;
  logic error_q;
  logic occupancy_read_d;
  logic occupancy_read_q;
  logic [1:0] occupancy_wait_q;
  queue_t occupancy_queue_q;

  // Registers
  mode_e mode_q;
  slot_count_t lazy_threshold_q;
  slot_count_t high_watermark_q;
  dram_base_t dram_base_q;
  page_count_t page_limit_q;
  errors_t error_status_q;
  errors_t error_status_d;
  errors_t error_set;
  errors_t error_clear;
  errors_t irq_enable_q;
  logic irq_q;
  pbm_cfg_t cfg_d;
  pbm_cfg_t cfg_q;

  // Mode and flush control
  hold_count_t hold_count_d;
  hold_count_t hold_count_q;
  logic clear_q;
  logic config_allowed;
  logic mode_write;
  logic mode_accept;
  logic limit_write;
  logic limit_accept;
  logic config_refuse;
  logic flush_write;
  logic flush_accept;
  logic flush_refuse;
  logic flush_busy;
  logic flush_pending_q;
  queue_t flush_queue_q;

  // Counters
  counter_t counters_q[NUM_COUNTERS];
  logic [NUM_COUNTERS-1:0] count;

  logic idle;
  logic unused_inputs;

  // Tie off inputs the register map does not use
  assign unused_inputs = ^{pprot_i, request_events_i.real_request,
                           egress_events_i.placeholder_sent, flush_i.queue};

  assign idle = (&idle_i) && !flush_busy;

  // Decode in the setup phase
  // A read is sampled in its setup cycle and returned from a register, so a
  // counter read in the cycle it increments returns the old value. The
  // counter block is aligned, so the low address bits index it directly.
  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;

  function automatic logic [APB_ADDR_BITS-1:0] counter_addr(counter_e index);
    return ADDR_COUNTERS + (APB_ADDR_BITS)'(index << 2);
  endfunction

  always_comb begin
    counter_index_t counter_index;
    read_data_d      = '0;
    read_error_d     = 1'b0;
    occupancy_read_d = 1'b0;
    counter_index    = paddr_i[COUNTER_INDEX_BITS+1:2];
    if (paddr_i[1:0] != 2'b00) begin
      read_error_d = 1'b1;
    end else if (paddr_i >= ADDR_QUEUE_OCCUPANCY) begin
      occupancy_read_d = !pwrite_i;
    end else if ((paddr_i >= ADDR_COUNTERS) && (paddr_i < counter_addr(NUM_COUNTERS))) begin
      read_data_d = counters_q[counter_index];
    end else begin
      case (paddr_i)
        ADDR_ID: read_data_d = ID_VALUE;
        ADDR_MODE: read_data_d = word_t'(mode_q);
        ADDR_STATUS: read_data_d = word_t'({pages_exhausted_i, flush_busy, hold_o, idle});
        ADDR_LAZY_THRESHOLD: read_data_d = word_t'(lazy_threshold_q);
        ADDR_HIGH_WATERMARK: read_data_d = word_t'(high_watermark_q);
        ADDR_DRAM_BASE: read_data_d = word_t'(dram_base_q);
        ADDR_PAGE_LIMIT: read_data_d = word_t'(page_limit_q);
        ADDR_FREE_PAGES: read_data_d = word_t'(free_pages_i);
        ADDR_ERROR_STATUS: read_data_d = word_t'(error_status_q);
        ADDR_IRQ_ENABLE: read_data_d = word_t'(irq_enable_q);
        ADDR_FLUSH:
        read_data_d = {flush_busy, {(APB_DATA_BITS - QUEUE_BITS - 1) {1'b0}}, flush_queue_q};
        ADDR_TAIL_OCCUPANCY: read_data_d = word_t'(tail_occupancy_i);
        ADDR_TAIL_HIGH_WATER: read_data_d = word_t'(tail_high_water_i);
        ADDR_HEAD_OCCUPANCY: read_data_d = word_t'(head_occupancy_i);
        ADDR_HEAD_HIGH_WATER: read_data_d = word_t'(head_high_water_i);
        default: read_error_d = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q          <= 1'b0;
      read_data_q       <= '0;
      error_q           <= 1'b0;
      occupancy_read_q  <= 1'b0;
      occupancy_wait_q  <= '0;
      occupancy_queue_q <= '0;
      write_addr_q      <= '0;
    end else begin
      active_q <= 1'b1;
      if (setup) begin
        read_data_q      <= read_data_d;
        error_q          <= read_error_d;
        occupancy_read_q <= occupancy_read_d;
        occupancy_wait_q <= occupancy_read_d ? 2'(OCCUPANCY_WAIT) : '0;
        write_addr_q     <= paddr_i;
        if (occupancy_read_d) begin
          occupancy_queue_q <= paddr_i[QUEUE_BITS+1:2];
        end
      end else if (access && (occupancy_wait_q != '0)) begin
        occupancy_wait_q <= occupancy_wait_q - 1'b1;
      end
    end
  end

  // Complete the access phase
  // A queue occupancy read presents its queue from the first access cycle
  // and takes the occupancy two cycles later.
  assign pready_o = access && active_q && (occupancy_wait_q == '0);
  assign pslverr_o = pready_o && error_q;
  assign prdata_o = occupancy_read_q ? word_t'(occupancy_i) : read_data_q;
  assign occupancy_queue_o = occupancy_queue_q;

  assign write_fire = pready_o && pwrite_i && !error_q;

  always_comb begin
    for (int i = 0; i < APB_STRB_BITS; i++) begin
      write_mask[i*8+:8] = {8{pstrb_i[i]}};
    end
  end

  function automatic word_t merge(word_t current);
    return (current & ~write_mask) | (pwdata_i & write_mask);
  endfunction

  // Accept or refuse mode and page limit writes
  // A PAGE_LIMIT write runs the mode change sequence, because the page
  // allocator takes the new region only at the clear.
  assign config_allowed = idle && !hold_o && !cell_offered_i && !request_offered_i;
  assign mode_write = write_fire && (write_addr_q == ADDR_MODE) && (&pstrb_i);
  assign mode_accept = mode_write && config_allowed && (pwdata_i < word_t'(NUM_MODES));
  assign limit_write = write_fire && (write_addr_q == ADDR_PAGE_LIMIT);
  assign limit_accept = limit_write && config_allowed;
  assign config_refuse = (mode_write && !mode_accept) || (limit_write && !limit_accept);

  always_comb begin
    hold_count_d = hold_count_q;
    if (mode_accept || limit_accept) begin
      hold_count_d = hold_count_t'(HOLD_CYCLES);
    end else if (hold_count_q != '0) begin
      hold_count_d = hold_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q       <= MODE_LOOKAHEAD_512;
      hold_count_q <= '0;
      clear_q      <= 1'b0;
    end else begin
      if (mode_accept) begin
        mode_q <= mode_e'(pwdata_i[1:0]);
      end
      hold_count_q <= hold_count_d;
      clear_q      <= hold_count_d == hold_count_t'(HOLD_CYCLES + 1 - CLEAR_AT);
    end
  end

  assign hold_o = hold_count_q != '0;
  assign clear_o = clear_q;

  // Start flushes
  // The start is driven in the access cycle of the write, so the sequencer
  // reports the flush from the following cycle. A start stays pending until
  // then, and a second command meanwhile is refused like one during a flush.
  assign flush_busy = flush_pending_q || flush_i.active;
  assign flush_write = write_fire && (write_addr_q == ADDR_FLUSH) && (&pstrb_i) &&
      pwdata_i[APB_DATA_BITS-1];
  assign flush_accept = flush_write && !flush_busy && !hold_o;
  assign flush_refuse = flush_write && !flush_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_pending_q <= 1'b0;
      flush_queue_q   <= '0;
    end else begin
      if (flush_accept) begin
        flush_pending_q <= 1'b1;
        flush_queue_q   <= pwdata_i[QUEUE_BITS-1:0];
      end else if (flush_i.active || flush_done_i) begin
        flush_pending_q <= 1'b0;
      end
    end
  end

  assign flush_start_o = flush_accept;
  assign flush_queue_o = flush_accept ? pwdata_i[QUEUE_BITS-1:0] : flush_queue_q;

  // Write the read-write registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lazy_threshold_q <= LAZY_THRESHOLD_RESET;
      high_watermark_q <= HIGH_WATERMARK_RESET;
      dram_base_q      <= '0;
      page_limit_q     <= PAGE_LIMIT_MAX;
      irq_enable_q     <= '0;
    end else if (write_fire) begin
      case (write_addr_q)
        ADDR_LAZY_THRESHOLD: lazy_threshold_q <= slot_count_t'(merge(word_t'(lazy_threshold_q)));
        ADDR_HIGH_WATERMARK: high_watermark_q <= slot_count_t'(merge(word_t'(high_watermark_q)));
        ADDR_DRAM_BASE: dram_base_q <= dram_base_t'(merge(word_t'(dram_base_q)));
        ADDR_PAGE_LIMIT: begin
          if (limit_accept) begin
            page_limit_q <= page_count_t'(merge(word_t'(page_limit_q)));
          end
        end
        ADDR_IRQ_ENABLE: irq_enable_q <= errors_t'(merge(word_t'(irq_enable_q)));
        default: ;
      endcase
    end
  end

  // Set and clear sticky errors
  // A bit set in the cycle of its write-one-to-clear stays set.
  always_comb begin
    error_set = '0;
    error_set[ERROR_MODE_REFUSED] = config_refuse;
    error_set[ERROR_READ] = memory_events_i.read_slverr || memory_events_i.read_decerr;
    error_set[ERROR_WRITE] = memory_events_i.write_slverr || memory_events_i.write_decerr;
    error_set[ERROR_CONTRACT] = memory_events_i.contract_violation;
    error_set[ERROR_READ_TIMEOUT] = memory_events_i.read_timeout;
    error_set[ERROR_WRITE_TIMEOUT] = memory_events_i.write_timeout;
    error_set[ERROR_LATE_RESPONSE] = memory_events_i.late_response;
    error_set[ERROR_PAGES_EXHAUSTED] = pages_exhausted_i;
    error_set[ERROR_HEAD_MISS] = egress_events_i.head_miss;
    error_set[ERROR_TAIL_OVERFLOW] = ingress_events_i.dropped &&
        (ingress_events_i.drop_cause == DROP_TAIL_OVERFLOW);
    error_set[ERROR_FLUSH_REFUSED] = flush_refuse;

    error_clear = '0;
    if (write_fire && (write_addr_q == ADDR_ERROR_STATUS)) begin
      error_clear = errors_t'(pwdata_i & write_mask);
    end
    error_status_d = (error_status_q & ~error_clear) | error_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_status_q <= '0;
      irq_q          <= 1'b0;
    end else begin
      error_status_q <= error_status_d;
      irq_q          <= |(error_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Count events
  always_comb begin
    count = '0;
    count[COUNT_CELLS_ACCEPTED] = ingress_events_i.accepted;
    count[COUNT_CELLS_DEPARTED] = egress_events_i.departed;
    count[COUNT_DROP_INVALID] = ingress_events_i.dropped &&
        (ingress_events_i.drop_cause == DROP_INVALID);
    count[COUNT_DROP_FLUSHING] = ingress_events_i.dropped &&
        (ingress_events_i.drop_cause == DROP_FLUSHING);
    count[COUNT_DROP_TAIL_OVERFLOW] = ingress_events_i.dropped &&
        (ingress_events_i.drop_cause == DROP_TAIL_OVERFLOW);
    count[COUNT_DROP_BUFFER_FULL] = ingress_events_i.dropped &&
        (ingress_events_i.drop_cause == DROP_BUFFER_FULL);
    count[COUNT_REQUESTS_ACCEPTED] = request_events_i.accepted;
    count[COUNT_REFUSED_EMPTY] = request_events_i.refused_empty;
    count[COUNT_REFUSED_INVALID] = request_events_i.refused_invalid;
    count[COUNT_REFUSED_FLUSHED] = request_events_i.refused_flushed;
    count[COUNT_HEAD_MISSES] = egress_events_i.head_miss;
    count[COUNT_POISONED_SENT] = egress_events_i.poison_sent;
    count[COUNT_READ_SLVERR] = memory_events_i.read_slverr;
    count[COUNT_READ_DECERR] = memory_events_i.read_decerr;
    count[COUNT_WRITE_SLVERR] = memory_events_i.write_slverr;
    count[COUNT_WRITE_DECERR] = memory_events_i.write_decerr;
    count[COUNT_CONTRACT_VIOLATIONS] = memory_events_i.contract_violation;
    count[COUNT_LATE_RESPONSES] = memory_events_i.late_response;
    count[COUNT_READ_BURSTS] = memory_events_i.read_burst;
    count[COUNT_WRITE_BURSTS] = memory_events_i.write_burst;
    count[COUNT_FLUSHES] = flush_done_i;
    count[COUNT_MODE_REFUSED] = config_refuse;
    count[COUNT_READ_TIMEOUTS] = memory_events_i.read_timeout;
    count[COUNT_WRITE_TIMEOUTS] = memory_events_i.write_timeout;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        counters_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (count[i]) begin
          counters_q[i] <= counters_q[i] + 1'b1;
        end
      end
    end
  end

  // Register the configuration
  always_comb begin
    cfg_d.mode = mode_q;
    cfg_d.mode_cfg = MODE_TABLE[mode_q];
    cfg_d.lazy_threshold = lazy_threshold_q;
    cfg_d.high_watermark = high_watermark_q;
    cfg_d.dram_base = dram_base_q;
    cfg_d.page_limit = (page_limit_q > PAGE_LIMIT_MAX) ? PAGE_LIMIT_MAX : page_limit_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q.mode           <= MODE_LOOKAHEAD_512;
      cfg_q.mode_cfg       <= MODE_TABLE[MODE_LOOKAHEAD_512];
      cfg_q.lazy_threshold <= LAZY_THRESHOLD_RESET;
      cfg_q.high_watermark <= HIGH_WATERMARK_RESET;
      cfg_q.dram_base      <= '0;
      cfg_q.page_limit     <= PAGE_LIMIT_MAX;
    end else begin
      cfg_q <= cfg_d;
    end
  end

  assign cfg_o = cfg_q;

  // Assertions
  `PBM_ASSERT_KNOWN(psel_known_a, psel_i)
  `PBM_ASSERT_KNOWN(penable_known_a, penable_i)
  `PBM_ASSERT(access_follows_setup_a, setup |=> access)
  `PBM_ASSERT_STABLE(apb_request_stable_a, access, pready_o, {psel_i, pwrite_i, paddr_i, pwdata_i,
                                                              pstrb_i})
  `PBM_ASSERT(mode_in_table_a, int'(mode_q) < NUM_MODES)
  `PBM_ASSERT_NEVER(clear_without_hold_a, clear_o && !hold_o)
  `PBM_ASSERT_NEVER(limit_change_outside_hold_a, (cfg_q.page_limit != $past(cfg_q.page_limit)
                    ) && !hold_o && !$past(hold_o))
  `PBM_ASSERT_NEVER(flush_start_while_busy_a, flush_start_o && flush_i.active)
  `PBM_ASSERT_NEVER(flush_done_idle_a, flush_done_i && !flush_i.active)

endmodule
