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

    input logic         pop_valid_i,
    input participant_t pop_participant_i,

    input logic         drop_valid_i,
    input participant_t drop_participant_i,

    output logic [PARTICIPANTS-1:0] key_valid_o,
    output logic [    KEY_BITS-1:0] key_o      [PARTICIPANTS],
    output logic                    busy_o
);

  // A key is a delay-line slot with one lap bit above it
  typedef struct packed {
    logic lap;
    dl_slot_t slot;
  } key_t;

  key_t key_q[PARTICIPANTS];
  logic [PARTICIPANTS-1:0] key_valid_q;
  dl_slot_t tail_q[PARTICIPANTS];

  key_t append_key;
  key_t pop_key;
  dl_slot_t pop_tail;
  logic pop_single;
  logic pop_empties;
  logic same_participant;
  logic append_linked;
  logic append_first;
  logic link_read;
  logic link_write;
  dl_slot_t link_read_data;

  // Link write stage
  logic link_write_q;
  dl_slot_t link_address_q;
  dl_slot_t link_data_q;

  // Load stage
  logic load_valid_q;
  participant_t load_participant_q;
  key_t load_from_q;
  logic load_forward_q;
  dl_slot_t load_forward_slot_q;
  dl_slot_t load_slot;
  key_t load_key;

  assign append_key = key_t'(append_key_i);

  // Pop and append views
  // A pop of a one-leader list empties it. An append to the same participant
  // in that cycle becomes its first leader directly, because the link it
  // would write is the one the pop reads and the RAM returns the old word.
  assign pop_key = key_q[pop_participant_i];
  assign pop_tail = tail_q[pop_participant_i];
  assign pop_single = pop_key.slot == pop_tail;
  assign same_participant = pop_valid_i && append_valid_i &&
      (pop_participant_i == append_participant_i);
  assign append_linked = key_valid_q[append_participant_i] && !(same_participant && pop_single);
  assign append_first = append_valid_i && !append_linked;
  assign link_write = append_valid_i && append_linked;
  assign link_read = pop_valid_i && !pop_single;
  assign pop_empties = pop_valid_i && pop_single;

  // Register the link write
  // The RAM is written one cycle after the append, from flops, so that the
  // event path ends at flops and not at the macros.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_write_q <= 1'b0;
    end else begin
      link_write_q <= link_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_write) begin
      link_address_q <= tail_q[append_participant_i];
      link_data_q <= append_key.slot;
    end
  end

  // Next-leader RAM
  pbm_ram_1r1w #(
      .DEPTH(DELAY_SLOTS),
      .WIDTH(DL_BITS)
  ) u_next_leader (
      .clk_i       (clk_i),
      .write_en_i  (link_write_q),
      .write_addr_i(link_address_q),
      .write_data_i(link_data_q),
      .read_en_i   (link_read),
      .read_addr_i (pop_key.slot),
      .read_data_o (link_read_data)
  );

  // Load the next leader
  // A link appended in the cycle before the pop is written to the RAM in the
  // pop cycle, and the RAM returns the old word, so it is taken from the
  // write stage. The next leader is younger than the popped one by less than
  // a lap, so a smaller slot number means the slot count wrapped between
  // them.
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
      load_forward_q <= link_write_q && (link_address_q == pop_key.slot);
      load_forward_slot_q <= link_data_q;
    end
  end

  assign load_slot = load_forward_q ? load_forward_slot_q : link_read_data;
  assign load_key.slot = load_slot;
  assign load_key.lap = load_from_q.lap ^ (load_slot < load_from_q.slot);

  assign busy_o = load_valid_q;

  // Key valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q <= '0;
    end else begin
      for (int unsigned index = 0; index < PARTICIPANTS; index++) begin
        if (clear_i || (drop_valid_i && (drop_participant_i == participant_t'(index)))) begin
          key_valid_q[index] <= 1'b0;
        end else if (append_first && (append_participant_i == participant_t'(index))) begin
          key_valid_q[index] <= 1'b1;
        end else if (pop_empties && (pop_participant_i == participant_t'(index))) begin
          key_valid_q[index] <= 1'b0;
        end
      end
    end
  end

  // Keys and tails
  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < PARTICIPANTS; index++) begin
      if (append_first && (append_participant_i == participant_t'(index))) begin
        key_q[index] <= append_key;
      end else if (load_valid_q && (load_participant_q == participant_t'(index))) begin
        key_q[index] <= load_key;
      end
      if (append_valid_i && (append_participant_i == participant_t'(index))) begin
        tail_q[index] <= append_key.slot;
      end
    end
  end

  for (genvar index = 0; index < PARTICIPANTS; index++) begin : g_key
    assign key_o[index] = key_q[index];
  end

  assign key_valid_o = key_valid_q;

  // Assertions
  `PBM_ASSERT_KNOWN(append_valid_known_a, append_valid_i)
  `PBM_ASSERT_KNOWN(pop_valid_known_a, pop_valid_i)
  `PBM_ASSERT_KNOWN(drop_valid_known_a, drop_valid_i)
  `PBM_ASSERT(pop_has_key_a, pop_valid_i |-> key_valid_q[pop_participant_i])
  `PBM_ASSERT(pop_range_a, pop_valid_i |-> (pop_participant_i < participant_t'(PARTICIPANTS)))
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
