// ASAP7 register-file macro model

// Written from the pin list of the macro's Liberty view, which gives no
// function. Enables are taken as active high and a mask bit of one writes its
// data bit. The output is undefined after a cycle without a read, and a read
// of the row written at the same edge returns the old word.
module fakeregfile_128x64 (
    input logic rclk,
    input logic wclk,

    input logic        wen_in,
    input logic [ 6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in,

    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] memory[128];

  // Write port
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      $error("%m: unknown write enable or address");
    end
    if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end
  end

  // Read port
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      $error("%m: unknown read enable or address");
    end
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
