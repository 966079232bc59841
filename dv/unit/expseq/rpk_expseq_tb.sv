// Self-checking unit testbench of the exponent sequencer.
module rpk_expseq_tb;
  import rpk_pkg::*;

  localparam int unsigned Watchdog = 2_000_000;
  localparam int unsigned RegionWords = 64;
  localparam logic [WordW-1:0] OutPattern = 64'ha5a5_0000_5a5a_0000;
  typedef logic [MaxBits-1:0] big_t;

  logic clk;
  logic rst_n;
  /* verilator lint_off UNUSEDSIGNAL */  // checked by the bound checker
  logic trng_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  initial clk = 1'b0;
  always #5 clk = !clk;

  // UNITS
  rpk_job_if job ();
  rpk_spad_if #(.Aw(SpadAw)) spad ();
  rpk_pair_if pair ();
  rpk_buf_if pair_buf ();
  rpk_addinv_if addinv ();
  rpk_buf_if addinv_buf ();

  rpk_expseq u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .job       (job.seq),
      .spad      (spad.requester),
      .pair      (pair.seq),
      .pair_buf  (pair_buf.requester),
      .addinv    (addinv.seq),
      .addinv_buf(addinv_buf.requester),
      .trng_valid(1'b0),
      .trng_ready(trng_ready),
      .trng_data ('0)
  );

  rpk_spad_model u_spad (
      .clk  (clk),
      .rst_n(rst_n),
      .port (spad.responder)
  );

`ifdef RPK_REAL_UNITS
  rpk_mont_pair u_pair (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctl     (pair.pair),
      .buf_port(pair_buf.responder)
  );

  rpk_addinv u_addinv (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctl     (addinv.addinv),
      .buf_port(addinv_buf.responder)
  );
`else
  rpk_pair_model u_pair (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctl     (pair.pair),
      .buf_port(pair_buf.responder)
  );

  rpk_addinv_model u_addinv (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctl     (addinv.addinv),
      .buf_port(addinv_buf.responder)
  );
`endif

  // SCOREBOARD
  int passed = 0;
  int failed = 0;
  int watchdog_limit = Watchdog;
  int last_cycles = 0;

  function automatic logic [LenW-1:0] words_of(int nbits);
    return LenW'((nbits + 63) / 64);
  endfunction

  function automatic void load_region(logic [HalfAw-1:0] base, big_t value);
    for (int i = 0; i < RegionWords; i++)
    u_spad.mem[SpadAw'(base)+SpadAw'(i)] = value[i*WordW+:WordW];
  endfunction

  function automatic big_t read_out(int s);
    big_t value = '0;
    for (int i = s - 1; i >= 0; i--)
    value = (value << WordW) | big_t'(u_spad.mem[SpadAw'(WorkOut)+SpadAw'(i)]);
    return value;
  endfunction

  function automatic logic out_untouched();
    for (int i = 0; i < RegionWords; i++) begin
      if (u_spad.mem[SpadAw'(WorkOut)+SpadAw'(i)] != (OutPattern | WordW'(i))) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int model_errors();
`ifdef RPK_REAL_UNITS
    return 0;
`else
    return u_pair.errors + u_addinv.errors;
`endif
  endfunction

  // After an abort every unit buffer must read as zero.
  function automatic logic units_cleared();
`ifdef RPK_REAL_UNITS
    return 1'b1;
`else
    for (int i = 0; i < MaxWords; i++) begin
      for (int r = 0; r < 4; r++) if (u_pair.region[r][i] != '0) return 1'b0;
      for (int b = 0; b < 6; b++) if (u_addinv.buffer[b][i] != '0) return 1'b0;
      if (u_pair.modulus[i] != '0) return 1'b0;
    end
    return (u_pair.n0 == '0) && (u_addinv.n0 == '0);
`endif
  endfunction

  task automatic run_case(string name, logic [7:0] op, int bits, int ebits, big_t n, big_t a,
                          big_t b, int expect_status, big_t expect_result, int expect_p0,
                          int expect_p1, int abort_at, int reset_at);
    int s;
    int cycles;
    int errors_before;
    string reason;
    status_e status;
    logic [CountW-1:0] products0, products1;
    big_t result, mask;

    s = int'(words_of(bits));
    errors_before = model_errors();
    load_region(WorkA, a);
    load_region(WorkB, b);
    load_region(WorkN, n);
    for (int i = 0; i < RegionWords; i++)
      u_spad.mem[SpadAw'(WorkOut)+SpadAw'(i)] = OutPattern | WordW'(i);

    // start
    while (!job.idle) @(negedge clk);
    job.params = '{
        opcode: opcode_e'(op),
        flags: '0,
        slot: '0,
        bits: BitsW'(bits),
        words: LenW'(s),
        ebits: BitsW'(ebits),
        ewords: words_of(ebits)
    };
    job.start = 1'b1;
    @(negedge clk);
    job.start = 1'b0;

    // wait for done
    cycles = 0;
    reason = "";
    while (!job.done) begin
      @(negedge clk);
      cycles++;
      if (abort_at != 0 && cycles == abort_at) job.abort = 1'b1;
      if (reset_at != 0 && cycles == reset_at) break;
      if (cycles > watchdog_limit) begin
        reason = "watchdog";
        break;
      end
    end

    // A reset drops the job without done. The next case starts in the first
    // cycle after the reset ends.
    if (reset_at != 0) begin
      if (job.done) reason = "done before the reset";
      rst_n = 1'b0;
      repeat (3) begin
        @(negedge clk);
        if (spad.req || pair_buf.req || addinv_buf.req || pair.step_valid || addinv.cmd_valid ||
            job.done) begin
          reason = "request or done while in reset";
        end
      end
      rst_n = 1'b1;
      if (!job.idle) reason = "not idle after reset";
      if (reason == "") begin
        passed++;
        $display("PASS %-28s s=%0d reset at cycle %0d", name, s, cycles);
      end else begin
        failed++;
        $display("FAIL %-28s s=%0d reset at cycle %0d: %s", name, s, cycles, reason);
      end
      return;
    end
    status = job.status;
    products0 = job.products0;
    products1 = job.products1;
    job.abort = 1'b0;

    // check
    mask = (big_t'(1) << (WordW * s)) - 1'b1;
    result = read_out(s);
    if (reason != "") begin
    end else if (int'(status) != expect_status) begin
      reason = $sformatf("status %02h, expected %02h", status, expect_status);
    end else if (status == ST_OK && result != (expect_result & mask)) begin
      reason = $sformatf("result %h, expected %h", result, expect_result);
    end else if (status != ST_OK && status != ST_ABORTED && !out_untouched()) begin
      reason = "WorkOut written on a failed job";
    end else if (expect_p0 >= 0 && products0 != CountW'(expect_p0)) begin
      reason = $sformatf("mont0 products %0d, expected %0d", products0, expect_p0);
    end else if (expect_p1 >= 0 && products1 != CountW'(expect_p1)) begin
      reason = $sformatf("mont1 products %0d, expected %0d", products1, expect_p1);
    end else if (model_errors() != errors_before) begin
      reason = "unit model reported a contract error";
    end else if (status == ST_ABORTED && !units_cleared()) begin
      reason = "unit buffers not cleared after abort";
    end else if (u_spad.vault_reads != 0) begin
      reason = "key vault read";
    end

    if (reason == "") begin
      passed++;
      $display("PASS %-28s s=%0d cycles=%0d mont0=%0d mont1=%0d", name, s, cycles, products0,
               products1);
    end else begin
      failed++;
      $display("FAIL %-28s s=%0d cycles=%0d: %s", name, s, cycles, reason);
    end
    last_cycles = cycles;
    repeat (3) @(negedge clk);
  endtask

  // ABORT SWEEP
  // The case is aborted in every cycle of its clean run, and each abort is
  // followed by the same case run cleanly. Late product pulses, requests and
  // returns around the abort then meet every phase of the routine. The sweep
  // stops at its first failure, because a hung sequencer never goes idle.
  task automatic abort_sweep(string name, logic [7:0] op, int bits, int ebits, big_t n, big_t a,
                             big_t b, int expect_status, big_t expect_result, int expect_p0,
                             int expect_p1);
    int length;
    int failed_before;

    run_case(name, op, bits, ebits, n, a, b, expect_status, expect_result, expect_p0, expect_p1, 0,
             0);
    length = last_cycles;
    watchdog_limit = 20 * length + 1000;
    for (int cycle = 1; cycle < length && failed == 0; cycle++) begin
      failed_before = failed;
      run_case($sformatf("%s_abort%0d", name, cycle), op, bits, ebits, n, a, b, int'(ST_ABORTED),
               '0, -1, -1, cycle, 0);
      if (failed != failed_before) break;
      run_case(name, op, bits, ebits, n, a, b, expect_status, expect_result, expect_p0, expect_p1,
               0, 0);
      if (last_cycles < length) length = last_cycles;
    end
    watchdog_limit = Watchdog;
  endtask

  // CASES
  initial begin
    string path;
    string line;
    string name;
    int fd;
    int fields;
    logic [7:0] op;
    int bits, ebits, expect_status, expect_p0, expect_p1, abort_at, reset_at;
    big_t n, a, b, expect_result;
    string sweep_name;
    logic  sweep;

    sweep      = $value$plusargs("abort_sweep=%s", sweep_name);
    rst_n      = 1'b0;
    job.params = '0;
    job.start  = 1'b0;
    job.abort  = 1'b0;
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "no +cases= file given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      fields = $sscanf(
          line,
          "%s %h %d %d %h %h %h %h %h %d %d %d %d",
          name,
          op,
          bits,
          ebits,
          n,
          a,
          b,
          expect_status,
          expect_result,
          expect_p0,
          expect_p1,
          abort_at,
          reset_at
      );
      if (fields != 13) $fatal(1, "unparsed case line: %s", line);
      if (sweep) begin
        if (name == sweep_name) begin
          abort_sweep(name, op, bits, ebits, n, a, b, expect_status, expect_result, expect_p0,
                      expect_p1);
        end
        continue;
      end
      run_case(name, op, bits, ebits, n, a, b, expect_status, expect_result, expect_p0, expect_p1,
               abort_at, reset_at);
    end
    $fclose(fd);

    $display("expseq cases: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "expseq unit test failed");
    $finish;
  end

  // IDLE WATCHDOG
  // The waits for idle have no cycle limit of their own, so a sequencer that
  // never returns to idle after a failed case is stopped here.
  int unsigned busy_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n || job.idle) busy_cycles <= 0;
    else busy_cycles <= busy_cycles + 1;
    if (busy_cycles > 2 * Watchdog) $fatal(1, "expseq_tb: not idle for %0d cycles", busy_cycles);
  end

endmodule
