`timescale 1ns / 1ps

module rpk_tb;
  import rpk_pkg::*;
  import rpk_tb_pkg::*;

  localparam realtime HalfPeriod = 1.25ns;  // 400 MHz
  localparam realtime DriveSkew = 0.2ns;
  localparam int ResetCycles = 16;

  // CLOCK, RESET AND CYCLE COUNT
  logic            clk = 0;
  logic            rst_n = 0;
  logic            mem_rst_n = 0;  // interconnect port of the memory model
  realtime         last_rise = -1.0;
  /* verilator lint_off PROCASSINIT */  // counts from time 0, not from reset
  longint unsigned cycle_count = 0;
  /* verilator lint_on PROCASSINIT */

  // The rise time is recorded before the edge, so a task resumed by this
  // edge can tell that it may drive in the current cycle.
  initial begin
    forever begin
      #HalfPeriod;
      last_rise = $realtime;
      clk = 1;
      #HalfPeriod;
      clk = 0;
    end
  end

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // CLOCK TO THE DESIGN
  // The SoC stops the block's clock here, while the models, checkers and
  // tests keep running on clk. The enable moves only while clk is low, so
  // no pulse is cut short.
  bit              clk_stop = 0;
  bit              clk_on = 1;
  logic            dut_clk;
  longint unsigned dut_clk_edges = 0;

  always @(negedge clk) clk_on <= !clk_stop;
  assign dut_clk = clk & clk_on;
  always @(posedge dut_clk) dut_clk_edges <= dut_clk_edges + 1;

  // TEST STATE
  string                        test_name = "";
  int unsigned                  tb_seed = 1;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the tests
  int                           tb_bits = 0;
  /* verilator lint_on UNUSEDSIGNAL */
  longint unsigned              tb_timeout = 20_000_000;
  int                           tb_check_count = 0;
  int                           tb_error_count = 0;
  logic                         irq_w;
  bit                           apb_busy = 0;

  // DUT PORTS
  logic                         test_en = 0;

  logic            [ ApbAw-1:0] paddr = '0;
  logic                         psel = 0;
  logic                         penable = 0;
  logic                         pwrite = 0;
  logic            [ ApbDw-1:0] pwdata = '0;
  logic            [       3:0] pstrb = '0;
  logic            [       2:0] pprot = '0;
  logic                         pready;
  logic            [ ApbDw-1:0] prdata;
  logic                         pslverr;

  logic            [AxiIdW-1:0] m_axi_awid;
  logic            [ AxiAw-1:0] m_axi_awaddr;
  logic            [       7:0] m_axi_awlen;
  logic            [       2:0] m_axi_awsize;
  logic            [       1:0] m_axi_awburst;
  logic                         m_axi_awlock;
  logic            [       3:0] m_axi_awcache;
  logic            [       2:0] m_axi_awprot;
  logic                         m_axi_awvalid;
  logic                         m_axi_awready;
  logic            [ AxiDw-1:0] m_axi_wdata;
  logic            [ AxiSw-1:0] m_axi_wstrb;
  logic                         m_axi_wlast;
  logic                         m_axi_wvalid;
  logic                         m_axi_wready;
  logic            [AxiIdW-1:0] m_axi_bid;
  logic            [       1:0] m_axi_bresp;
  logic                         m_axi_bvalid;
  logic                         m_axi_bready;
  logic            [AxiIdW-1:0] m_axi_arid;
  logic            [ AxiAw-1:0] m_axi_araddr;
  logic            [       7:0] m_axi_arlen;
  logic            [       2:0] m_axi_arsize;
  logic            [       1:0] m_axi_arburst;
  logic                         m_axi_arlock;
  logic            [       3:0] m_axi_arcache;
  logic            [       2:0] m_axi_arprot;
  logic                         m_axi_arvalid;
  logic                         m_axi_arready;
  logic            [AxiIdW-1:0] m_axi_rid;
  logic            [ AxiDw-1:0] m_axi_rdata;
  logic            [       1:0] m_axi_rresp;
  logic                         m_axi_rlast;
  logic                         m_axi_rvalid;
  logic                         m_axi_rready;

  logic                         km_req;
  logic                         km_valid;
  logic                         km_ready;
  logic            [ WordW-1:0] km_data;
  logic                         km_last;

  logic                         trng_valid;
  logic                         trng_ready;
  logic            [ WordW-1:0] trng_data;

  logic                         qreqn;
  logic                         qacceptn;
  logic                         qdeny;
  logic                         qactive;

  logic                         irq;

  assign irq_w = irq;

  // DESIGN UNDER TEST
  rpk_top dut (
      .clk          (dut_clk),
      .rst_n        (rst_n),
      .test_en      (test_en),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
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
      .m_axi_rready (m_axi_rready),
      .km_req       (km_req),
      .km_valid     (km_valid),
      .km_ready     (km_ready),
      .km_data      (km_data),
      .km_last      (km_last),
      .trng_valid   (trng_valid),
      .trng_ready   (trng_ready),
      .trng_data    (trng_data),
      .qreqn        (qreqn),
      .qacceptn     (qacceptn),
      .qdeny        (qdeny),
      .qactive      (qactive),
      .irq          (irq)
  );

  // MODELS
  rpk_axi_mem u_mem (
      .clk          (clk),
      .rst_n        (mem_rst_n),
      .cycle        (cycle_count),
      .s_axi_awid   (m_axi_awid),
      .s_axi_awaddr (m_axi_awaddr),
      .s_axi_awlen  (m_axi_awlen),
      .s_axi_awsize (m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_awlock (m_axi_awlock),
      .s_axi_awcache(m_axi_awcache),
      .s_axi_awprot (m_axi_awprot),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_wdata  (m_axi_wdata),
      .s_axi_wstrb  (m_axi_wstrb),
      .s_axi_wlast  (m_axi_wlast),
      .s_axi_wvalid (m_axi_wvalid),
      .s_axi_wready (m_axi_wready),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp),
      .s_axi_bvalid (m_axi_bvalid),
      .s_axi_bready (m_axi_bready),
      .s_axi_arid   (m_axi_arid),
      .s_axi_araddr (m_axi_araddr),
      .s_axi_arlen  (m_axi_arlen),
      .s_axi_arsize (m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arlock (m_axi_arlock),
      .s_axi_arcache(m_axi_arcache),
      .s_axi_arprot (m_axi_arprot),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_rid    (m_axi_rid),
      .s_axi_rdata  (m_axi_rdata),
      .s_axi_rresp  (m_axi_rresp),
      .s_axi_rlast  (m_axi_rlast),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (m_axi_rready)
  );

  rpk_trng_model u_trng (
      .clk       (clk),
      .rst_n     (rst_n),
      .cycle     (cycle_count),
      .trng_valid(trng_valid),
      .trng_data (trng_data),
      .trng_ready(trng_ready)
  );

  rpk_km_model u_km (
      .clk     (clk),
      .rst_n   (rst_n),
      .cycle   (cycle_count),
      .km_req  (km_req),
      .km_valid(km_valid),
      .km_data (km_data),
      .km_last (km_last),
      .km_ready(km_ready)
  );

  rpk_qch_model u_qch (
      .clk     (clk),
      .rst_n   (rst_n),
      .cycle   (cycle_count),
      .qreqn   (qreqn),
      .qacceptn(qacceptn),
      .qdeny   (qdeny),
      .qactive (qactive),
      .clock_on(clk_on)
  );

  // PROTOCOL CHECKERS
  rpk_axi_checker u_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock (m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock (m_axi_arlock),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  rpk_apb_checker u_apb_chk (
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
      .pslverr(pslverr)
  );

  rpk_key_scoreboard u_key_sb (
      .clk     (clk),
      .rst_n   (rst_n),
      .cycle   (cycle_count),
      .km_valid(km_valid),
      .km_ready(km_ready),
      .km_data (km_data),
      .wvalid  (m_axi_wvalid),
      .wready  (m_axi_wready),
      .wdata   (m_axi_wdata),
      .wstrb   (m_axi_wstrb),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .pready  (pready),
      .prdata  (prdata)
  );

  // POWER AND CLEARING MONITORS
  // Both read signals inside the design, which the flat gate-level netlist
  // does not keep.
`ifndef RPK_GLS
  rpk_toggle_monitor u_toggle (
      .clk          (clk),
      .rst_n        (rst_n),
      .test_en      (test_en),
      .cycle        (cycle_count),
      .gclk         (dut.u_pwr.gclk),
      .enable       (dut.u_pwr.enable),
      .work         (dut.pwr_ctl.work),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .arvalid      (m_axi_arvalid),
      .awvalid      (m_axi_awvalid),
      .awready      (m_axi_awready),
      .awaddr       (m_axi_awaddr),
      .bvalid       (m_axi_bvalid),
      .bready       (m_axi_bready),
      .cmd_valid    (dut.dma_ctl.cmd_valid),
      .cmd_ready    (dut.dma_ctl.cmd_ready),
      .cmd          (dut.dma_ctl.cmd),
      .desc_valid   (dut.dma_ctl.desc_valid),
      .desc_data    (dut.dma_ctl.desc_data),
      .step_valid   (dut.pair_ctl.step_valid),
      .step_ready   (dut.pair_ctl.step_ready),
      .step         (dut.pair_ctl.step),
      .pair_busy    (dut.pair_ctl.busy),
      .pair_abort   (dut.pair_ctl.abort),
      .pair_clear   (dut.pair_ctl.clear),
      .pair_clearing(dut.pair_ctl.clearing)
  );

  rpk_clear_monitor u_clear (
      .clk             (clk),
      .rst_n           (rst_n),
      .cycle           (cycle_count),
      .desc_valid      (dut.dma_ctl.desc_valid),
      .desc_data       (dut.dma_ctl.desc_data),
      .cmd_valid       (dut.dma_ctl.cmd_valid),
      .cmd_ready       (dut.dma_ctl.cmd_ready),
      .cmd             (dut.dma_ctl.cmd),
      .awvalid         (m_axi_awvalid),
      .awaddr          (m_axi_awaddr),
      .rvalid          (m_axi_rvalid),
      .rready          (m_axi_rready),
      .rresp           (m_axi_rresp),
      .pair_clearing   (dut.pair_ctl.clearing),
      .addinv_cmd_valid(dut.addinv_ctl.cmd_valid),
      .addinv_cmd_ready(dut.addinv_ctl.cmd_ready),
      .addinv_cmd      (dut.addinv_ctl.cmd),
      .addinv_busy     (dut.addinv_ctl.busy),
      .sweep_req       (dut.sweep.req),
      .sweep_kind      (dut.sweep.kind),
      .sweep_busy      (dut.sweep.busy)
  );

  // Writes land at the scratchpad's own clock edges
  rpk_work_monitor u_work (
      .clk       (dut.u_spad.clk),
      .rst_n     (rst_n),
      .cycle     (cycle_count),
      .bank_we   (dut.u_spad.bank_we[1:0]),
      .bank_addr (dut.u_spad.bank_addr[1:0]),
      .bank_wdata(dut.u_spad.bank_wdata[1:0])
  );
`endif

  // COVER POINTS
  rpk_cover_monitor u_cover (
      .clk       (clk),
      .rst_n     (rst_n),
      .cycle     (cycle_count),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .awaddr    (m_axi_awaddr),
      .awlen     (m_axi_awlen),
      .awvalid   (m_axi_awvalid),
      .awready   (m_axi_awready),
      .wdata     (m_axi_wdata),
      .wlast     (m_axi_wlast),
      .wvalid    (m_axi_wvalid),
      .wready    (m_axi_wready),
      .bresp     (m_axi_bresp),
      .bvalid    (m_axi_bvalid),
      .bready    (m_axi_bready),
      .araddr    (m_axi_araddr),
      .arlen     (m_axi_arlen),
      .arvalid   (m_axi_arvalid),
      .arready   (m_axi_arready),
      .rdata     (m_axi_rdata),
      .rresp     (m_axi_rresp),
      .rlast     (m_axi_rlast),
      .rvalid    (m_axi_rvalid),
      .rready    (m_axi_rready),
      .km_req    (km_req),
      .trng_valid(trng_valid),
      .trng_ready(trng_ready),
      .qreqn     (qreqn),
      .qacceptn  (qacceptn),
      .qdeny     (qdeny),
      .qactive   (qactive),
      .clock_on  (clk_on)
  );

  // VERDICT HELPERS
  function automatic longint unsigned cycle_now();
    return cycle_count;
  endfunction

  function automatic void tb_error(string msg);
    tb_error_count++;
    $display("ERROR: %s (cycle %0d)", msg, cycle_count);
  endfunction

  function automatic int total_errors();
    return tb_error_count + int'(u_mem.error_count) + int'(u_trng.error_count) +
        int'(u_km.error_count) + int'(u_qch.error_count) + int'(u_axi_chk.error_count) +
        int'(u_apb_chk.error_count) + int'(u_key_sb.error_count) + int'(u_cover.error_count) +
        monitor_errors();
  endfunction

  function automatic int monitor_errors();
`ifdef RPK_GLS
    return 0;
`else
    return int'(u_toggle.error_count) + int'(u_clear.error_count) +
        int'(dut.u_host_idle.error_count) + int'(u_work.error_count);
`endif
  endfunction

  `include "rpk_tb_drive.svh"

  // DESIGN CLOCK CONTROL
  localparam int PortOutputs = 34;
  localparam string PortOutputNames[PortOutputs] = '{
      "pready",
      "prdata",
      "pslverr",
      "m_axi_awid",
      "m_axi_awaddr",
      "m_axi_awlen",
      "m_axi_awsize",
      "m_axi_awburst",
      "m_axi_awlock",
      "m_axi_awcache",
      "m_axi_awprot",
      "m_axi_awvalid",
      "m_axi_wdata",
      "m_axi_wstrb",
      "m_axi_wlast",
      "m_axi_wvalid",
      "m_axi_bready",
      "m_axi_arid",
      "m_axi_araddr",
      "m_axi_arlen",
      "m_axi_arsize",
      "m_axi_arburst",
      "m_axi_arlock",
      "m_axi_arcache",
      "m_axi_arprot",
      "m_axi_arvalid",
      "m_axi_rready",
      "km_req",
      "km_ready",
      "trng_ready",
      "qacceptn",
      "qdeny",
      "qactive",
      "irq"
  };

  function automatic void port_outputs(output logic [127:0] value[PortOutputs]);
    value = '{
        128'(pready),
        128'(prdata),
        128'(pslverr),
        128'(m_axi_awid),
        128'(m_axi_awaddr),
        128'(m_axi_awlen),
        128'(m_axi_awsize),
        128'(m_axi_awburst),
        128'(m_axi_awlock),
        128'(m_axi_awcache),
        128'(m_axi_awprot),
        128'(m_axi_awvalid),
        128'(m_axi_wdata),
        128'(m_axi_wstrb),
        128'(m_axi_wlast),
        128'(m_axi_wvalid),
        128'(m_axi_bready),
        128'(m_axi_arid),
        128'(m_axi_araddr),
        128'(m_axi_arlen),
        128'(m_axi_arsize),
        128'(m_axi_arburst),
        128'(m_axi_arlock),
        128'(m_axi_arcache),
        128'(m_axi_arprot),
        128'(m_axi_arvalid),
        128'(m_axi_rready),
        128'(km_req),
        128'(km_ready),
        128'(trng_ready),
        128'(qacceptn),
        128'(qdeny),
        128'(qactive),
        128'(irq)
    };
  endfunction

  // Stops the design clock after the current cycle, as the SoC may only in
  // a granted Q_STOPPED. Returns once the gate enable has fallen.
  task automatic design_clock_stop();
    drive_slot();
    if (qreqn || qacceptn || qdeny)
      tb_error($sformatf(
               "design clock stopped outside Q_STOPPED (qreqn %0d qacceptn %0d qdeny %0d)",
               qreqn,
               qacceptn,
               qdeny
               ));
    clk_stop = 1;
    @(negedge clk);
    #(DriveSkew);
  endtask

  // Keeps the clock stopped for `cycles` cycles of clk and compares every
  // output port in both phases of each cycle with its value at the start
  task automatic design_clock_hold(input int cycles, output int changes, output string first);
    logic [127:0] held[PortOutputs];
    logic [127:0] now[PortOutputs];
    longint unsigned edges = dut_clk_edges;
    changes = 0;
    first   = "";
    port_outputs(held);
    for (int i = 0; i < 2 * cycles; i++) begin
      if (i % 2 == 0) @(posedge clk);
      else @(negedge clk);
      #(2 * DriveSkew);
      port_outputs(now);
      for (int k = 0; k < PortOutputs; k++) begin
        if (now[k] === held[k]) continue;
        if (changes == 0)
          first = $sformatf(
              "%s from 0x%0h to 0x%0h at cycle %0d",
              PortOutputNames[k],
              held[k],
              now[k],
              cycle_count
          );
        changes++;
        held[k] = now[k];
      end
    end
    if (dut_clk_edges != edges)
      tb_error($sformatf("%0d design clock edges while the clock was stopped", dut_clk_edges - edges
               ));
  endtask

  // Restarts the design clock. The first design edge is the next edge of clk.
  task automatic design_clock_start();
    drive_slot();
    clk_stop = 0;
    @(negedge clk);
    #(DriveSkew);
  endtask

  // TESTS
  `include "rpk_fw.svh"
  `include "rpk_tests.svh"
  `include "rpk_tests_keys.svh"
  `include "rpk_tests_secret.svh"
  `include "rpk_tests_secret_stress.svh"
`ifdef RPK_GLS
  // The power tests watch the gated clocks and the sweep state, so they are
  // not built at gate level and are reported as unknown tests there.
  task automatic run_test_power(input string name, output bit found);
    found = 0;
  endtask
`else
  `include "rpk_tests_power.svh"
`endif
  `include "rpk_tests_cover.svh"
  `include "rpk_tests_errors.svh"

  // VERDICT
  task automatic finish_test();
    int errors;
    repeat (2) @(posedge clk);
    u_mem.final_check();
    u_key_sb.summary();
`ifndef RPK_GLS
    u_work.summary();
`endif
    if (tb_check_count == 0) tb_error("the test ran no checks");
    errors = total_errors();
    if (errors == 0) begin
      $display("TEST %s SEED=%0d PASS", test_name, tb_seed);
      $finish;
    end else begin
      $display("TEST %s SEED=%0d FAIL errors=%0d", test_name, tb_seed, errors);
      $fatal(1);
    end
  endtask

  always @(posedge clk) begin
    if (cycle_count >= tb_timeout) begin
      $display("TEST %s SEED=%0d FAIL watchdog", test_name, tb_seed);
      $fatal(1);
    end
  end

  // MAIN
  initial begin : main
    process self;
    longint unsigned timeout_arg;

    if (!$value$plusargs("T=%s", test_name)) test_name = "";
    void'($value$plusargs("SEED=%d", tb_seed));
    void'($value$plusargs("BITS=%d", tb_bits));
    if ($value$plusargs("TIMEOUT=%d", timeout_arg)) tb_timeout = timeout_arg;

    self = process::self();
    self.srandom(tb_seed);
    u_mem.set_seed(tb_seed);
    u_trng.set_seed(tb_seed);
    u_km.set_seed(tb_seed);

    if (test_name == "") begin
      tb_error("no test named, run with +T=<name>");
      finish_test();
    end

    // rst_n is low from time 0, so dut_reset(ResetCycles) holds the first
    // reset for ResetCycles + 1 edges. reset_one_edge takes the first edge
    // alone and reset_round_robin the same ResetCycles + 1, both with qreqn
    // low so the block stays in Q_STOPPED.
    if (test_name == "reset_one_edge") dut_power_up_reset(1);
    else if (test_name == "reset_round_robin") dut_power_up_reset(ResetCycles + 1);
    else dut_reset(ResetCycles, 1);
    run_test(test_name);
    finish_test();
  end

endmodule
