// Head slot allocator

`include "pbm_assert.svh"

module pbm_head_slots
  import pbm_pkg::*;
#(
    localparam int unsigned HALF_SLOTS = CELL_SLOTS / 2,
    localparam int unsigned INDEX_BITS = SLOT_BITS - 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         clear_i,
    input block_cells_t block_cells_i,

    // Single slots for transferred cells
    output logic  [1:0] cell_valid_o,
    output slot_t [1:0] cell_slot_o,
    input  logic        cell_take_i,
    input  logic        cell_half_i,
    output logic        prefer_half_o,

    // Prefetched group for block reservations, with the next one assembled behind it
    output logic                        group_ready_o,
    output slot_t [MAX_BLOCK_CELLS-1:0] group_slots_o,
    input  logic                        group_take_i,
    output logic  [                1:0] fill_valid_o,
    output slot_t [                1:0] fill_slot_o,

    // Link RAM writes, one bank per slot parity
    input  logic  [1:0]                 link_write_busy_i,
    output logic  [1:0]                 link_write_en_o,
    output logic  [1:0][INDEX_BITS-1:0] link_write_addr_o,
    output slot_t [1:0]                 link_write_data_o,

    // Link RAM reads of the reclaim walk
    input  logic  [1:0]                 link_read_busy_i,
    output logic  [1:0]                 link_read_en_o,
    output logic  [1:0][INDEX_BITS-1:0] link_read_addr_o,
    input  slot_t [1:0]                 link_data_i,

    // Slots read out by egress
    input logic  free_valid_i,
    input slot_t free_slot_i,

    // Lists detached by a flush
    input  logic        detach_en_i,
    input  slot_t       detach_head_i,
    input  slot_t       detach_tail_i,
    input  slot_count_t detach_count_i,
    output slot_t       release_slot_o,
    input  logic        release_landed_i,
    output logic        reclaim_empty_o,
    output logic        release_valid_o,

    output slot_count_t free_slots_o
);

  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_COUNT_BITS = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned LANE_DEPTH = PREFETCH_DEPTH / 2;
  localparam int unsigned LANE_COUNT_BITS = $clog2(LANE_DEPTH + 1);
  localparam int unsigned LINKS = MAX_BLOCK_CELLS - 1;

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [INDEX_BITS:0] half_count_t;
  typedef logic [PREFETCH_COUNT_BITS-1:0] prefetch_count_t;
  typedef logic [LANE_COUNT_BITS-1:0] lane_count_t;

  localparam half_count_t HALF_FULL = half_count_t'(HALF_SLOTS);

  // Per-half free sources
  half_count_t [1:0] unused_d;
  half_count_t [1:0] unused_q;
  half_count_t [1:0] ring_count_d;
  half_count_t [1:0] ring_count_q;
  index_t [1:0] ring_write_pointer_d;
  index_t [1:0] ring_write_pointer_q;
  index_t [1:0] ring_read_pointer_d;
  index_t [1:0] ring_read_pointer_q;
  logic [1:0] ring_pending_d;
  logic [1:0] ring_pending_q;

  logic [1:0] ring_write;
  index_t [1:0] ring_write_index;
  logic [1:0] ring_read;
  index_t [1:0] ring_read_data;

  logic [1:0] prefetch_push;
  logic [1:0] prefetch_push_ready;
  slot_t [1:0] prefetch_push_slot;
  logic [1:0] prefetch_valid;
  logic [1:0] prefetch_pair;
  slot_t [1:0] prefetch_slot;
  slot_t [1:0] prefetch_spare;
  prefetch_count_t [1:0] prefetch_count;
  logic [1:0] unused_push;
  logic [1:0] cell_taken;
  logic [1:0] fill_spare;
  slot_t [1:0] fill_slot;

  // Group assembly and the ready group
  block_cells_t fill_count_d;
  block_cells_t fill_count_q;
  block_cells_t fill_base;
  slot_t [MAX_BLOCK_CELLS-1:0] group_slot_q;
  slot_t [MAX_BLOCK_CELLS-1:0] ready_slot_q;
  logic ready_valid_q;
  block_cells_t ready_cells_q;
  logic filled;
  logic assembled;
  logic move;
  logic [1:0] fill_open;
  logic first_half;
  logic fill_first;
  logic fill_second;
  logic [LINKS-1:0] linked_d;
  logic [LINKS-1:0] linked_q;
  logic [LINKS-1:0] link_mask;
  logic [LINKS-1:0] link_pending;
  logic [LINKS-1:0] link_filled;
  logic [1:0] fill;
  beat_t [1:0] fill_position;
  logic [1:0] link_found;
  beat_t [1:0] link_pick;
  logic [1:0] group_link_write;
  logic [1:0] fetch_link;
  logic [1:0] fetch_link_bank;
  beat_t [1:0] fetch_link_position;
  slot_t [1:0] fetch_link_slot;
  slot_t [1:0] fetch_link_next;
  logic [1:0] fetch_link_write;
  logic [LINKS-1:0] group_written;
  logic [LINKS-1:0] fetch_written;

  // Links still pending in the ready group
  logic [LINKS-1:0] ready_linked_d;
  logic [LINKS-1:0] ready_linked_q;
  logic [LINKS-1:0] ready_mask;
  logic [LINKS-1:0] ready_pending;
  logic [LINKS-1:0] ready_written;
  logic ready_linked;
  logic [1:0] ready_found;
  beat_t [1:0] ready_pick;
  logic [1:0] ready_link_write;

  // Reclaim chain
  slot_t reclaim_head_d;
  slot_t reclaim_head_q;
  slot_t reclaim_tail_d;
  slot_t reclaim_tail_q;
  slot_count_t reclaim_count_d;
  slot_count_t reclaim_count_q;
  slot_t walk_head;
  logic walk_pending_d;
  logic walk_pending_q;
  logic walk_bank_q;
  logic walk;
  logic walk_continues;
  logic release_valid_d;
  logic release_valid_q;
  slot_t release_slot_q;
  logic release_fire;
  logic release_open;
  logic splice;
  logic splice_bank;

  logic prefer_half_d;
  logic prefer_half_q;

  // Walk the reclaim chain
  // The walk pops one slot per cycle with the same forwarding as the queue
  // lists. A popped slot waits in the release stage until it has landed, so
  // no slot is handed out while a read into it is outstanding.
  assign walk_head = walk_pending_q ? link_data_i[walk_bank_q] : reclaim_head_q;
  assign release_fire = release_valid_q && release_landed_i &&
      !(free_valid_i && (free_slot_i[0] == release_slot_q[0])) && !clear_i;
  assign release_open = !release_valid_q || release_fire;
  assign walk = (reclaim_count_q != '0) && release_open && !link_read_busy_i[walk_head[0]] &&
      !detach_en_i && !clear_i;
  assign walk_continues = walk && (reclaim_count_q > slot_count_t'(1));

  assign splice = detach_en_i && (detach_count_i != '0) && (reclaim_count_q != '0);
  assign splice_bank = reclaim_tail_q[0];

  always_comb begin
    link_read_en_o   = '0;
    link_read_addr_o = '0;
    if (walk_continues) begin
      link_read_en_o[walk_head[0]]   = 1'b1;
      link_read_addr_o[walk_head[0]] = walk_head[SLOT_BITS-1:1];
    end
  end

  always_comb begin
    reclaim_head_d  = walk_head;
    reclaim_tail_d  = reclaim_tail_q;
    reclaim_count_d = reclaim_count_q;
    walk_pending_d  = walk_continues;
    release_valid_d = release_valid_q && !release_fire;
    if (walk) begin
      reclaim_count_d = reclaim_count_q - 1'b1;
      release_valid_d = 1'b1;
    end
    if (detach_en_i && (detach_count_i != '0)) begin
      reclaim_tail_d  = detach_tail_i;
      reclaim_count_d = reclaim_count_q + detach_count_i;
      if (reclaim_count_q == '0) begin
        reclaim_head_d = detach_head_i;
      end
    end
    if (clear_i) begin
      reclaim_count_d = '0;
      walk_pending_d  = 1'b0;
      release_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reclaim_count_q <= '0;
      walk_pending_q  <= 1'b0;
      walk_bank_q     <= 1'b0;
      release_valid_q <= 1'b0;
    end else begin
      reclaim_count_q <= reclaim_count_d;
      walk_pending_q  <= walk_pending_d;
      release_valid_q <= release_valid_d;
      if (walk_continues) begin
        walk_bank_q <= walk_head[0];
      end
    end
  end

  // Chain pointers are qualified by the chain count
  always_ff @(posedge clk_i) begin
    reclaim_head_q <= reclaim_head_d;
    reclaim_tail_q <= reclaim_tail_d;
    if (walk) begin
      release_slot_q <= walk_head;
    end
  end

  assign release_slot_o = release_slot_q;
  assign reclaim_empty_o = (reclaim_count_q == '0) && !release_valid_q;
  assign release_valid_o = release_fire;

  // Hand out the ready group
  // A reservation takes the ready group, or the assembled one while no group
  // is ready, so back-to-back reservations need not wait for an assembly and
  // the registered ready group adds no cycle. A filled group moves to the
  // ready group with any links still pending, and assembly starts again at
  // position 0 in the cycle in which it leaves. A group is offered only once
  // all its links are written.
  assign filled = fill_count_q == block_cells_i;
  assign move = filled && (!ready_valid_q || group_take_i) && !clear_i;
  assign assembled = filled && ((linked_q & link_mask) == link_mask);
  assign ready_linked = ready_pending == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_valid_q  <= 1'b0;
      ready_linked_q <= '0;
    end else if (clear_i) begin
      ready_valid_q  <= 1'b0;
      ready_linked_q <= '0;
    end else begin
      ready_linked_q <= ready_linked_d;
      if (move) begin
        ready_valid_q <= ready_valid_q || !group_take_i;
      end else if (group_take_i) begin
        ready_valid_q <= 1'b0;
      end
    end
  end

  // Keep the size of the ready group, since the mode can change under it before the clear
  always_ff @(posedge clk_i) begin
    if (move) begin
      ready_slot_q  <= group_slot_q;
      ready_cells_q <= fill_count_q;
    end
  end

  assign group_ready_o = ready_valid_q ? ready_linked : assembled;
  assign group_slots_o = ready_valid_q ? ready_slot_q : group_slot_q;

  // Assemble the next group
  // Position i of a group is taken from half i mod 2 where it can be, so the
  // beats of a block land in alternating halves. A half that has run dry is
  // replaced by the other, and each link is written to the bank of its slot.
  // A half gives its spare slot to the group whenever it holds two, so a cell
  // taking the lead slot in the same cycle does not hold the fill back.
  for (genvar h = 0; h < 2; h++) begin : g_fill_open
    assign cell_taken[h] = cell_take_i && (cell_half_i == 1'(h));
    assign fill_open[h]  = (prefetch_pair[h] || (prefetch_valid[h] && !cell_taken[h])) && !clear_i;
    assign fill_spare[h] = prefetch_pair[h];
    assign fill_slot[h]  = fill_spare[h] ? prefetch_spare[h] : prefetch_slot[h];
  end

  assign fill_base   = move ? '0 : fill_count_q;
  assign first_half  = fill_open[fill_base[0]] ? fill_base[0] : !fill_base[0];
  assign fill_first  = (fill_base < block_cells_i) && (|fill_open);
  assign fill_second = fill_first && (fill_base + 1'b1 < block_cells_i) && fill_open[!first_half];

  always_comb begin
    fill = '0;
    fill_position = '0;
    fill[first_half] = fill_first;
    fill[!first_half] = fill_second;
    fill_position[first_half] = beat_t'(fill_base);
    fill_position[!first_half] = beat_t'(fill_base + 1'b1);
  end

  always_comb begin
    for (int i = 0; i < LINKS; i++) begin
      link_mask[i]   = block_cells_t'(i + 1) < block_cells_i;
      link_filled[i] = block_cells_t'(i + 1) < fill_count_q;
      ready_mask[i]  = block_cells_t'(i + 1) < ready_cells_q;
    end
    link_pending  = link_mask & link_filled & ~linked_q;
    ready_pending = ready_mask & ~ready_linked_q;
  end

  assign fill_valid_o = fill;
  assign fill_slot_o  = fill_slot;

  // Pick one pending link per bank, lowest position first
  always_comb begin
    link_found  = '0;
    link_pick   = '0;
    ready_found = '0;
    ready_pick  = '0;
    for (int i = LINKS - 1; i >= 0; i--) begin
      if (link_pending[i]) begin
        link_found[group_slot_q[i][0]] = 1'b1;
        link_pick[group_slot_q[i][0]]  = beat_t'(i);
      end
      if (ready_pending[i]) begin
        ready_found[ready_slot_q[i][0]] = 1'b1;
        ready_pick[ready_slot_q[i][0]]  = beat_t'(i);
      end
    end
  end

  // Finish the ready group first, then the group in assembly
  for (genvar k = 0; k < 2; k++) begin : g_group_link
    logic bank_open;

    assign bank_open = !link_write_busy_i[k] && !(splice && (splice_bank == 1'(k))) && !clear_i;
    assign ready_link_write[k] = ready_valid_q && ready_found[k] && bank_open;
    assign group_link_write[k] = link_found[k] && bank_open && !ready_link_write[k];
  end

  // Write the links of this cycle's fetches directly
  // Link 0 of the pair joins the last slot fetched before to the first one
  // fetched now, and link 1 joins the two fetched now. Each goes to a bank
  // that the lists, the splice and the pending links leave free, and a link
  // that finds no free bank is written later as a pending link.
  assign fetch_link[0] = fill_first && (fill_base != '0);
  assign fetch_link_position[0] = beat_t'(fill_count_q - 1'b1);
  assign fetch_link_slot[0] = group_slot_q[fetch_link_position[0]];
  assign fetch_link_next[0] = fill_slot[first_half];

  assign fetch_link[1] = fill_second;
  assign fetch_link_position[1] = beat_t'(fill_base);
  assign fetch_link_slot[1] = fill_slot[first_half];
  assign fetch_link_next[1] = fill_slot[!first_half];

  for (genvar j = 0; j < 2; j++) begin : g_fetch_link
    logic bank_free;

    assign fetch_link_bank[j] = fetch_link_slot[j][0];
    assign bank_free = !link_write_busy_i[fetch_link_bank[j]] &&
        !ready_link_write[fetch_link_bank[j]] && !group_link_write[fetch_link_bank[j]] &&
        !(splice && (splice_bank == fetch_link_bank[j]));
    if (j == 0) begin : g_first
      assign fetch_link_write[j] = fetch_link[j] && bank_free && !clear_i;
    end else begin : g_second
      assign fetch_link_write[j] = fetch_link[j] && bank_free && !clear_i &&
          !(fetch_link_write[0] && (fetch_link_bank[0] == fetch_link_bank[j]));
    end
  end

  always_comb begin
    link_write_en_o   = ready_link_write | group_link_write;
    link_write_addr_o = '0;
    link_write_data_o = '0;
    for (int k = 0; k < 2; k++) begin
      if (ready_link_write[k]) begin
        link_write_addr_o[k] = ready_slot_q[ready_pick[k]][SLOT_BITS-1:1];
        link_write_data_o[k] = ready_slot_q[ready_pick[k]+1'b1];
      end else begin
        link_write_addr_o[k] = group_slot_q[link_pick[k]][SLOT_BITS-1:1];
        link_write_data_o[k] = group_slot_q[link_pick[k]+1'b1];
      end
    end
    for (int j = 0; j < 2; j++) begin
      if (fetch_link_write[j]) begin
        link_write_en_o[fetch_link_bank[j]]   = 1'b1;
        link_write_addr_o[fetch_link_bank[j]] = fetch_link_slot[j][SLOT_BITS-1:1];
        link_write_data_o[fetch_link_bank[j]] = fetch_link_next[j];
      end
    end
    if (splice) begin
      link_write_en_o[splice_bank]   = 1'b1;
      link_write_addr_o[splice_bank] = reclaim_tail_q[SLOT_BITS-1:1];
      link_write_data_o[splice_bank] = detach_head_i;
    end
  end

  // Track written links
  // Pending links written in the cycle of a move belong to the leaving group,
  // and fetch links in that cycle already to the next one.
  always_comb begin
    group_written = '0;
    fetch_written = '0;
    ready_written = '0;
    for (int h = 0; h < 2; h++) begin
      if (group_link_write[h]) begin
        group_written[link_pick[h]] = 1'b1;
      end
      if (fetch_link_write[h]) begin
        fetch_written[fetch_link_position[h]] = 1'b1;
      end
      if (ready_link_write[h]) begin
        ready_written[ready_pick[h]] = 1'b1;
      end
    end
    fill_count_d = fill_base + block_cells_t'(fill_first) + block_cells_t'(fill_second);
    linked_d = (move ? '0 : (linked_q | group_written)) | fetch_written;
    ready_linked_d = move ? (linked_q | group_written) : (ready_linked_q | ready_written);
    if (clear_i) begin
      fill_count_d = '0;
      linked_d     = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_count_q <= '0;
      linked_q     <= '0;
    end else begin
      fill_count_q <= fill_count_d;
      linked_q     <= linked_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < 2; h++) begin
      if (fill[h]) begin
        group_slot_q[fill_position[h]] <= fill_slot[h];
      end
    end
  end

  // Refill each half from its free sources
  // Fresh slots come from the never-used counter until it runs out, and
  // only then from the ring, so the two never push in the same cycle.
  for (genvar h = 0; h < 2; h++) begin : g_half
    logic unused_left;
    logic free_write;
    logic fuller;
    logic lead;
    logic push_lane;
    logic [1:0] lane_push;
    logic [1:0] lane_push_ready;
    logic [1:0] lane_pop;
    logic [1:0] lane_valid;
    slot_t [1:0] lane_slot;
    lane_count_t [1:0] lane_count;

    assign unused_left = unused_q[h] != HALF_FULL;
    assign unused_push[h] = unused_left && prefetch_push_ready[h] && !clear_i;

    assign ring_read[h] = !unused_left && (ring_count_q[h] != '0) && !clear_i &&
        ({1'b0, prefetch_count[h]} + (PREFETCH_COUNT_BITS + 1)'(ring_pending_q[h]) <
         (PREFETCH_COUNT_BITS + 1)'(PREFETCH_DEPTH));

    assign prefetch_push[h] = unused_push[h] || (ring_pending_q[h] && !clear_i);
    assign prefetch_push_slot[h] = unused_push[h] ? slot_t'({unused_q[h][INDEX_BITS-1:0], 1'(h)}) :
        slot_t'({ring_read_data[h], 1'(h)});

    // Egress frees win the ring write port over the reclaim walk
    assign free_write = free_valid_i && (free_slot_i[0] == 1'(h));
    assign ring_write[h] = (free_write || (release_fire && (release_slot_q[0] == 1'(h)))) &&
        !clear_i;
    assign ring_write_index[h] = free_write ? free_slot_i[SLOT_BITS-1:1] :
        release_slot_q[SLOT_BITS-1:1];

    always_comb begin
      unused_d[h] = unused_q[h];
      ring_count_d[h] = ring_count_q[h];
      ring_write_pointer_d[h] = ring_write_pointer_q[h];
      ring_read_pointer_d[h] = ring_read_pointer_q[h];
      ring_pending_d[h] = ring_read[h];
      if (unused_push[h]) begin
        unused_d[h] = unused_q[h] + 1'b1;
      end
      if (ring_write[h]) begin
        ring_write_pointer_d[h] = ring_write_pointer_q[h] + 1'b1;
      end
      if (ring_read[h]) begin
        ring_read_pointer_d[h] = ring_read_pointer_q[h] + 1'b1;
      end
      ring_count_d[h] = ring_count_q[h] + half_count_t'(ring_write[h]) -
          half_count_t'(ring_read[h]);
      if (clear_i) begin
        unused_d[h] = '0;
        ring_count_d[h] = '0;
        ring_write_pointer_d[h] = '0;
        ring_read_pointer_d[h] = '0;
        ring_pending_d[h] = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unused_q[h] <= '0;
        ring_count_q[h] <= '0;
        ring_write_pointer_q[h] <= '0;
        ring_read_pointer_q[h] <= '0;
        ring_pending_q[h] <= 1'b0;
      end else begin
        unused_q[h] <= unused_d[h];
        ring_count_q[h] <= ring_count_d[h];
        ring_write_pointer_q[h] <= ring_write_pointer_d[h];
        ring_read_pointer_q[h] <= ring_read_pointer_d[h];
        ring_pending_q[h] <= ring_pending_d[h];
      end
    end

    pbm_ram_1r1w #(
        .DEPTH(HALF_SLOTS),
        .WIDTH(INDEX_BITS)
    ) u_free_ring (
        .clk_i       (clk_i),
        .write_en_i  (ring_write[h]),
        .write_addr_i(ring_write_pointer_q[h]),
        .write_data_i(ring_write_index[h]),
        .read_en_i   (ring_read[h]),
        .read_addr_i (ring_read_pointer_q[h]),
        .read_data_o (ring_read_data[h])
    );

    // Split the prefetch into two lanes so that a half can give two slots a cycle
    // While both lanes hold slots, cells take from the emptier lane and the
    // group fill from the fuller one, because fills are the more frequent.
    // Pushes go to the emptier lane, which always has room while the half is
    // not full. With one lane empty, both take from the other.
    assign fuller = lane_count[1] > lane_count[0];
    assign lead = prefetch_pair[h] ? !fuller : lane_valid[1];
    assign push_lane = lane_count[0] > lane_count[1];

    for (genvar l = 0; l < 2; l++) begin : g_lane
      assign lane_push[l] = prefetch_push[h] && (push_lane == 1'(l));
      assign lane_pop[l] = (lead == 1'(l)) ? (cell_taken[h] || (fill[h] && !fill_spare[h])) :
          (fill[h] && fill_spare[h]);

      pbm_fifo #(
          .T    (slot_t),
          .DEPTH(LANE_DEPTH)
      ) u_prefetch (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .clear_i     (clear_i),
          .push_valid_i(lane_push[l]),
          .push_ready_o(lane_push_ready[l]),
          .push_data_i (prefetch_push_slot[h]),
          .pop_valid_o (lane_valid[l]),
          .pop_ready_i (lane_pop[l]),
          .pop_data_o  (lane_slot[l]),
          .count_o     (lane_count[l])
      );
    end

    assign prefetch_count[h] = prefetch_count_t'(lane_count[0]) + prefetch_count_t'(lane_count[1]);
    assign prefetch_push_ready[h] = prefetch_count[h] != prefetch_count_t'(PREFETCH_DEPTH);
    assign prefetch_valid[h] = |lane_valid;
    assign prefetch_pair[h] = &lane_valid;
    assign prefetch_slot[h] = lane_slot[lead];
    assign prefetch_spare[h] = lane_slot[!lead];

    // Lane assertions
    `PBM_ASSERT_NEVER(lane_overflow_a, |(lane_push & ~lane_push_ready))
    `PBM_ASSERT_NEVER(lane_underflow_a, |(lane_pop & ~lane_valid))
    `PBM_ASSERT_NEVER(spare_without_pair_a, fill[h] && fill_spare[h] && !prefetch_pair[h])
  end

  assign cell_valid_o = prefetch_valid;
  assign cell_slot_o  = prefetch_slot;

  // Prefer the half with more free slots for transfers
  always_comb begin
    slot_count_t available0;
    slot_count_t available1;
    available0 = slot_count_t'(HALF_FULL - unused_q[0]) + slot_count_t'(ring_count_q[0]);
    available1 = slot_count_t'(HALF_FULL - unused_q[1]) + slot_count_t'(ring_count_q[1]);
    prefer_half_d = available1 > available0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_half_q <= 1'b0;
    end else begin
      prefer_half_q <= prefer_half_d;
    end
  end

  assign prefer_half_o = prefer_half_q;

  // Count free slots wherever they wait
  always_comb begin
    free_slots_o = slot_count_t'(fill_count_q) +
        (ready_valid_q ? slot_count_t'(ready_cells_q) : '0);
    for (int h = 0; h < 2; h++) begin
      free_slots_o = free_slots_o + slot_count_t'(HALF_FULL - unused_q[h]) +
          slot_count_t'(ring_count_q[h]) + slot_count_t'(prefetch_count[h]) +
          slot_count_t'(ring_pending_q[h]);
    end
  end

  // Assertions
  if ((CELL_SLOTS & (CELL_SLOTS - 1)) != 0) begin : g_slots_check
    $error("pbm_head_slots: CELL_SLOTS must be a power of two");
  end

  `PBM_ASSERT_NEVER(cell_take_empty_a, cell_take_i && !prefetch_valid[cell_half_i])
  `PBM_ASSERT_NEVER(group_take_early_a, group_take_i && !group_ready_o)
  `PBM_ASSERT_NEVER(group_take_unlinked_a,
                    group_take_i && (ready_valid_q ? (|ready_pending) : (|(link_mask & ~linked_q))))
  `PBM_ASSERT_NEVER(ready_overwrite_a, move && ready_valid_q && !group_take_i)
  `PBM_ASSERT_NEVER(
      fetch_link_twice_a,
      fetch_link_write[0] && fetch_link_write[1] && (fetch_link_bank[0] == fetch_link_bank[1]))
  `PBM_ASSERT(group_count_range_a, fill_count_q <= block_cells_t'(MAX_BLOCK_CELLS))
  `PBM_ASSERT_NEVER(splice_clash_a, splice && link_write_busy_i[splice_bank])
  `PBM_ASSERT_NEVER(walk_read_clash_a, walk_continues && link_read_busy_i[walk_head[0]])
  `PBM_ASSERT_NEVER(free_during_clear_a, free_valid_i && clear_i)
  `PBM_ASSERT(free_slots_range_a, free_slots_o <= slot_count_t'(CELL_SLOTS))
  `PBM_ASSERT(reclaim_count_range_a, reclaim_count_q <= slot_count_t'(CELL_SLOTS))
  `PBM_ASSERT_NEVER(reclaim_overflow_a,
                    detach_en_i && (detach_count_i > slot_count_t'(CELL_SLOTS) - reclaim_count_q))

  for (genvar h = 0; h < 2; h++) begin : g_half_check
    `PBM_ASSERT(ring_count_range_a, ring_count_q[h] <= HALF_FULL)
    `PBM_ASSERT(unused_range_a, unused_q[h] <= HALF_FULL)
    `PBM_ASSERT_NEVER(ring_overflow_a,
                      ring_write[h] && !ring_read[h] && (ring_count_q[h] == HALF_FULL))
    `PBM_ASSERT_NEVER(prefetch_overflow_a, prefetch_push[h] && !prefetch_push_ready[h])
    `PBM_ASSERT_NEVER(group_link_clash_a, group_link_write[h] && link_write_busy_i[h])
    `PBM_ASSERT_NEVER(ready_link_clash_a,
                      ready_link_write[h] && (link_write_busy_i[h] || group_link_write[h]))
  end

endmodule
