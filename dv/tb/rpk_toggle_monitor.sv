module rpk_toggle_monitor
  import rpk_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          test_en,
    input longint unsigned               cycle,
    input logic            [NumGates-1:0] gclk,
    input logic            [NumGates-1:0] enable,
    input logic                          work,       // an enabled ring has a descriptor waiting

    // APB writes that can give a ring work
    input logic                          psel,
    input logic                          penable,
    input logic                          pwrite,
    input logic            [  ApbAw-1:0] paddr,

    // AXI requests and write responses
    input logic                          arvalid,
    input logic                          awvalid,
    input logic                          awready,
    input logic            [  AxiAw-1:0] awaddr,
    input logic                          bvalid,
    input logic                          bready,

    // record command and descriptor of the running job
    input logic                          cmd_valid,
    input logic                          cmd_ready,
    input dma_cmd_t                      cmd,
    input logic                          desc_valid,
    input logic            [      511:0] desc_data,

    // pair steps
    input logic                          step_valid,
    input logic                          step_ready,
    input pair_step_t                    step,
    input logic                          pair_idle
);

  /* verilator lint_off BLKSEQ */  // monitor state is updated in order inside one clocked process
  /* verilator lint_off PROCASSINIT */  // monitors are not reset with the DUT and start from declared values

  localparam int unsigned IdleDelay = 32;  // cycles from the record's B to the idle target
  localparam int unsigned PairQuietCycles = 8;  // idle cycles that close the last step of a job

  int unsigned     error_count = 0;

  // Rising edges of every gated clock since time 0
  longint unsigned gclk_edges[NumGates];
  longint unsigned edges_seen[NumGates];
  int unsigned     reset_cycles = 0;
  bit              reset_reported[NumGates];

  // IDLE WINDOW STATE
  bit              record_pending = 0;
  logic [AxiAw-1:0] record_addr = '0;
  bit              aw_is_record[$];
  bit              job_open = 0;
  bit              record_done = 0;  // a record's B returned since the last sign of a new job
  longint unsigned quiet_cycles = 0;  // cycles since the record's B or test_en low
  bit              window = 0;

  // Window statistics for the tests
  int unsigned     windows = 0;
  longint unsigned window_cycles = 0;
  longint unsigned window_length = 0;  // length of the current or last window
  int unsigned     idle_toggles = 0;

  // ZERO-DIGIT STEPS OF MODEXP_PUB
  logic [7:0]      job_opcode = '0;
  bit              step_open = 0;
  bit              step_zero = 0;
  bit              step_gated = 0;
  longint unsigned step_cycle = 0;
  int unsigned     pair_quiet = 0;
  int unsigned     zero_steps = 0;
  int unsigned     zero_steps_ungated = 0;

  initial begin
    foreach (gclk_edges[g]) begin
      gclk_edges[g] = 0;
      edges_seen[g] = 0;
      reset_reported[g] = 0;
    end
  end

  for (genvar g = 0; g < NumGates; g++) begin : g_count
    always @(posedge gclk[g]) gclk_edges[g]++;
  end

  localparam int unsigned ReportLimit = 10;  // errors printed, all are counted

  function automatic void monitor_error(string msg);
    error_count++;
    if (error_count <= ReportLimit) $display("ERROR: toggle monitor: %s (cycle %0d)", msg, cycle);
    else if (error_count == ReportLimit + 1)
      $display("ERROR: toggle monitor: further errors counted but not printed (cycle %0d)", cycle);
  endfunction

  function automatic string gate_name(int g);
    gate_e gate = gate_e'(g);
    return gate.name();
  endfunction

  function automatic longint unsigned edges_of(int g);
    return gclk_edges[g];
  endfunction

  function automatic bit waking_write();
    logic [5:0] offset = paddr[5:0];
    return psel && penable && pwrite && paddr >= 12'h100 && paddr < 12'h200 &&
        (offset == 6'h14 || offset == 6'h18);
  endfunction

  function automatic void close_step();
    if (step_open && step_zero && job_opcode == 8'(OP_MODEXP_PUB)) begin
      zero_steps++;
      if (!step_gated) begin
        zero_steps_ungated++;
        monitor_error($sformatf(
                      "mont1 enable never low during the zero-digit step issued at cycle %0d",
                      step_cycle));
      end
    end
    step_open = 0;
  endfunction

  // JOBS, RECORDS AND THE IDLE WINDOW
  always @(posedge clk) begin
    if (!rst_n) begin
      record_pending = 0;
      aw_is_record.delete();
      job_open = 0;
      record_done = 0;
      quiet_cycles = 0;
      window = 0;
      step_open = 0;
      pair_quiet = 0;
    end else begin
      if (desc_valid) job_opcode = desc_data[7:0];
      if (cmd_valid && cmd_ready && cmd.op == DMA_RECORD) begin
        record_pending = 1;
        record_addr = cmd.addr;
      end
      // A job opens when its FETCH is presented. An abort in that cycle
      // withdraws the FETCH, so the job may end with its record and no AR,
      // and its doorbell may have come before the last record.
      if (arvalid || (cmd_valid && cmd.op == DMA_FETCH)) job_open = 1;
      if (awvalid && awready) begin
        aw_is_record.push_back(record_pending && awaddr == record_addr);
        if (record_pending && awaddr == record_addr) record_pending = 0;
      end
      if (bvalid && bready) begin
        if (aw_is_record.size() == 0) begin
          monitor_error("write response with no AW seen");
        end else if (aw_is_record.pop_front()) begin
          job_open = 0;
          record_done = 1;
          quiet_cycles = 0;
        end
      end

      // A doorbell can start a job that an abort ends before its fetch, so
      // only the next record's response opens a window after one
      if (arvalid || awvalid || waking_write()) record_done = 0;
      if (job_open || !record_done || work || test_en) begin
        quiet_cycles = 0;
        window = 0;
      end else if (record_done) begin
        quiet_cycles++;
        if (!window && quiet_cycles > IdleDelay) begin
          window = 1;
          windows++;
          window_length = 0;
        end
      end
      if (window) begin
        window_cycles++;
        window_length++;
      end

      // Steps with mont1 off, from the issue to the next step or a quiet pair
      if (step_open && !enable[GATE_MONT1]) step_gated = 1;
      if (step_valid && step_ready) begin
        close_step();
        step_open  = 1;
        step_zero  = !step.mont1.en;
        step_gated = 0;
        step_cycle = cycle;
        pair_quiet = 0;
      end else if (step_open) begin
        pair_quiet = pair_idle ? pair_quiet + 1 : 0;
        if (pair_quiet >= PairQuietCycles) close_step();
      end
    end
  end

  // Edges of the cycle that started at the last rising edge of clk. Every
  // gate must be open in reset, checked from its second cycle because the
  // gate latches its enable while clk is low.
  always @(negedge clk) begin
    reset_cycles = rst_n ? 0 : reset_cycles + 1;
    for (int g = 0; g < NumGates; g++) begin
      if (reset_cycles >= 2 && gclk_edges[g] == edges_seen[g] && !reset_reported[g]) begin
        reset_reported[g] = 1;
        monitor_error($sformatf("gated clock %s stopped in reset", gate_name(g)));
      end
      if (rst_n) reset_reported[g] = 0;
      if (window && gclk_edges[g] != edges_seen[g]) begin
        idle_toggles++;
        monitor_error($sformatf("gated clock %s toggled %0d times in the idle window, %0d cycles in",
                                gate_name(g), gclk_edges[g] - edges_seen[g], window_length));
      end
      edges_seen[g] = gclk_edges[g];
    end
  end

  final begin
    $display("NOTE toggle monitor: %0d idle windows, %0d cycles, %0d toggles",
             windows, window_cycles, idle_toggles);
    $display("NOTE toggle monitor: %0d zero-digit steps, %0d with mont1 enable never low",
             zero_steps, zero_steps_ungated);
  end

endmodule
