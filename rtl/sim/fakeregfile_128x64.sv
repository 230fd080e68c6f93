// Simulation model of the ASAP7 fakeregfile_128x64 1R1W register file macro.
module fakeregfile_128x64 (
    output logic [63:0] rdata_out,
    input logic [6:0] raddr_in,
    input logic ren_in,
    input logic rclk,
    input logic [6:0] waddr_in,
    input logic wen_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in,
    input logic wclk
);

  logic [63:0] mem[128];

  // A read of the row written on the same edge returns the old contents
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
