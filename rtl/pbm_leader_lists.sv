// Per-participant leader lists

`include "pbm_assert.svh"

module pbm_leader_lists
  import pbm_pkg::*;
#(
    parameter int unsigned PARTICIPANTS = MAX_QUEUES + 1,
    localparam int unsigned KEY_BITS = DL_BITS + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic                        append_valid_i,
    input participant_t                append_participant_i,
    input logic         [KEY_BITS-1:0] append_key_i,

    input logic         lookup_valid_i,
    input participant_t lookup_participant_i,

    input logic                        pop_valid_i,
    input participant_t                pop_participant_i,
    input logic         [KEY_BITS-1:0] pop_key_i,

    input logic         drop_valid_i,
    input participant_t drop_participant_i,

    output logic [PARTICIPANTS-1:0] key_valid_o,
    output logic [    KEY_BITS-1:0] key_o      [PARTICIPANTS],
    output logic                    busy_o,

    output logic [PARTICIPANTS-1:0] append_hot_o,
    output logic [PARTICIPANTS-1:0] pop_hot_o,
    output logic [PARTICIPANTS-1:0] drop_hot_o
);

  // A key is a delay-line slot with one lap bit above it
  typedef struct packed {
    logic lap;
    dl_slot_t slot;
  } key_t;

  // Decode participants in two halves
  // Each entry then costs one AND gate on top of two small decoders.
  localparam int unsigned HALF_BITS = (PART_BITS + 1) / 2;
  localparam int unsigned HALF_COUNT = 1 << HALF_BITS;

  typedef logic [HALF_BITS-1:0] half_t;
  typedef logic [HALF_COUNT-1:0] half_hot_t;
  typedef logic [PARTICIPANTS-1:0] participant_hot_t;

  function automatic half_hot_t decode_half(half_t value);
    half_hot_t hot;
    for (int unsigned count = 0; count < HALF_COUNT; count++) begin
      hot[count] = value == half_t'(count);
    end
    return hot;
  endfunction

  function automatic participant_hot_t decode(participant_t participant);
    half_t low;
    half_t high;
    half_hot_t low_hot;
    half_hot_t high_hot;
    participant_hot_t hot;
    {high, low} = (2 * HALF_BITS)'(participant);
    low_hot = decode_half(low);
    high_hot = decode_half(high);
    for (int unsigned index = 0; index < PARTICIPANTS; index++) begin
      hot[index] = low_hot[index%HALF_COUNT] && high_hot[index/HALF_COUNT];
    end
    return hot;
  endfunction

  key_t key_q[PARTICIPANTS];
  logic [PARTICIPANTS-1:0] key_valid_q;
  participant_hot_t append_hot;
  participant_hot_t load_hot;
  participant_hot_t drop_hot;
  participant_hot_t pop_hot;

  key_t append_key;
  key_t pop_key;
  logic pop_single;
  logic pop_empties;
  logic same_participant;
  logic append_linked;
  logic append_first;
  logic link_read;
  dl_slot_t link_read_data;

  // Append stage
  logic stage_valid_q;
  logic stage_linked_q;
  participant_t stage_participant_q;
  dl_slot_t stage_slot_q;

  // Tails
  dl_slot_t append_tail;
  dl_slot_t lookup_tail;

  // Link write stage
  logic link_write_q;
  dl_slot_t link_data_q;

  // Lookup stage
  logic lookup_forward_q;
  logic lookup_forward_linked_q;
  dl_slot_t lookup_forward_slot_q;

  // Load stage
  logic load_valid_q;
  participant_t load_participant_q;
  key_t load_from_q;
  logic load_forward_q;
  dl_slot_t load_forward_slot_q;
  dl_slot_t load_slot;
  key_t load_key;

  assign append_key = key_t'(append_key_i);
  assign pop_key = key_t'(pop_key_i);

  // Register the append
  // Tails and links are written from this stage and the next, so that the
  // event path ends at flops and not at the macros.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      link_write_q  <= 1'b0;
    end else begin
      stage_valid_q <= append_valid_i;
      link_write_q  <= stage_valid_q && stage_linked_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (append_valid_i) begin
      stage_linked_q <= append_linked;
      stage_participant_q <= append_participant_i;
      stage_slot_q <= append_key.slot;
    end
    if (stage_valid_q && stage_linked_q) begin
      link_data_q <= stage_slot_q;
    end
  end

  // Keep tail accesses inside the table
  // Before the first reset edge the stage flops and the tournament can hold
  // any participant number, and the RAM checks every address it is given.
  logic stage_in_table;
  logic lookup_in_table;

  assign stage_in_table  = stage_participant_q < participant_t'(PARTICIPANTS);
  assign lookup_in_table = lookup_participant_i < participant_t'(PARTICIPANTS);

  // Tail RAM for appends
  // A linked append reads the tail in the cycle that it writes its own slot
  // there, and the RAM returns the old word, which is the leader to link
  // from.
  pbm_ram_1r1w #(
      .DEPTH(PARTICIPANTS),
      .WIDTH(DL_BITS)
  ) u_append_tails (
      .clk_i       (clk_i),
      .write_en_i  (stage_valid_q && stage_in_table),
      .write_addr_i(stage_participant_q),
      .write_data_i(stage_slot_q),
      .read_en_i   (stage_valid_q && stage_linked_q && stage_in_table),
      .read_addr_i (stage_participant_q),
      .read_data_o (append_tail)
  );

  // Tail RAM for pops
  // The tournament names its winner one cycle before the pop, so the tail
  // is read then.
  pbm_ram_1r1w #(
      .DEPTH(PARTICIPANTS),
      .WIDTH(DL_BITS)
  ) u_pop_tails (
      .clk_i       (clk_i),
      .write_en_i  (stage_valid_q && stage_in_table),
      .write_addr_i(stage_participant_q),
      .write_data_i(stage_slot_q),
      .read_en_i   (lookup_valid_i && lookup_in_table),
      .read_addr_i (lookup_participant_i),
      .read_data_o (lookup_tail)
  );

  // Keep the append written during the lookup
  // The RAM returns the tail from before that append, which is kept as well
  // to find the link that the append writes in the pop cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_forward_q <= 1'b0;
      lookup_forward_linked_q <= 1'b0;
    end else if (lookup_valid_i) begin
      lookup_forward_q <= stage_valid_q && (stage_participant_q == lookup_participant_i);
      lookup_forward_linked_q <= stage_linked_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) begin
      lookup_forward_slot_q <= stage_slot_q;
    end
  end

  // Pop and append views
  // A pop of a one-leader list empties it. An append to the same participant
  // in that cycle becomes its first leader directly, because the link it
  // would write is the one the pop reads and the RAM returns the old word.
  logic stage_meets_pop;
  dl_slot_t older_tail;
  dl_slot_t pop_tail;

  assign stage_meets_pop = stage_valid_q && (stage_participant_q == pop_participant_i);
  assign older_tail = lookup_forward_q ? lookup_forward_slot_q : lookup_tail;
  assign pop_tail = stage_meets_pop ? stage_slot_q : older_tail;
  assign pop_single = pop_key.slot == pop_tail;
  assign same_participant = pop_valid_i && append_valid_i &&
      (pop_participant_i == append_participant_i);
  assign append_linked = (|(key_valid_q & append_hot)) && !(same_participant && pop_single);
  assign append_first = append_valid_i && !append_linked;
  assign link_read = pop_valid_i && !pop_single;
  assign pop_empties = pop_valid_i && pop_single;

  // Next-leader RAM
  pbm_ram_1r1w #(
      .DEPTH(DELAY_SLOTS),
      .WIDTH(DL_BITS)
  ) u_next_leader (
      .clk_i       (clk_i),
      .write_en_i  (link_write_q),
      .write_addr_i(append_tail),
      .write_data_i(link_data_q),
      .read_en_i   (link_read),
      .read_addr_i (pop_key.slot),
      .read_data_o (link_read_data)
  );

  // Find links not yet in the RAM
  // An append links two cycles after it is valid. The append of the cycle
  // before the pop links in the cycle after it, and the one before that in
  // the pop cycle, when the RAM returns the old word. Either links from the
  // popped leader when the tail before it was that leader.
  logic link_from_stage;
  logic link_from_lookup;

  assign link_from_stage = stage_meets_pop && stage_linked_q && (older_tail == pop_key.slot);
  assign link_from_lookup = lookup_forward_q && lookup_forward_linked_q &&
      (lookup_tail == pop_key.slot);

  // Load the next leader
  // The next leader is younger than the popped one by less than a lap, so a
  // smaller slot number means the slot count wrapped between them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= link_read && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_read) begin
      load_participant_q <= pop_participant_i;
      load_from_q <= pop_key;
      load_forward_q <= link_from_stage || link_from_lookup;
      load_forward_slot_q <= link_from_stage ? stage_slot_q : lookup_forward_slot_q;
    end
  end

  assign load_slot = load_forward_q ? load_forward_slot_q : link_read_data;
  assign load_key.slot = load_slot;
  assign load_key.lap = load_from_q.lap ^ (load_slot < load_from_q.slot);

  assign busy_o = load_valid_q;

  // Update each key on its own
  // Every entry picks one of the two sources, so that the update costs one
  // select per key bit. An if-else chain in a loop over the array makes the
  // front end build two selects per bit instead.
  assign append_hot = decode(append_participant_i);
  assign load_hot = decode(load_participant_q);
  assign drop_hot = decode(drop_participant_i);
  assign pop_hot = decode(pop_participant_i);

  for (genvar index = 0; index < PARTICIPANTS; index++) begin : g_key
    logic first_hit;
    logic load_hit;
    logic drop_hit;
    logic empty_hit;

    assign first_hit = append_first && append_hot[index];
    assign load_hit  = load_valid_q && load_hot[index];
    assign drop_hit  = drop_valid_i && drop_hot[index];
    assign empty_hit = pop_empties && pop_hot[index];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        key_valid_q[index] <= 1'b0;
      end else if (clear_i || drop_hit) begin
        key_valid_q[index] <= 1'b0;
      end else if (first_hit) begin
        key_valid_q[index] <= 1'b1;
      end else if (empty_hit) begin
        key_valid_q[index] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (first_hit || load_hit) begin
        key_q[index] <= first_hit ? append_key : load_key;
      end
    end

    assign key_o[index] = key_q[index];
  end

  assign key_valid_o = key_valid_q;

  // Share the decodes
  // The deficits are updated at the same participants. Taken from here, the
  // decodes sit in another module than the deficit updates, which keeps ABC
  // from spending long on nets that random simulation almost never sets.
  assign append_hot_o = append_hot;
  assign pop_hot_o = pop_hot;
  assign drop_hot_o = drop_hot;

  // Assertions
`ifndef SYNTHESIS
  dl_slot_t tail_check_q[PARTICIPANTS];
  dl_slot_t link_check_q[2];
  logic lookup_check_q;
  participant_t lookup_participant_q;

  // Shadow the tails in flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_check_q <= 1'b0;
    end else begin
      lookup_check_q <= lookup_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (append_valid_i) begin
      tail_check_q[append_participant_i] <= append_key.slot;
    end
    link_check_q[0] <= tail_check_q[append_participant_i];
    link_check_q[1] <= link_check_q[0];
    lookup_participant_q <= lookup_participant_i;
  end
`endif

  `PBM_ASSERT_KNOWN(append_valid_known_a, append_valid_i)
  `PBM_ASSERT_KNOWN(lookup_valid_known_a, lookup_valid_i)
  `PBM_ASSERT_KNOWN(pop_valid_known_a, pop_valid_i)
  `PBM_ASSERT_KNOWN(drop_valid_known_a, drop_valid_i)
  `PBM_ASSERT(pop_has_key_a, pop_valid_i |-> key_valid_q[pop_participant_i])
  `PBM_ASSERT(pop_key_matches_a, pop_valid_i |-> (pop_key == key_q[pop_participant_i]))
  `PBM_ASSERT(pop_looked_up_a,
              pop_valid_i |-> lookup_check_q && (lookup_participant_q == pop_participant_i))
  `PBM_ASSERT(pop_tail_matches_a, pop_valid_i |-> (pop_tail == tail_check_q[pop_participant_i]))
  `PBM_ASSERT(link_address_matches_a, link_write_q |-> (append_tail == link_check_q[1]))
  `PBM_ASSERT(pop_range_a, pop_valid_i |-> (pop_participant_i < participant_t'(PARTICIPANTS)))
  `PBM_ASSERT(lookup_range_a,
              lookup_valid_i |-> (lookup_participant_i < participant_t'(PARTICIPANTS)))
  `PBM_ASSERT(append_range_a,
              append_valid_i |-> (append_participant_i < participant_t'(PARTICIPANTS)))
  `PBM_ASSERT_NEVER(pop_while_loading_a, pop_valid_i && load_valid_q)
  `PBM_ASSERT_NEVER(load_meets_first_a,
                    load_valid_q && append_first && (append_participant_i == load_participant_q))
  `PBM_ASSERT_NEVER(drop_meets_pop_a,
                    drop_valid_i && pop_valid_i && (drop_participant_i == pop_participant_i))
  `PBM_ASSERT_NEVER(drop_meets_load_a,
                    drop_valid_i && load_valid_q && (drop_participant_i == load_participant_q))
  `PBM_ASSERT(load_has_key_a, load_valid_q |-> key_valid_q[load_participant_q])
  `PBM_ASSERT(load_known_a, load_valid_q |-> !$isunknown(load_slot))

endmodule
