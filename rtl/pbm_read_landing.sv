// Read landing table and landing stage

`include "pbm_assert.svh"

module pbm_read_landing
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     capture_i,
    input logic [AXI_DATA_BITS-1:0] capture_data_i,
    input logic [AXI_USER_BITS-1:0] capture_tag_i,
    input logic                     captured_i,

    input logic                          write_en_i,
    input axi_id_t                       write_id_i,
    input slot_t   [MAX_BLOCK_CELLS-1:0] write_slots_i,

    input logic    lookup_valid_i,
    input axi_id_t lookup_id_i,
    input logic    lookup_synth_i,
    input beat_t   lookup_beat_i,
    input logic    lookup_poison_i,

    output logic     landing_valid_o,
    output landing_t landing_o
);

  localparam int unsigned TABLE_BITS = MAX_BLOCK_CELLS * SLOT_BITS;

  typedef slot_t [MAX_BLOCK_CELLS-1:0] slot_list_t;

  // Beat data capture
  tag_t captured_tag_q;
  cell_data_t captured_data_q;

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      captured_tag_q  <= capture_tag_i;
      captured_data_q <= capture_data_i;
    end
  end

  // Delay the table write
  // An ID is taken again in the cycle its last beat is looked up, so its new
  // slots are written one cycle later. The new read cannot land before its
  // address has been sent.
  logic write_en_q;
  axi_id_t write_id_q;
  slot_list_t write_slots_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_en_q <= 1'b0;
    end else begin
      write_en_q <= write_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_en_i) begin
      write_id_q    <= write_id_i;
      write_slots_q <= write_slots_i;
    end
  end

  // Landing table
  logic [TABLE_BITS-1:0] table_word;
  slot_list_t table_slots;

  pbm_ram_1r1w #(
      .DEPTH(READ_IDS),
      .WIDTH(TABLE_BITS)
  ) u_landing_table (
      .clk_i       (clk_i),
      .write_en_i  (write_en_q),
      .write_addr_i(write_id_q),
      .write_data_i(write_slots_q),
      .read_en_i   (lookup_valid_i),
      .read_addr_i (lookup_id_i),
      .read_data_o (table_word)
  );

  assign table_slots = slot_list_t'(table_word);

  // Landing stage
  // Data and tag follow every captured beat, so their load enable comes from
  // a flop. A synthesized beat zeroes them at the output instead.
  logic land_valid_q;
  logic land_synth_q;
  beat_t land_beat_q;
  logic land_poison_q;
  tag_t land_tag_q;
  cell_data_t land_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q  <= 1'b0;
      land_synth_q  <= 1'b0;
      land_beat_q   <= '0;
      land_poison_q <= 1'b0;
    end else begin
      land_valid_q <= lookup_valid_i;
      land_synth_q <= lookup_synth_i;
      if (lookup_valid_i) begin
        land_beat_q   <= lookup_beat_i;
        land_poison_q <= lookup_poison_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (captured_i) begin
      land_tag_q  <= captured_tag_q;
      land_data_q <= captured_data_q;
    end
  end

  assign landing_valid_o = land_valid_q;
  assign landing_o.slot = table_slots[land_beat_q];
  assign landing_o.poison = land_poison_q;
  assign landing_o.tag = land_synth_q ? '0 : land_tag_q;
  assign landing_o.data = land_synth_q ? '0 : land_data_q;

  // Assertions
  `PBM_ASSERT_KNOWN(landing_valid_known_a, landing_valid_o)
  `PBM_ASSERT_NEVER(table_collision_a, write_en_q && lookup_valid_i && (write_id_q == lookup_id_i))

endmodule
