// Head cell RAM and landed flags

`include "pbm_assert.svh"

module pbm_head_cells
  import pbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    // Landed DRAM beats
    input logic     landing_valid_i,
    input landing_t landing_i,

    // Transferred cells
    input logic       transfer_valid_i,
    input logic       transfer_half_i,
    input slot_t      transfer_slot_i,
    input logic       transfer_poison_i,
    input tag_t       transfer_tag_i,
    input cell_data_t transfer_data_i,

    // Group slots prefetched for reservations
    input logic  [1:0] fill_valid_i,
    input slot_t [1:0] fill_slot_i,

    // Egress reads
    input  logic       read_en_i,
    input  slot_t      read_slot_i,
    output logic       read_poison_o,
    output tag_t       read_tag_o,
    output cell_data_t read_data_o,

    output logic [CELL_SLOTS-1:0] landed_o
);

  localparam int unsigned HALF_SLOTS = CELL_SLOTS / 2;
  localparam int unsigned INDEX_BITS = SLOT_BITS - 1;

  typedef logic [INDEX_BITS-1:0] index_t;

  typedef struct packed {
    logic       poison;
    tag_t       tag;
    cell_data_t data;
  } cell_word_t;

  logic landing_half;
  logic [1:0] landing_write;
  logic [1:0] transfer_write;
  logic [1:0] cell_write_en;
  index_t [1:0] cell_write_addr;
  cell_word_t [1:0] cell_write_data;
  logic [1:0] cell_read_en;
  index_t cell_read_addr;
  cell_word_t [1:0] cell_read_data;
  cell_word_t read_word;
  logic read_half_q;

  logic [CELL_SLOTS-1:0] landed_d;
  logic [CELL_SLOTS-1:0] landed_q;

  // Split the cell RAM by slot parity
  assign landing_half   = landing_i.slot[0];
  assign cell_read_addr = read_slot_i[SLOT_BITS-1:1];

  for (genvar h = 0; h < 2; h++) begin : g_cell_half
    assign landing_write[h] = landing_valid_i && (landing_half == 1'(h));
    assign transfer_write[h] = transfer_valid_i && (transfer_half_i == 1'(h));
    assign cell_write_en[h] = landing_write[h] || transfer_write[h];
    assign cell_write_addr[h] = landing_write[h] ? landing_i.slot[SLOT_BITS-1:1] :
        transfer_slot_i[SLOT_BITS-1:1];
    assign cell_write_data[h] = landing_write[h] ?
        cell_word_t'({landing_i.poison, landing_i.tag, landing_i.data}) :
        cell_word_t'({transfer_poison_i, transfer_tag_i, transfer_data_i});
    assign cell_read_en[h] = read_en_i && (read_slot_i[0] == 1'(h));

    pbm_ram_1r1w #(
        .DEPTH(HALF_SLOTS),
        .WIDTH($bits(cell_word_t))
    ) u_cell (
        .clk_i       (clk_i),
        .write_en_i  (cell_write_en[h]),
        .write_addr_i(cell_write_addr[h]),
        .write_data_i(cell_write_data[h]),
        .read_en_i   (cell_read_en[h]),
        .read_addr_i (cell_read_addr),
        .read_data_o (cell_read_data[h])
    );

    `PBM_ASSERT_NEVER(cell_write_clash_a, landing_write[h] && transfer_write[h])
    `PBM_ASSERT_NEVER(cell_read_written_a,
                      cell_read_en[h] && cell_write_en[h] && (cell_read_addr == cell_write_addr[h]))
  end

  // Select the half that was read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_half_q <= 1'b0;
    end else if (read_en_i) begin
      read_half_q <= read_slot_i[0];
    end
  end

  assign read_word = cell_read_data[read_half_q];
  assign read_poison_o = read_word.poison;
  assign read_tag_o = read_word.tag;
  assign read_data_o = read_word.data;

  // Update the landed flags
  // Group slots are marked unlanded as they are prefetched, so a block
  // reservation writes no flag.
  always_comb begin
    landed_d = landed_q;
    for (int h = 0; h < 2; h++) begin
      if (fill_valid_i[h]) begin
        landed_d[fill_slot_i[h]] = 1'b0;
      end
    end
    if (landing_valid_i) begin
      landed_d[landing_i.slot] = 1'b1;
    end
    if (clear_i) begin
      landed_d = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= '1;
    end else begin
      landed_q <= landed_d;
    end
  end

  assign landed_o = landed_q;

  // Assertions
  `PBM_ASSERT_KNOWN(landing_valid_known_a, landing_valid_i)
  `PBM_ASSERT(landing_unlanded_a, landing_valid_i |-> !landed_q[landing_i.slot])
  `PBM_ASSERT(transfer_slot_free_a, transfer_valid_i |-> landed_q[transfer_slot_i])

endmodule
