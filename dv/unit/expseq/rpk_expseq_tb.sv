// Self-checking unit testbench of the exponent sequencer.
module rpk_expseq_tb;
  import rpk_pkg::*;

  localparam int unsigned Watchdog = 4_000_000;
  localparam int unsigned RegionWords = 64;
  localparam int unsigned ClearLimit = 400;  // cycles from reset to idle
  localparam logic [WordW-1:0] OutPattern = 64'ha5a5_0000_5a5a_0000;
  typedef logic [MaxBits-1:0] big_t;
  typedef logic [MaxBits+WordW-1:0] wide_t;  // a blinded exponent

  // One line of a case file
  typedef struct {
    string      name;
    logic [7:0] op;
    int         bits;
    int         ebits;
    logic [7:0] flags;
    int         slot;
    int         key_ebits;
    big_t       n;
    big_t       a;
    big_t       b;
    big_t       e;
    big_t       p;
    big_t       q;
    big_t       dp;
    big_t       dq;
    big_t       qinv;
    big_t       trng;
    int         trng_words;
    int         trng_gap;
    int         trng_stop;
    int         timeout;
    int         status;
    big_t       result;
    int         products0;
    int         products1;
    int         abort_at;
    int         reset_at;
    string      group;
  } case_t;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // UNITS
  rpk_job_if job ();
  rpk_spad_if #(.Aw(SpadAw)) spad ();
  rpk_pair_if pair ();
  rpk_buf_if pair_buf ();
  rpk_addinv_if addinv ();
  rpk_buf_if addinv_buf ();

  logic             trng_valid;
  logic             trng_ready;
  logic [WordW-1:0] trng_data;

  rpk_expseq u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .job       (job.seq),
      .spad      (spad.requester),
      .pair      (pair.seq),
      .pair_buf  (pair_buf.requester),
      .addinv    (addinv.seq),
      .addinv_buf(addinv_buf.requester),
      .trng_valid(trng_valid),
      .trng_ready(trng_ready),
      .trng_data (trng_data)
  );

  rpk_spad_model u_spad (
      .clk  (clk),
      .rst_n(rst_n),
      .port (spad.responder)
  );

`ifdef RPK_REAL_UNITS
  rpk_mont_pair u_pair (
      .clk     (clk),
      .mont_clk({clk, clk}),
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

  // TRNG SOURCE
  // Word k of the case is offered after trng_gap cycles of trng_ready, and
  // no word is offered from index trng_stop on.
  big_t trng_pool;
  int   trng_total;
  int   trng_index;
  int   trng_wait;
  int   trng_gap;
  int   trng_stop;

  assign trng_valid = rst_n && (trng_index < trng_total) && (trng_index != trng_stop) &&
      (trng_wait >= trng_gap);
  assign trng_data = trng_valid ? trng_pool[trng_index*WordW+:WordW] : '0;

  always @(posedge clk) begin
    if (trng_valid && trng_ready) begin
      trng_index <= trng_index + 1;
      trng_wait  <= 0;
    end else if (trng_ready) begin
      trng_wait <= trng_wait + 1;
    end
  end

  // ENTROPY TIMEOUT RULE
  // Once trng_ready has been high without trng_valid for trng_timeout cycles
  // in a row, trng_ready must stay low until the job is done.
  int unsigned trng_starved;  // cycles in a row of trng_ready without trng_valid
  bit          timeout_due;
  int          late_ready;  // cycles of trng_ready after the timeout was due

  always @(posedge clk) begin
    if (!rst_n || job.start || job.done) begin
      trng_starved <= 0;
      timeout_due  <= 1'b0;
    end else begin
      if (timeout_due && trng_ready) late_ready <= late_ready + 1;
      trng_starved <= (trng_ready && !trng_valid) ? trng_starved + 1 : 0;
      if (job.trng_timeout != '0 && trng_ready && !trng_valid &&
          CountW'(trng_starved + 1) == job.trng_timeout)
        timeout_due <= 1'b1;
    end
  end

  // SCOREBOARD
  int passed = 0;
  int failed = 0;
  int watchdog_limit = Watchdog;
  int last_cycles = 0;
  int stall_rate = 0;
  int group_cycles[string];
  int group_products[string];

  function automatic logic [LenW-1:0] words_of(int nbits);
    return LenW'((nbits + 63) / 64);
  endfunction

  function automatic void load_region(logic [HalfAw-1:0] base, big_t value);
    for (int i = 0; i < RegionWords; i++)
    u_spad.mem[SpadAw'(base)+SpadAw'(i)] = value[i*WordW+:WordW];
  endfunction

  function automatic void load_junk(logic [HalfAw-1:0] base);
    for (int i = 0; i < RegionWords; i++) u_spad.mem[SpadAw'(base)+SpadAw'(i)] = {$urandom, $urandom};
  endfunction

  function automatic void load_field(int slot, int offset, big_t value, int count);
    for (int i = 0; i < count; i++) begin
      u_spad.mem[VaultBase+SpadAw'(SlotWords*slot)+SpadAw'(offset+i)] = value[i*WordW+:WordW];
    end
  endfunction

  // Slot layouts of the interface note, with junk around the fields
  function automatic void load_slot(case_t c);
    int s, h;
    slot_header_t header;
    s = int'(words_of(c.bits));
    h = (s + 1) / 2;
    for (int i = 0; i < SlotWords; i++) begin
      u_spad.mem[VaultBase+SpadAw'(SlotWords*c.slot)+SpadAw'(i)] = {$urandom, $urandom};
    end
    header = '0;
    header.words = LenW'(s);
    if (c.op == OP_RSA_CRT_PRIV) begin
      header.kind  = KEY_RSA;
      header.ebits = KeyEbitsW'(c.key_ebits);
      load_field(c.slot, 1, c.n, s);
      load_field(c.slot, 1 + s, c.e, 1);
      load_field(c.slot, 2 + s, c.p, h);
      load_field(c.slot, 2 + s + h, c.q, h);
      load_field(c.slot, 2 + s + 2 * h, c.dp, h);
      load_field(c.slot, 2 + s + 3 * h, c.dq, h);
      load_field(c.slot, 2 + s + 4 * h, c.qinv, h);
    end else begin
      header.kind  = KEY_EXP;
      header.prime = c.flags[FlagBlind];
      load_field(c.slot, 1, c.n, s);
      load_field(c.slot, 1 + s, c.b, s);
    end
    load_field(c.slot, 0, big_t'(header), 1);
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

  // Every unit buffer must read as zero after a secret job, an abort and a
  // reset.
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

  // The sequencer's own word registers are zeroed with the unit clear.
  function automatic logic sequencer_wiped();
    for (int i = 0; i < 4; i++) if (u_dut.u_mover.fifo_q[i] != '0) return 1'b0;
    return (u_dut.u_ladder.current_q == '0) && (u_dut.u_ladder.next_q == '0) &&
        (u_dut.u_recoder.current_q == '0) && (u_dut.u_recoder.next_q == '0) &&
        (u_dut.step_q == '0);
  endfunction

  // No word of a secret key field may appear in the working half.
  function automatic logic key_word_in_work(case_t c);
    int s, h;
    logic [WordW-1:0] secret[$];
    s = int'(words_of(c.bits));
    h = (s + 1) / 2;
    if (c.op == OP_RSA_CRT_PRIV) begin
      for (int i = 0; i < h; i++) begin
        secret.push_back(c.p[i*WordW+:WordW]);
        secret.push_back(c.q[i*WordW+:WordW]);
        secret.push_back(c.dp[i*WordW+:WordW]);
        secret.push_back(c.dq[i*WordW+:WordW]);
        secret.push_back(c.qinv[i*WordW+:WordW]);
      end
    end else begin
      for (int i = 0; i < s; i++) secret.push_back(c.b[i*WordW+:WordW]);
    end
    for (int w = 0; w < 2 ** HalfAw; w++) begin
      foreach (secret[k]) begin
        if (secret[k] != '0 && secret[k] != 64'd1 && u_spad.mem[w] == secret[k]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // BLINDED EXPONENTS
  // Every exponent blinding factor is the TRNG word with bits 63 and 0 set,
  // so even a zero word changes the low word of the blinded exponent.
  function automatic string blinded_error(string name, logic [HalfAw-1:0] base, int size,
                                          big_t exponent, big_t modulus,
                                          logic [WordW-1:0] word);
    wide_t mask, factor, expected, found;
    logic [WordW-1:0] random;
    random = word;
    random[WordW-1] = 1'b1;
    random[0] = 1'b1;
    mask = (wide_t'(1) << (WordW * size)) - 1'b1;
    factor = wide_t'(random);
    expected = (wide_t'(exponent) & mask) + factor * ((wide_t'(modulus) & mask) - 1'b1);
    found = '0;
    for (int i = size; i >= 0; i--)
    found = (found << WordW) | wide_t'(u_spad.mem[SpadAw'(base)+SpadAw'(i)]);
    if (found == expected) return "";
    return $sformatf("%s %0h in the working half, expected %0h", name, found, expected);
  endfunction

  function automatic string blinding_error(case_t c);
    int s, h;
    string reason;
    s = int'(words_of(c.bits));
    h = (s + 1) / 2;
    if (c.op == OP_MODEXP_SEC) begin
      return blinded_error("x'", u_dut.u_rom.WorkExp, s, c.b, c.n, c.trng[0+:WordW]);
    end
    reason = blinded_error("dp'", u_dut.u_rom.WorkDP, h, c.dp, c.p, c.trng[(s-1)*WordW+:WordW]);
    if (reason != "") return reason;
    return blinded_error("dq'", u_dut.u_rom.WorkDQ, h, c.dq, c.q, c.trng[s*WordW+:WordW]);
  endfunction

  // Derived values of special inputs can repeat key words (m = n - 1 gives
  // m_q = q - 1), so the working-half scan runs on random messages only.
  function automatic logic is_random(string name);
    for (int i = 0; i + 6 <= name.len(); i++) if (name.substr(i, i + 5) == "random") return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic slot_job(case_t c);
    return (c.op == OP_RSA_CRT_PRIV) || (c.op == OP_MODEXP_SEC && c.flags[FlagSlotExp]);
  endfunction

  function automatic logic secret_job(case_t c);
    return (c.op == OP_RSA_CRT_PRIV) || (c.op == OP_MODEXP_SEC);
  endfunction

  task automatic reset_and_wait(output string reason);
    int cycles;
    reason = "";
    rst_n  = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (spad.req || pair_buf.req || addinv_buf.req || pair.step_valid || addinv.cmd_valid ||
          pair.clear || trng_ready || job.done) begin
        reason = "request or done while in reset";
      end
    end
    rst_n  = 1'b1;
    cycles = 0;
    while (!job.idle && cycles < ClearLimit) begin
      @(negedge clk);
      cycles++;
      if (job.done) reason = "done pulse after reset";
    end
    if (!job.idle) reason = "not idle after reset";
    else if (!units_cleared()) reason = "unit buffers not cleared after reset";
  endtask

  task automatic run_case(case_t c, int abort_at, int reset_at);
    int s;
    int cycles;
    int errors_before;
    int reads_before;
    string reason;
    status_e status;
    logic [CountW-1:0] products0, products1;
    big_t result, mask;

    s = int'(words_of(c.bits));
    errors_before = model_errors();
    load_region(WorkA, c.a);
    if (slot_job(c)) begin
      load_junk(WorkN);
      load_junk(WorkB);
      load_slot(c);
    end else begin
      load_region(WorkB, c.b);
      load_region(WorkN, c.n);
    end
    for (int i = 0; i < RegionWords; i++)
      u_spad.mem[SpadAw'(WorkOut)+SpadAw'(i)] = OutPattern | WordW'(i);
    // the host sweeps the rest of the working half after a secret job
    for (int i = int'(WorkScratch); i < 2 ** HalfAw; i++) u_spad.mem[i] = '0;
    reads_before = u_spad.vault_reads;

    // start
    while (!job.idle) @(negedge clk);
    trng_pool = c.trng;
    trng_total = c.trng_words;
    trng_gap = c.trng_gap;
    trng_stop = c.trng_stop;
    trng_index = 0;
    trng_wait = 0;
    late_ready = 0;
    job.params = '{
        opcode: opcode_e'(c.op),
        flags: c.flags,
        slot: SlotW'(c.slot),
        bits: BitsW'(c.bits),
        words: LenW'(s),
        ebits: BitsW'(c.ebits),
        ewords: words_of(c.ebits),
        key_ebits: KeyEbitsW'(c.key_ebits)
    };
    job.trng_timeout = CountW'(c.timeout);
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

    // A reset drops the job without done. The unit clear runs before idle
    // rises, and the next case starts in the first idle cycle.
    if (reset_at != 0) begin
      if (job.done) reason = "done before the reset";
      job.abort = 1'b0;
      begin
        string reset_reason;
        reset_and_wait(reset_reason);
        if (reason == "") reason = reset_reason;
      end
      if (reason == "") begin
        passed++;
        $display("PASS %-32s s=%0d reset at cycle %0d", c.name, s, cycles);
      end else begin
        failed++;
        $display("FAIL %-32s s=%0d reset at cycle %0d: %s", c.name, s, cycles, reason);
      end
      return;
    end
    status = job.status;
    products0 = job.products0;
    products1 = job.products1;
    job.abort = 1'b0;
    @(negedge clk);

    // check
    mask = (big_t'(1) << (WordW * s)) - 1'b1;
    result = read_out(s);
    if (reason != "") begin
    end else if (int'(status) != c.status && abort_at == 0) begin
      reason = $sformatf("status %02h, expected %02h", status, c.status);
    end else if (abort_at != 0 && status != ST_ABORTED) begin
      reason = $sformatf("status %02h after an abort", status);
    end else if (late_ready != 0) begin
      reason = $sformatf("trng_ready high in %0d cycles after the entropy timeout", late_ready);
    end else if (status == ST_ENTROPY_TIMEOUT && trng_total != 0 && trng_index == trng_total) begin
      reason = "ENTROPY_TIMEOUT after the last TRNG word was taken";
    end else if (status == ST_OK && result != (c.result & mask)) begin
      reason = $sformatf("result %0h, expected %0h", result, c.result & mask);
    end else if (status != ST_OK && status != ST_ABORTED && !out_untouched()) begin
      reason = "WorkOut written on a failed job";
    end else if (abort_at == 0 && c.products0 >= 0 && products0 != CountW'(c.products0)) begin
      reason = $sformatf("mont0 products %0d, expected %0d", products0, c.products0);
    end else if (abort_at == 0 && c.products1 >= 0 && products1 != CountW'(c.products1)) begin
      reason = $sformatf("mont1 products %0d, expected %0d", products1, c.products1);
    end else if (model_errors() != errors_before) begin
      reason = "unit model reported a contract error";
    end else if ((status == ST_ABORTED || secret_job(c)) && !units_cleared()) begin
      reason = "unit buffers not cleared";
    end else if ((status == ST_ABORTED || secret_job(c)) && !sequencer_wiped()) begin
      reason = "sequencer word registers not cleared";
    end else if (!slot_job(c) && u_spad.vault_reads != reads_before) begin
      reason = "key vault read by a job without a slot";
    end else if (u_spad.vault_writes != 0) begin
      reason = "key vault written";
    end else if (slot_job(c) && is_random(c.name) && key_word_in_work(c)) begin
      reason = "key word found in the working half";
    end else if (status == ST_OK && slot_job(c) && c.flags[FlagBlind] &&
                 blinding_error(c) != "") begin
      reason = blinding_error(c);
    end else if (abort_at == 0 && c.group != "-" && stall_rate == 0) begin
      if (!group_cycles.exists(c.group)) begin
        group_cycles[c.group]   = cycles;
        group_products[c.group] = int'(products0) * 65536 + int'(products1);
      end else if (group_cycles[c.group] != cycles) begin
        reason = $sformatf("cycles %0d differ from %0d in group %s", cycles,
                           group_cycles[c.group], c.group);
      end else if (group_products[c.group] != int'(products0) * 65536 + int'(products1)) begin
        reason = $sformatf("product counts differ in group %s", c.group);
      end
    end

    if (reason == "") begin
      passed++;
      $display("PASS %-32s s=%0d cycles=%0d mont0=%0d mont1=%0d", c.name, s, cycles, products0,
               products1);
    end else begin
      failed++;
      $display("FAIL %-32s s=%0d cycles=%0d: %s", c.name, s, cycles, reason);
    end
    last_cycles = cycles;
    repeat (3) @(negedge clk);
  endtask

  // ABORT SWEEP
  // The case is aborted in every stride-th cycle of its clean run and in
  // every one of its last TailCycles, which hold the final unit clear. Each
  // abort is followed by the same case run cleanly. The sweep stops at its
  // first failure, because a hung sequencer never goes idle.
  localparam int unsigned TailCycles = 160;

  task automatic abort_sweep(case_t c, int stride);
    int length;
    int failed_before;
    case_t aborted;

    run_case(c, 0, 0);
    length = last_cycles;
    watchdog_limit = 20 * length + 1000;
    for (int cycle = 1; cycle < length && failed == 0; cycle++) begin
      if (cycle % stride != 0 && cycle < length - int'(TailCycles)) continue;
      failed_before = failed;
      aborted = c;
      aborted.name = $sformatf("%s_abort%0d", c.name, cycle);
      run_case(aborted, cycle, 0);
      if (failed != failed_before) break;
      run_case(c, 0, 0);
      if (last_cycles < length) length = last_cycles;
    end
    watchdog_limit = Watchdog;
  endtask

  // CASES
  initial begin
    string path;
    string line;
    int fd;
    int fields;
    int stride;
    case_t c;
    string sweep_name;
    logic  sweep;
    string reason;

    trng_total = 0;
    trng_index = 0;
    trng_wait = 0;
    trng_gap = 0;
    trng_stop = -1;
    sweep = $value$plusargs("abort_sweep=%s", sweep_name);
    if (!$value$plusargs("abort_stride=%d", stride)) stride = 1;
    // Cycle counts repeat only when the models withhold nothing.
    if (!$value$plusargs("stall=%d", stall_rate)) stall_rate = 20;
    rst_n            = 1'b0;
    job.params       = '0;
    job.trng_timeout = '0;
    job.start        = 1'b0;
    job.abort        = 1'b0;
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "no +cases= file given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    // The first reset must clear the random contents of every unit buffer.
    repeat (2) @(negedge clk);
    reset_and_wait(reason);
    if (reason != "") $fatal(1, "expseq_tb: first reset: %s", reason);
    repeat (2) @(negedge clk);

    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      fields = $sscanf(
          line,
          "%s %h %d %d %h %d %d %h %h %h %h %h %h %h %h %h %h %d %d %d %d %h %h %d %d %d %d %s",
          c.name,
          c.op,
          c.bits,
          c.ebits,
          c.flags,
          c.slot,
          c.key_ebits,
          c.n,
          c.a,
          c.b,
          c.e,
          c.p,
          c.q,
          c.dp,
          c.dq,
          c.qinv,
          c.trng,
          c.trng_words,
          c.trng_gap,
          c.trng_stop,
          c.timeout,
          c.status,
          c.result,
          c.products0,
          c.products1,
          c.abort_at,
          c.reset_at,
          c.group
      );
      if (fields != 28) $fatal(1, "unparsed case line (%0d fields): %s", fields, line);
      if (sweep) begin
        if (c.name == sweep_name) abort_sweep(c, stride);
        continue;
      end
      run_case(c, c.abort_at, c.reset_at);
    end
    $fclose(fd);

    $display("expseq cases: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "expseq unit test failed");
    $finish;
  end

  // IDLE WATCHDOG
  // The waits for idle have no cycle limit of their own, so a sequencer that
  // never returns to idle after a failed case is stopped here.
  // The count has no initial value and is not checked in reset, because the
  // first clock edge falls in reset and clears it.
  int unsigned busy_cycles;

  always @(posedge clk) begin
    if (!rst_n || job.idle) busy_cycles <= 0;
    else busy_cycles <= busy_cycles + 1;
    if (rst_n && busy_cycles > 2 * Watchdog) $fatal(1, "expseq_tb: not idle for %0d cycles", busy_cycles);
  end

endmodule
