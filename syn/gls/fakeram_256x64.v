// Simulation model of the ASAP7 fakeram_256x64 macro for gate-level runs.
module fakeram_256x64 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [63:0] wd_in,
    output [63:0] rd_out
);

  reg [63:0] mem[0:255];
  reg [63:0] read_q;

  // A write also puts the row's old contents on the output, like the
  // platform's model and the wrapper's behavioral model.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      read_q <= mem[addr_in];
    end
  end

  assign rd_out = read_q;

endmodule
