// Ruacana-PKE public-key exponentiation engine, top level.
module rpk_top
  import rpk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic test_en,

    // APB4 subordinate
    input  logic [ApbAw-1:0] paddr,
    input  logic             psel,
    input  logic             penable,
    input  logic             pwrite,
    input  logic [ApbDw-1:0] pwdata,
    input  logic [      3:0] pstrb,
    input  logic [      2:0] pprot,
    output logic             pready,
    output logic [ApbDw-1:0] prdata,
    output logic             pslverr,

    // AXI4 manager, write address
    output logic [AxiIdW-1:0] m_axi_awid,
    output logic [ AxiAw-1:0] m_axi_awaddr,
    output logic [       7:0] m_axi_awlen,
    output logic [       2:0] m_axi_awsize,
    output logic [       1:0] m_axi_awburst,
    output logic              m_axi_awlock,
    output logic [       3:0] m_axi_awcache,
    output logic [       2:0] m_axi_awprot,
    output logic              m_axi_awvalid,
    input  logic              m_axi_awready,

    // AXI4 manager, write data
    output logic [AxiDw-1:0] m_axi_wdata,
    output logic [AxiSw-1:0] m_axi_wstrb,
    output logic             m_axi_wlast,
    output logic             m_axi_wvalid,
    input  logic             m_axi_wready,

    // AXI4 manager, write response
    input  logic [AxiIdW-1:0] m_axi_bid,
    input  logic [       1:0] m_axi_bresp,
    input  logic              m_axi_bvalid,
    output logic              m_axi_bready,

    // AXI4 manager, read address
    output logic [AxiIdW-1:0] m_axi_arid,
    output logic [ AxiAw-1:0] m_axi_araddr,
    output logic [       7:0] m_axi_arlen,
    output logic [       2:0] m_axi_arsize,
    output logic [       1:0] m_axi_arburst,
    output logic              m_axi_arlock,
    output logic [       3:0] m_axi_arcache,
    output logic [       2:0] m_axi_arprot,
    output logic              m_axi_arvalid,
    input  logic              m_axi_arready,

    // AXI4 manager, read data
    input  logic [AxiIdW-1:0] m_axi_rid,
    input  logic [ AxiDw-1:0] m_axi_rdata,
    input  logic [       1:0] m_axi_rresp,
    input  logic              m_axi_rlast,
    input  logic              m_axi_rvalid,
    output logic              m_axi_rready,

    // key manager
    output logic             km_req,
    input  logic             km_valid,
    output logic             km_ready,
    input  logic [WordW-1:0] km_data,
    input  logic             km_last,

    // TRNG
    input  logic             trng_valid,
    output logic             trng_ready,
    input  logic [WordW-1:0] trng_data,

    // Q-Channel
    input  logic qreqn,
    output logic qacceptn,
    output logic qdeny,
    output logic qactive,

    output logic irq
);

  // UNIT CONNECTIONS
  rpk_dma_if dma_ctl ();
  rpk_job_if job ();
  rpk_sweep_if sweep ();
  rpk_spad_if #(.Aw(HalfAw)) dma_spad ();
  rpk_spad_if #(.Aw(SpadAw)) seq_spad ();
  rpk_pair_if pair_ctl ();
  rpk_buf_if pair_buf ();
  rpk_addinv_if addinv_ctl ();
  rpk_buf_if addinv_buf ();
  rpk_key_if key_ctl ();
  rpk_pwr_if pwr_ctl ();
  logic [NumGates-1:0] unit_clk;  // gated clocks, indexed by gate_e

  // HOST INTERFACE AND SCHEDULER
  rpk_host u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr),
      .irq    (irq),
      .dma    (dma_ctl.host),
      .job    (job.host),
      .sweep  (sweep.host),
      .key    (key_ctl.host),
      .pwr    (pwr_ctl.host)
  );

  // DMA
  rpk_dma u_dma (
      .clk          (unit_clk[GATE_DMA]),
      .rst_n        (rst_n),
      .ctl          (dma_ctl.dma),
      .spad         (dma_spad.requester),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // SCRATCHPAD AND KEY VAULT
  rpk_spad u_spad (
      .clk     (unit_clk[GATE_SPAD]),
      .rst_n   (rst_n),
      .dma_port(dma_spad.responder),
      .seq_port(seq_spad.responder),
      .sweep   (sweep.spad),
      .key     (key_ctl.spad),
      .km_req  (km_req),
      .km_valid(km_valid),
      .km_ready(km_ready),
      .km_data (km_data),
      .km_last (km_last)
  );

  // EXPONENT SEQUENCER
  rpk_expseq u_expseq (
      .clk       (unit_clk[GATE_SEQ]),
      .rst_n     (rst_n),
      .job       (job.seq),
      .spad      (seq_spad.requester),
      .pair      (pair_ctl.seq),
      .pair_buf  (pair_buf.requester),
      .addinv    (addinv_ctl.seq),
      .addinv_buf(addinv_buf.requester),
      .trng_valid(trng_valid),
      .trng_ready(trng_ready),
      .trng_data (trng_data)
  );

  // MONTGOMERY PAIR
  rpk_mont_pair u_mont_pair (
      .clk     (unit_clk[GATE_FILE]),
      .mont_clk({unit_clk[GATE_MONT1], unit_clk[GATE_MONT0]}),
      .rst_n   (rst_n),
      .ctl     (pair_ctl.pair),
      .buf_port(pair_buf.responder)
  );

  // ADD, SUBTRACT AND INVERSE UNIT
  rpk_addinv u_addinv (
      .clk     (unit_clk[GATE_ADDINV]),
      .rst_n   (rst_n),
      .ctl     (addinv_ctl.addinv),
      .buf_port(addinv_buf.responder)
  );

  // POWER CONTROL
  logic [NumGates-1:0] unit_active;

  // Each unit asks for its clock while it has a request, a command or
  // anything in flight. Pulses into a unit open its gate in the same cycle.
  assign unit_active[GATE_DMA] = dma_ctl.cmd_valid || !dma_ctl.idle || dma_ctl.abort;
  assign unit_active[GATE_SPAD] = sweep.req || sweep.busy || !sweep.boot_done || dma_spad.req ||
      seq_spad.req || key_ctl.start || key_ctl.busy;
  assign unit_active[GATE_FILE] = pair_ctl.step_valid || !pair_ctl.idle || pair_ctl.clear ||
      pair_ctl.clearing || pair_ctl.abort || pair_buf.req || |pair_ctl.busy;

  // A step that waits for the previous output pass to end opens no instance
  // gate, so mont1 stays gated through a zero digit while the next step is
  // already offered.
  assign unit_active[GATE_MONT0] = pair_ctl.busy[0] || (pair_ctl.step_valid &&
      pair_ctl.step_ready && pair_ctl.step.mont0.en) || pair_ctl.clear || pair_ctl.clearing ||
      pair_ctl.abort;
  assign unit_active[GATE_MONT1] = pair_ctl.busy[1] || (pair_ctl.step_valid &&
      pair_ctl.step_ready && pair_ctl.step.mont1.en) || pair_ctl.clear || pair_ctl.clearing ||
      pair_ctl.abort;

  assign unit_active[GATE_ADDINV] = addinv_ctl.cmd_valid || addinv_ctl.busy ||
      addinv_ctl.abort || addinv_buf.req;
  assign unit_active[GATE_SEQ] = !job.idle || job.start || job.abort;

  rpk_pwr u_pwr (
      .clk     (clk),
      .rst_n   (rst_n),
      .test_en (test_en),
      .qreqn   (qreqn),
      .qacceptn(qacceptn),
      .qdeny   (qdeny),
      .qactive (qactive),
      .pwr     (pwr_ctl.pwr),
      .active  (unit_active),
      .gclk    (unit_clk)
  );

endmodule
