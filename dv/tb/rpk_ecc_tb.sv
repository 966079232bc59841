`timescale 1ns / 1ps

// Gated clocks of the block, in the order of its gate list
`ifndef RPK_ECC_GCLK
`define RPK_ECC_GCLK dut.u_pwr.gclk
`endif

module rpk_ecc_tb;
  import rpk_pkg::*;
  import rpk_tb_pkg::*;

  localparam realtime HalfPeriod = 1.25ns;  // 400 MHz
  localparam realtime DriveSkew = 0.2ns;
  localparam int ResetCycles = 16;
  localparam int EccGates = 6;
  localparam int IdleDelay = 32;  // cycles from the record's B to the idle target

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

  // TEST STATE
  string test_name = "";
  int unsigned tb_seed = 1;
  int tb_bits = 0;
  longint unsigned tb_timeout = 20_000_000;
  int tb_check_count = 0;
  int tb_error_count = 0;
  logic irq_w;
  bit apb_busy = 0;
  bit clk_stop = 0;  // the design clock is never stopped here
  longint unsigned apb_last_write[logic [11:0]];  // access phase cycle

  // DUT PORTS
  logic test_en = 0;

  logic [ApbAw-1:0] paddr = '0;
  logic psel = 0;
  logic penable = 0;
  logic pwrite = 0;
  logic [ApbDw-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [ApbDw-1:0] prdata;
  logic pslverr;

  logic [AxiIdW-1:0] m_axi_awid;
  logic [AxiAw-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AxiDw-1:0] m_axi_wdata;
  logic [AxiSw-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AxiIdW-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AxiIdW-1:0] m_axi_arid;
  logic [AxiAw-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AxiIdW-1:0] m_axi_rid;
  logic [AxiDw-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  logic trng_valid;
  logic trng_ready;
  logic [WordW-1:0] trng_data;

  logic qreqn;
  logic qacceptn;
  logic qdeny;
  logic qactive;

  logic irq;

  assign irq_w = irq;

  // DESIGN UNDER TEST
  rpk_ecc_top dut (
      .clk          (clk),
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

  rpk_qch_model u_qch (
      .clk     (clk),
      .rst_n   (rst_n),
      .cycle   (cycle_count),
      .qreqn   (qreqn),
      .qacceptn(qacceptn),
      .qdeny   (qdeny),
      .qactive (qactive),
      .clock_on(1'b1)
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

  rpk_ecc_scalar_scoreboard u_scalar (
      .clk       (clk),
      .rst_n     (rst_n),
      .cycle     (cycle_count),
      .trng_valid(trng_valid),
      .trng_ready(trng_ready),
      .trng_data (trng_data),
      .wvalid    (m_axi_wvalid),
      .wready    (m_axi_wready),
      .wdata     (m_axi_wdata),
      .wstrb     (m_axi_wstrb),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pready    (pready),
      .prdata    (prdata)
  );

  // APB WRITE LOG
  always @(posedge clk) if (psel && penable && pwrite) apb_last_write[paddr] = cycle_count;

  // IDLE WINDOW
  // The engine's toggle monitor counts rising edges of every gated clock
  // from IdleDelay cycles after a record's write response until the next
  // sign of a job. The same count runs here on the block's six gates.
  // Records are the AWs into a completion area the tests set up.
  /* verilator lint_off BLKSEQ */
  logic            [EccGates-1:0] gclk;
  longint unsigned                gclk_edges             [EccGates];
  longint unsigned                edges_seen             [EccGates];
  bit                             gate_reset_stuck       [EccGates];
  longint unsigned                cpl_lo                 [NumRings];
  longint unsigned                cpl_hi                 [NumRings];
  bit                             aw_is_record           [       $];
  bit                             idle_job_open = 0;
  bit                             idle_record_done = 0;
  longint unsigned                idle_quiet = 0;
  bit                             idle_window = 0;
  int unsigned                    idle_windows = 0;
  longint unsigned                idle_window_cycles = 0;
  longint unsigned                idle_window_length = 0;
  int unsigned                    idle_toggles = 0;
  int unsigned                    idle_errors = 0;
  int unsigned                    idle_reset_cycles = 0;

  assign gclk = `RPK_ECC_GCLK;

  initial begin
    foreach (gclk_edges[g]) begin
      gclk_edges[g] = 0;
      edges_seen[g] = 0;
      gate_reset_stuck[g] = 0;
    end
    foreach (cpl_lo[r]) begin
      cpl_lo[r] = 1;
      cpl_hi[r] = 0;
    end
  end

  for (genvar g = 0; g < EccGates; g++) begin : g_gate_edges
    always @(posedge gclk[g]) gclk_edges[g]++;
  end

  function automatic void idle_error(string msg);
    idle_errors++;
    if (idle_errors <= 10) $display("ERROR: idle monitor: %s (cycle %0d)", msg, cycle_count);
  endfunction

  function automatic bit idle_is_record(logic [AxiAw-1:0] addr);
    foreach (cpl_lo[r]) if (64'(addr) >= cpl_lo[r] && 64'(addr) <= cpl_hi[r]) return 1;
    return 0;
  endfunction

  function automatic bit idle_waking_write();
    return psel && penable && pwrite && paddr >= 12'h100 && paddr < 12'h200 &&
        (paddr[5:0] == 6'h14 || paddr[5:0] == 6'h18);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_is_record.delete();
      idle_job_open = 0;
      idle_record_done = 0;
      idle_quiet = 0;
      idle_window = 0;
    end else begin
      if (m_axi_arvalid) idle_job_open = 1;
      if (m_axi_awvalid && m_axi_awready) aw_is_record.push_back(idle_is_record(m_axi_awaddr));
      if (m_axi_bvalid && m_axi_bready) begin
        if (aw_is_record.size() == 0) idle_error("write response with no AW seen");
        else if (aw_is_record.pop_front()) begin
          idle_job_open = 0;
          idle_record_done = 1;
          idle_quiet = 0;
        end
      end
      if (m_axi_arvalid || m_axi_awvalid || idle_waking_write()) idle_record_done = 0;
      if (idle_job_open || !idle_record_done || test_en) begin
        idle_quiet  = 0;
        idle_window = 0;
      end else begin
        idle_quiet++;
        if (!idle_window && idle_quiet > IdleDelay) begin
          idle_window = 1;
          idle_windows++;
          idle_window_length = 0;
        end
      end
      if (idle_window) begin
        idle_window_cycles++;
        idle_window_length++;
      end
    end
  end

  // Self-test only: hand over the errors counted so far
  function automatic int idle_claim();
    int count = int'(idle_errors);
    idle_errors = 0;
    return count;
  endfunction

  // Self-test only: opens every gate by its active input
  task automatic idle_plant(input int cycles);
    drive_slot();
    force dut.u_pwr.active = '1;
    repeat (cycles) @(posedge clk);
    drive_slot();
    release dut.u_pwr.active;
  endtask

  // Every gate must be open in reset, from its second cycle, because the
  // gate latches its enable while clk is low
  always @(negedge clk) begin
    idle_reset_cycles = rst_n ? 0 : idle_reset_cycles + 1;
    for (int g = 0; g < EccGates; g++) begin
      if (idle_reset_cycles >= 2 && gclk_edges[g] == edges_seen[g] && !gate_reset_stuck[g]) begin
        gate_reset_stuck[g] = 1;
        idle_error($sformatf("gated clock %0d stopped in reset", g));
      end
      if (rst_n) gate_reset_stuck[g] = 0;
      if (idle_window && gclk_edges[g] != edges_seen[g]) begin
        idle_toggles++;
        idle_error($sformatf(
                   "gated clock %0d toggled %0d times in the idle window, %0d cycles in",
                   g,
                   gclk_edges[g] - edges_seen[g],
                   idle_window_length
                   ));
      end
      edges_seen[g] = gclk_edges[g];
    end
  end
  /* verilator lint_on BLKSEQ */

  // OUTPUTS IN RESET
  // The valid and ready outputs follow rst_n itself, and qacceptn from the
  // first reset edge on
  int unsigned reset_errors = 0;
  bit          reset_edge_seen = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      reset_edge_seen = 0;
    end else begin
      if (pready || trng_ready || m_axi_awvalid || m_axi_arvalid || m_axi_wvalid || m_axi_rready ||
          m_axi_bready || (reset_edge_seen && qacceptn)) begin
        reset_errors++;
        if (reset_errors <= 4)
          $display(
              "ERROR: in reset pready %0d trng_ready %0d awvalid %0d arvalid %0d wvalid %0d rready %0d bready %0d qacceptn %0d (cycle %0d)",
              pready,
              trng_ready,
              m_axi_awvalid,
              m_axi_arvalid,
              m_axi_wvalid,
              m_axi_rready,
              m_axi_bready,
              qacceptn,
              cycle_count
          );
      end
      reset_edge_seen = 1;
    end
  end

  // DESIGN STATE
  // Register-file words, read registers and the T and T-N stores of both
  // multipliers, by the names the unit testbench of the multipliers uses.
  // Register r holds words 8r to 8r + 7.
  localparam int EccForceCycles = 2000;  // longer than one ladder step
  localparam int RfWords = 256;
  localparam int RfRegWords = 8;

  // Register-file words in address order, gathered from the banks.
  logic [63:0] rf_words[RfWords];

  for (genvar b = 0; b < rpk_ecc_pkg::RfBanks; b++) begin : g_rf_bank
    for (genvar i = 0; i < RfWords / rpk_ecc_pkg::RfBanks; i++) begin : g_word
      assign rf_words[b*(RfWords/rpk_ecc_pkg::RfBanks)+i] = dut.u_rf.g_bank[b].u_bank.word_q[i];
    end
  end

  function automatic void ecc_note_word(string name, int index, logic [63:0] value, ref int nonzero,
                                        ref string first);
    if (value === '0) return;
    nonzero++;
    if (first == "") first = $sformatf("%s[%0d] = %016h", name, index, value);
  endfunction

  function automatic void ecc_state_nonzero(output int nonzero, output string first);
    nonzero = 0;
    first   = "";
    for (int w = 0; w < RfWords; w++) ecc_note_word("rf", w, rf_words[w], nonzero, first);
    for (int p = 0; p < 3; p++) begin
      ecc_note_word("rf read a", p, dut.u_rf.rd_data_a_q[p], nonzero, first);
      ecc_note_word("rf read b", p, dut.u_rf.rd_data_b_q[p], nonzero, first);
    end
    ecc_note_word("rf dma read", 0, dut.u_rf.dma_rdata_q, nonzero, first);
    for (int w = 0; w < $size(dut.u_mul.g_unit[0].u_mont.u_t.mem); w++) begin
      ecc_note_word("mont0 T", w, dut.u_mul.g_unit[0].u_mont.u_t.mem[w], nonzero, first);
      ecc_note_word("mont0 T-N", w, dut.u_mul.g_unit[0].u_mont.u_tn.mem[w], nonzero, first);
      ecc_note_word("mont1 T", w, dut.u_mul.g_unit[1].u_mont.u_t.mem[w], nonzero, first);
      ecc_note_word("mont1 T-N", w, dut.u_mul.g_unit[1].u_mont.u_tn.mem[w], nonzero, first);
    end
  endfunction

  // Every job clears the block before its record, and a decode reject
  // leaves it clear, so the state must be zero when a record's AWVALID
  // first rises
  int unsigned clear_checks = 0;
  int unsigned clear_errors = 0;
  bit          record_aw_pending = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_aw_pending = 0;
    end else if (m_axi_awvalid && !record_aw_pending && idle_is_record(m_axi_awaddr)) begin
      int nonzero;
      string first;
      ecc_state_nonzero(nonzero, first);
      clear_checks++;
      if (nonzero != 0) begin
        clear_errors++;
        $display(
            "ERROR: clear check: %0d words not zero at the record AW to 0x%010h, first %s (cycle %0d)",
            nonzero, m_axi_awaddr, first, cycle_count);
      end
      record_aw_pending = !m_axi_awready;
    end else if (m_axi_awvalid && m_axi_awready) begin
      record_aw_pending = 0;
    end
  end

  // LADDER REGISTERS
  // The ladder's masked swaps exchange R0 and R1 coordinate by coordinate,
  // so the registers of R0 and R1 are read off the ALU_SWAP commands: a for
  // one point, b for the other.
  bit                 swap_watch = 0;
  int unsigned        swap_count     [logic [15:0]];  // {a, b} -> commands

  logic        [15:0] swap_pair;

  assign swap_pair = {8'(dut.u_alu.ctl.cmd.a), 8'(dut.u_alu.ctl.cmd.b)};

  always @(posedge clk) begin
    if (swap_watch && dut.u_alu.ctl.valid && dut.u_alu.ctl.ready &&
        dut.u_alu.ctl.cmd.op == rpk_ecc_pkg::ALU_SWAP)
      swap_count[swap_pair] = swap_count.exists(swap_pair) ? swap_count[swap_pair] + 1 : 1;
  end

  // Registers a (side 0) or b (side 1) of every pair swapped at least
  // `least` times
  function automatic void ecc_ladder_registers(int side, int least, output int regs[$]);
    regs = {};
    foreach (swap_count[pair])
    if (swap_count[pair] >= least) regs.push_back(side == 0 ? int'(pair[15:8]) : int'(pair[7:0]));
  endfunction

  // FORCED ZERO
  // The write data of one multiplier is held at zero. mont0 writes R0 (the
  // doubling) and mont1 writes R1 (the addition), so a window longer than a
  // ladder step leaves that point all-zero. A force on the register words
  // themselves would make every access of the array forceable in the model
  // and slow every test down.
  task automatic ecc_force_zero(input int side, input bit on);
    drive_slot();
    if (side == 0) begin
      if (on) force dut.mont0_port.wr_data = '0;
      else release dut.mont0_port.wr_data;
    end else begin
      if (on) force dut.mont1_port.wr_data = '0;
      else release dut.mont1_port.wr_data;
    end
  endtask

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
        int'(u_qch.error_count) + int'(u_axi_chk.error_count) + int'(u_apb_chk.error_count) +
        int'(u_scalar.error_count) + int'(idle_errors) + int'(clear_errors) +
        int'(reset_errors);
  endfunction

  // PORT DRIVING AND TESTS
  `include "rpk_tb_drive.svh"
  `include "rpk_fw.svh"
  `include "rpk_ecc_fw.svh"
  `include "rpk_ecc_tests.svh"
  `include "rpk_ecc_tests_errors.svh"

  // VERDICT
  task automatic finish_test();
    int errors;
    repeat (2) @(posedge clk);
    u_mem.final_check();
    u_scalar.summary();
    $display("NOTE idle monitor: %0d idle windows, %0d cycles, %0d toggles", idle_windows,
             idle_window_cycles, idle_toggles);
    $display("NOTE clear check: %0d records, %0d with state left", clear_checks, clear_errors);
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
    int first_edges;

    if (!$value$plusargs("T=%s", test_name)) test_name = "";
    void'($value$plusargs("SEED=%d", tb_seed));
    void'($value$plusargs("BITS=%d", tb_bits));
    if ($value$plusargs("TIMEOUT=%d", timeout_arg)) tb_timeout = timeout_arg;

    self = process::self();
    self.srandom(tb_seed);
    u_mem.set_seed(tb_seed);
    u_trng.set_seed(tb_seed);

    if (test_name == "") begin
      tb_error("no test named, run with +T=<name>");
      finish_test();
    end

    first_edges = ecc_first_reset_edges(test_name);
    if (first_edges == 0) dut_reset(ResetCycles, 1);
    else dut_power_up_reset(first_edges);

    run_ecc_test(test_name);
    finish_test();
  end

endmodule
