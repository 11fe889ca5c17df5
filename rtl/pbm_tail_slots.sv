// Tail slot free list

`include "pbm_assert.svh"

module pbm_tail_slots
  import pbm_pkg::*;
#(
    parameter int unsigned PREFETCH_SLOTS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    output logic  alloc_valid_o,
    output slot_t alloc_slot_o,
    input  logic  alloc_take_i,

    input logic  free_valid_i,
    input slot_t free_slot_i,
    input logic  reclaim_valid_i,
    input slot_t reclaim_slot_i,

    output slot_count_t occupancy_o,
    output slot_count_t high_water_o,
    output logic        idle_o
);

  // The free FIFO is split into two banks by entry parity, so a freed slot
  // and a reclaimed slot can both be pushed in one cycle.
  localparam int unsigned BANK_SLOTS = CELL_SLOTS / 2;
  localparam int unsigned ROW_BITS = SLOT_BITS - 1;
  localparam int unsigned PREFETCH_COUNT_BITS = $clog2(PREFETCH_SLOTS + 1);
  localparam slot_count_t ALL_SLOTS = slot_count_t'(CELL_SLOTS);

  typedef logic [ROW_BITS-1:0] row_t;
  typedef logic [PREFETCH_COUNT_BITS-1:0] prefetch_count_t;

  // Never-used counter
  slot_count_t           never_used_d;
  slot_count_t           never_used_q;
  logic                  fresh;

  // Free FIFO pointers and count
  slot_t                 write_pointer_d;
  slot_t                 write_pointer_q;
  slot_t                 read_pointer_d;
  slot_t                 read_pointer_q;
  slot_count_t           stored_d;
  slot_count_t           stored_q;

  // Refill of the prefetch
  logic                  read_pending_q;
  logic                  read_bank_q;
  logic                  refill;
  logic                  fresh_push;
  logic                  prefetch_push;
  slot_t                 prefetch_data;
  logic                  prefetch_ready;
  prefetch_count_t       prefetch_count;
  logic                  prefetch_room;

  // Occupancy
  slot_count_t           used_d;
  slot_count_t           used_q;
  slot_count_t           high_water_q;

  // Push lanes
  logic                  first_valid;
  slot_t                 first_slot;
  slot_t                 first_pointer;
  logic                  second_valid;
  slot_t                 second_pointer;
  logic            [1:0] push_count;

  // Bank ports
  logic            [1:0] bank_write;
  row_t            [1:0] bank_write_row;
  slot_t           [1:0] bank_write_data;
  logic            [1:0] bank_read;
  slot_t           [1:0] bank_read_data;

  assign fresh = never_used_q != ALL_SLOTS;

  // Order the two pushes of a cycle
  assign first_valid = (free_valid_i || reclaim_valid_i) && !clear_i;
  assign first_slot = free_valid_i ? free_slot_i : reclaim_slot_i;
  assign second_valid = free_valid_i && reclaim_valid_i && !clear_i;
  assign first_pointer = write_pointer_q;
  assign second_pointer = write_pointer_q + 1'b1;
  assign push_count = {1'b0, first_valid} + {1'b0, second_valid};

  // Steer each push to the bank of its entry
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_write[bank] = 1'b0;
      bank_write_row[bank] = first_pointer[SLOT_BITS-1:1];
      bank_write_data[bank] = first_slot;
      if (first_valid && (first_pointer[0] == bank[0])) begin
        bank_write[bank] = 1'b1;
      end else if (second_valid && (second_pointer[0] == bank[0])) begin
        bank_write[bank] = 1'b1;
        bank_write_row[bank] = second_pointer[SLOT_BITS-1:1];
        bank_write_data[bank] = reclaim_slot_i;
      end
    end
  end

  // Fill the prefetch
  // Fresh slots are used until the never-used counter is exhausted, and only
  // then does the free FIFO feed the prefetch, so the two sources never push
  // in one cycle.
  assign prefetch_room = (32'(prefetch_count) + 32'(read_pending_q)) < PREFETCH_SLOTS;
  assign fresh_push = fresh && prefetch_room && !clear_i;
  assign refill = !fresh && (stored_q != '0) && prefetch_room && !clear_i;
  assign prefetch_push = (fresh_push || read_pending_q) && !clear_i;
  assign prefetch_data = read_pending_q ? bank_read_data[read_bank_q] : slot_t'(never_used_q);

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_read[bank] = refill && (read_pointer_q[0] == bank[0]);
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    pbm_ram_1r1w #(
        .DEPTH(BANK_SLOTS),
        .WIDTH(SLOT_BITS)
    ) u_ram (
        .clk_i       (clk_i),
        .write_en_i  (bank_write[bank]),
        .write_addr_i(bank_write_row[bank]),
        .write_data_i(bank_write_data[bank]),
        .read_en_i   (bank_read[bank]),
        .read_addr_i (read_pointer_q[SLOT_BITS-1:1]),
        .read_data_o (bank_read_data[bank])
    );
  end

  pbm_fifo #(
      .T    (slot_t),
      .DEPTH(PREFETCH_SLOTS)
  ) u_prefetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(prefetch_push),
      .push_ready_o(prefetch_ready),
      .push_data_i (prefetch_data),
      .pop_valid_o (alloc_valid_o),
      .pop_ready_i (alloc_take_i && !clear_i),
      .pop_data_o  (alloc_slot_o),
      .count_o     (prefetch_count)
  );

  // Next pointers and counts
  always_comb begin
    never_used_d = never_used_q;
    write_pointer_d = write_pointer_q + slot_t'(push_count);
    read_pointer_d = read_pointer_q;
    stored_d = stored_q + slot_count_t'(push_count);
    used_d = used_q - slot_count_t'(push_count);
    if (fresh_push) begin
      never_used_d = never_used_q + 1'b1;
    end
    if (refill) begin
      read_pointer_d = read_pointer_q + 1'b1;
      stored_d = stored_d - 1'b1;
    end
    if (alloc_take_i && alloc_valid_o) begin
      used_d = used_d + 1'b1;
    end
    if (clear_i) begin
      never_used_d = '0;
      write_pointer_d = '0;
      read_pointer_d = '0;
      stored_d = '0;
      used_d = '0;
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      never_used_q    <= '0;
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      read_pending_q  <= 1'b0;
      read_bank_q     <= 1'b0;
      used_q          <= '0;
      high_water_q    <= '0;
    end else begin
      never_used_q    <= never_used_d;
      write_pointer_q <= write_pointer_d;
      read_pointer_q  <= read_pointer_d;
      stored_q        <= stored_d;
      read_pending_q  <= refill;
      read_bank_q     <= read_pointer_q[0];
      used_q          <= used_d;
      if (used_d > high_water_q) begin
        high_water_q <= used_d;
      end
    end
  end

  assign occupancy_o = used_q;
  assign high_water_o = high_water_q;
  assign idle_o = !read_pending_q;

  // Assertions
  if ((1 << SLOT_BITS) != CELL_SLOTS) begin : g_slots_check
    $error("pbm_tail_slots: CELL_SLOTS must be a power of two");
  end

  `PBM_ASSERT_KNOWN(take_known_a, alloc_take_i)
  `PBM_ASSERT_KNOWN(free_known_a, free_valid_i)
  `PBM_ASSERT_KNOWN(reclaim_known_a, reclaim_valid_i)
  `PBM_ASSERT_NEVER(take_empty_a, alloc_take_i && !alloc_valid_o)
  `PBM_ASSERT_NEVER(prefetch_overflow_a, prefetch_push && !prefetch_ready)
  `PBM_ASSERT_NEVER(source_clash_a, fresh_push && read_pending_q)
  `PBM_ASSERT(stored_range_a, stored_q <= ALL_SLOTS)
  `PBM_ASSERT(used_range_a, used_q <= ALL_SLOTS)
  `PBM_ASSERT_NEVER(over_free_a, 32'(push_count) > 32'(used_q))
`ifndef SYNTHESIS
  // Every slot is used, never used, stored in the free FIFO or prefetched
  int unsigned slots_free;
  assign slots_free = 32'(ALL_SLOTS - never_used_q) + 32'(stored_q) + 32'(prefetch_count)
      + 32'(read_pending_q);

  `PBM_ASSERT(slots_conserved_a, 32'(used_q) + slots_free == CELL_SLOTS)

  // Track which slots are handed out
  logic [CELL_SLOTS-1:0] slot_owned_q;
  logic                  alloc_owned;
  logic                  free_unowned;
  logic                  reclaim_unowned;

  assign alloc_owned = alloc_take_i && slot_owned_q[alloc_slot_o];
  assign free_unowned = free_valid_i && !slot_owned_q[free_slot_i];
  assign reclaim_unowned = reclaim_valid_i && !slot_owned_q[reclaim_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_owned_q <= '0;
    end else if (clear_i) begin
      slot_owned_q <= '0;
    end else begin
      if (alloc_take_i && alloc_valid_o) begin
        slot_owned_q[alloc_slot_o] <= 1'b1;
      end
      if (free_valid_i) begin
        slot_owned_q[free_slot_i] <= 1'b0;
      end
      if (reclaim_valid_i) begin
        slot_owned_q[reclaim_slot_i] <= 1'b0;
      end
    end
  end

  `PBM_ASSERT_NEVER(alloc_owned_a, alloc_owned)
  `PBM_ASSERT_NEVER(free_unowned_a, free_unowned)
  `PBM_ASSERT_NEVER(reclaim_unowned_a, reclaim_unowned)
  `PBM_ASSERT_NEVER(free_twice_a,
                    free_valid_i && reclaim_valid_i && (free_slot_i == reclaim_slot_i))
`endif

endmodule
