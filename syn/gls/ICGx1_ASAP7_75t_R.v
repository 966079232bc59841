// Clock gate cell for the Verilator gate-level build, from its Liberty statetable.
module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_latched;

  // The platform's model is built on a UDP table, which Verilator does not read.
  always @(CLK or ENA or SE) begin
    if (!CLK) enable_latched = ENA | SE;
  end

  assign GCLK = CLK & enable_latched;

endmodule
