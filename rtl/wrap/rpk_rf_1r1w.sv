// 64 x 64 register file with one write and one registered read port.
module rpk_rf_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned Aw = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             we,
    input  logic [   Aw-1:0] waddr,
    input  logic [Width-1:0] wdata,
    input  logic             re,
    input  logic [   Aw-1:0] raddr,
    output logic [Width-1:0] rdata
);

`ifdef RPK_ASAP7
  fakeregfile_64x64 u_macro (
      .wclk     (clk),
      .wen_in   (we),
      .waddr_in (waddr),
      .wdata_in (wdata),
      .wmask_in ({Width{1'b1}}),
      .rclk     (clk),
      .ren_in   (re),
      .raddr_in (raddr),
      .rdata_out(rdata)
  );
`else
  // BEHAVIORAL MODEL
  // A read of the word written in the same cycle returns the old word.
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (we) mem[waddr] <= wdata;
  end

  always_ff @(posedge clk) begin
    if (re) rdata <= mem[raddr];
  end
`endif

endmodule
