// Simulation model of the ASAP7 fakeregfile_64x64 macro for gate-level runs.
module fakeregfile_64x64 (
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out
);

  reg [63:0] mem[0:63];
  reg [63:0] read_q;

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // A read of the word written on the same edge returns the old word.
  always @(posedge rclk) begin
    if (ren_in) read_q <= mem[raddr_in];
  end

  assign rdata_out = read_q;

endmodule
