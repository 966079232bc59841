// Integrated clock gate with a scan-test override.
module rpk_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

`ifdef RPK_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  // BEHAVIORAL MODEL
  logic en_latched;

  always_latch begin
    if (!clk) en_latched = en | test_en;
  end

  assign gclk = clk & en_latched;
`endif

endmodule
