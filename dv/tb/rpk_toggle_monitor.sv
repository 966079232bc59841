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

    // pair steps and the terms that open mont1's gate
    input logic                          step_valid,
    input logic                          step_ready,
    input pair_step_t                    step,
    input logic            [        1:0] pair_busy,
    input logic                          pair_abort,
    input logic                          pair_clear,
    input logic                          pair_clearing
);

  /* verilator lint_off BLKSEQ */  // monitor state is updated in order inside one clocked process
  /* verilator lint_off PROCASSINIT */  // monitors are not reset with the DUT and start from declared values

  localparam int unsigned IdleDelay = 32;  // cycles from the record's B to the idle target
  localparam int unsigned HoldCycles = 4;  // enable tail of rpk_pwr after its active term falls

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

  // MONT1 IN THE STEPS OF MODEXP_PUB
  logic [7:0]      job_opcode = '0;
  longint unsigned sample = 0;  // posedges since time 0, the number of the cycle just ended
  longint unsigned mont1_open_last = 0;  // last cycle with busy[1], clear, clearing, abort or reset
  bit              step_open = 0;
  bit              step_zero = 0;  // a zero digit, otherwise another step with mont1 off
  bit              step_cut = 0;  // met by an abort, a clear or a reset
  longint unsigned step_cycle = 0;
  longint unsigned step_length = 0;
  longint unsigned step_clocked = 0;  // cycles with mont1's enable high
  longint unsigned step_late = 0;  // of those, cycles past the tail
  longint unsigned step_late_cycle = 0;
  bit              tail_armed = 0;
  int              tail_run = 0;
  int              step_tail = -1;  // enable-high cycles after busy[1] fell in the step

  // Step statistics for the tests and the NOTE lines
  int unsigned     zero_steps = 0;
  int unsigned     zero_steps_failed = 0;
  longint unsigned zero_cycles = 0;
  longint unsigned zero_clocked = 0;
  longint unsigned zero_clocked_max = 0;
  int unsigned     zero_tails = 0;
  int              zero_tail_min = -1;
  int              zero_tail_max = -1;
  int unsigned     other_steps = 0;
  int unsigned     other_steps_failed = 0;
  int unsigned     steps_cut = 0;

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

  // The mont0 squaring of S with B = P, the form of a digit step
  function automatic bit zero_digit(pair_step_t candidate);
    return candidate.mont0.en && !candidate.mont0.plain && candidate.mont0.bsrc == BSRC_P &&
        candidate.p_region == rpk_expseq_pkg::RegS &&
        candidate.mont0.dst == {1'b0, rpk_expseq_pkg::RegS};
  endfunction

  function automatic void close_step();
    if (!step_open) return;
    step_open = 0;
    if (step_cut) begin
      steps_cut++;
      return;
    end
    if (!step_zero) begin
      other_steps++;
      if (step_late != 0) begin
        other_steps_failed++;
        monitor_error($sformatf(
                      "mont1 enable high in %0d cycles past its tail, first at cycle %0d, in the MODEXP_PUB step with mont1 off accepted at cycle %0d",
                      step_late, step_late_cycle, step_cycle));
      end
      return;
    end
    zero_steps++;
    zero_cycles += step_length;
    zero_clocked += step_clocked;
    if (step_clocked > zero_clocked_max) zero_clocked_max = step_clocked;
    if (step_tail >= 0) begin
      zero_tails++;
      if (zero_tail_min < 0 || step_tail < zero_tail_min) zero_tail_min = step_tail;
      if (step_tail > zero_tail_max) zero_tail_max = step_tail;
    end
    if (step_late != 0) begin
      zero_steps_failed++;
      monitor_error($sformatf(
                    "mont1 enable high in %0d cycles past its tail, first at cycle %0d, in the zero-digit step accepted at cycle %0d",
                    step_late, step_late_cycle, step_cycle));
    end
  endfunction

  // JOBS, RECORDS AND THE IDLE WINDOW
  always @(posedge clk) begin
    sample++;
    if (!rst_n) begin
      record_pending = 0;
      aw_is_record.delete();
      job_open = 0;
      record_done = 0;
      quiet_cycles = 0;
      window = 0;
      if (step_open) step_cut = 1;
      close_step();
      mont1_open_last = sample;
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

      // A step runs from its accept to the cycle before the next accept or
      // the job's RECORD command. The next accept may open mont1 by rule, so
      // that cycle belongs to the next step.
      if ((step_valid && step_ready) || (cmd_valid && cmd_ready && cmd.op == DMA_RECORD))
        close_step();
      if (step_valid && step_ready && !step.mont1.en && job_opcode == 8'(OP_MODEXP_PUB)) begin
        step_open = 1;
        step_zero = zero_digit(step);
        step_cut = 0;
        step_cycle = cycle;
        step_length = 0;
        step_clocked = 0;
        step_late = 0;
        tail_armed = 0;
        step_tail = -1;
      end

      // The rule's own terms open mont1, and the tail follows the last of them
      if (pair_busy[1] || pair_abort || pair_clear || pair_clearing) mont1_open_last = sample;
      if (step_open) begin
        step_length++;
        if (pair_abort || pair_clear || pair_clearing) step_cut = 1;
        if (enable[GATE_MONT1]) begin
          step_clocked++;
          if (sample - mont1_open_last > HoldCycles) begin
            if (step_late == 0) step_late_cycle = cycle;
            step_late++;
          end
        end
        if (pair_busy[1]) begin
          tail_armed = 1;
          tail_run   = 0;
        end else if (tail_armed && enable[GATE_MONT1]) begin
          tail_run++;
        end else if (tail_armed) begin
          tail_armed = 0;
          step_tail  = tail_run;
        end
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
    $display("NOTE toggle monitor: %0d zero-digit steps of MODEXP_PUB, %0d breaking the mont1 rule",
             zero_steps, zero_steps_failed);
    $display("NOTE toggle monitor: mont1 clocked in %0d of their %0d cycles, at most %0d in one step",
             zero_clocked, zero_cycles, zero_clocked_max);
    $display("NOTE toggle monitor: mont1 enable fell %0d to %0d cycles after busy[1] in %0d of them",
             zero_tail_min, zero_tail_max, zero_tails);
    $display("NOTE toggle monitor: %0d other MODEXP_PUB steps with mont1 off, %0d breaking the rule, %0d steps met by an abort, clear or reset",
             other_steps, other_steps_failed, steps_cut);
  end

endmodule
