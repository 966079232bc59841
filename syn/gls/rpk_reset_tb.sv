// Gate-level reset check of rpk_top, started from X in every flop.
`timescale 1ns / 1ps

module rpk_reset_tb;

  localparam int ResetCycles = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  logic         pready;
  logic         pslverr;
  logic [ 31:0] prdata;
  logic         m_axi_awvalid;
  logic         m_axi_awready = 1'b0;
  logic         m_axi_wvalid;
  logic         m_axi_wready = 1'b0;
  logic         m_axi_bvalid = 1'b0;
  logic         m_axi_bready;
  logic         m_axi_arvalid;
  logic         m_axi_arready = 1'b0;
  logic         m_axi_rvalid = 1'b0;
  logic         m_axi_rready;
  logic         km_req;
  logic         km_ready;
  logic         trng_ready;
  logic         qacceptn;
  logic         qdeny;
  logic         qactive;
  logic         irq;

  always #1.25 clk = !clk;

  // DESIGN UNDER TEST
  // Inputs other than rst_n are idle. qreqn stays low, so the block stays
  // in Q_STOPPED.
  rpk_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .test_en      (1'b0),
      .paddr        (12'h0),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .pwdata       (32'h0),
      .pstrb        (4'h0),
      .pprot        (3'h0),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .m_axi_awid   (),
      .m_axi_awaddr (),
      .m_axi_awlen  (),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awlock (),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (4'h0),
      .m_axi_bresp  (2'h0),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (),
      .m_axi_araddr (),
      .m_axi_arlen  (),
      .m_axi_arsize (),
      .m_axi_arburst(),
      .m_axi_arlock (),
      .m_axi_arcache(),
      .m_axi_arprot (),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (4'h0),
      .m_axi_rdata  (128'h0),
      .m_axi_rresp  (2'h0),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .km_req       (km_req),
      .km_valid     (1'b0),
      .km_ready     (km_ready),
      .km_data      (64'h0),
      .km_last      (1'b0),
      .trng_valid   (1'b0),
      .trng_ready   (trng_ready),
      .trng_data    (64'h0),
      .qreqn        (1'b0),
      .qacceptn     (qacceptn),
      .qdeny        (qdeny),
      .qactive      (qactive),
      .irq          (irq)
  );

  // EXPECTED VALUES
  // From the Reset and Power control sections of the interface note. qactive
  // is high because the reset sweep has not run, so the block is not quiet.
  // In the first cycle after reset every control output must still be known.
  task automatic check(input string name, input logic value, input logic expected,
                       input bit in_reset);
    if (in_reset && value !== expected) begin
      errors++;
      $display("ERROR: %s is %b in the last reset cycle, expected %b", name, value, expected);
    end
    if (!in_reset && $isunknown(value)) begin
      errors++;
      $display("ERROR: %s is %b in the first cycle after reset", name, value);
    end
  endtask

  task automatic check_controls(input bit in_reset);
    check("pready", pready, 1'b0, in_reset);
    check("pslverr", pslverr, 1'b0, in_reset);
    check("m_axi_awvalid", m_axi_awvalid, 1'b0, in_reset);
    check("m_axi_wvalid", m_axi_wvalid, 1'b0, in_reset);
    check("m_axi_bready", m_axi_bready, 1'b0, in_reset);
    check("m_axi_arvalid", m_axi_arvalid, 1'b0, in_reset);
    check("m_axi_rready", m_axi_rready, 1'b0, in_reset);
    check("km_req", km_req, 1'b0, in_reset);
    check("km_ready", km_ready, 1'b0, in_reset);
    check("trng_ready", trng_ready, 1'b0, in_reset);
    check("qacceptn", qacceptn, 1'b0, in_reset);
    check("qdeny", qdeny, 1'b0, in_reset);
    check("qactive", qactive, 1'b1, in_reset);
    check("irq", irq, 1'b0, in_reset);
  endtask

  // MAIN
  // Outputs are sampled just before the edge on which rst_n rises and one
  // cycle later, with rst_n high.
  initial begin
    repeat (ResetCycles) @(posedge clk);
    #1.0;
    check_controls(1'b1);
    @(posedge clk);
    #0.2 rst_n = 1'b1;
    #0.8;
    check_controls(1'b0);
    if (errors == 0) $display("RESULT PASS gls_reset");
    else $display("RESULT FAIL gls_reset");
    $finish;
  end

endmodule
