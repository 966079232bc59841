// Unit testbench of the Montgomery pair, driven by the scripts in dv/tests/cases.
module rpk_mont_pair_tb;
  import rpk_pkg::*;

  localparam int unsigned MaxSteps = 4096;
  localparam longint unsigned Watchdog = 64'd3_000_000;
  localparam int unsigned StepTimeout = 20_000;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  always #5 clk = !clk;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // DUT
  rpk_pair_if ctl ();
  rpk_buf_if mover ();
  logic [1:0] mont_clk;

  rpk_mont_pair u_dut (
      .clk     (clk),
      .mont_clk(mont_clk),
      .rst_n   (rst_n),
      .ctl     (ctl),
      .buf_port(mover)
  );

  // CLOCK GATES
  // Each instance gets the enable that power control gives it, so any edge
  // the pair needs outside it shows up as a wrong word or a checker error.
  // The gates are also open in reset, as every gate of the block is.
  localparam int unsigned GateHold = 4;

  logic [1:0] gate_want, gate_en;
  int unsigned gate_hold[2];
  longint unsigned gated_cycles[2];

  always_comb begin
    gate_want[0] = ctl.busy[0] || (ctl.step_valid && ctl.step.mont0.en) || ctl.clearing ||
        ctl.abort;
    gate_want[1] = ctl.busy[1] || (ctl.step_valid && ctl.step.mont1.en) || ctl.clearing ||
        ctl.abort;
    for (int u = 0; u < 2; u++) gate_en[u] = !rst_n || gate_want[u] || gate_hold[u] != 0;
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < 2; u++) begin
      if (!rst_n) gate_hold[u] <= 0;
      else if (gate_want[u]) gate_hold[u] <= GateHold;
      else if (gate_hold[u] != 0) gate_hold[u] <= gate_hold[u] - 1;
      if (!rst_n) gated_cycles[u] <= 0;
      else if (!gate_en[u]) gated_cycles[u] <= gated_cycles[u] + 1;
    end
  end

  for (genvar u = 0; u < 2; u++) begin : g_gate
    rpk_clock_gate u_gate (
        .clk    (clk),
        .en     (gate_en[u]),
        .test_en(1'b0),
        .gclk   (mont_clk[u])
    );
  end

  // STREAM SINK
  logic [WordW-1:0] stream_words[$];
  longint unsigned stall_until;

  always @(negedge clk) begin
    if (!rst_n || cycle < stall_until) begin
      ctl.stream_ready <= 1'b0;
    end else begin
      ctl.stream_ready <= ($urandom % 4) != 0;
    end
  end

  always @(negedge clk) begin
    #2;
    if (rst_n && ctl.stream_valid && ctl.stream_ready) stream_words.push_back(ctl.stream_data);
  end

  // BOOKKEEPING
  int unsigned errors = 0;
  int unsigned done_seen[2];
  int unsigned done_expected[2];

  always_ff @(posedge clk) begin
    for (int u = 0; u < 2; u++) begin
      if (!rst_n) done_seen[u] <= 0;
      else done_seen[u] <= done_seen[u] + int'(ctl.product_done[u]);
    end
  end

  longint unsigned accept_cycle[MaxSteps];
  int unsigned steps_accepted = 0;

  task automatic fail(input string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // Every command starts at a falling edge, which also ends a held step.
  task automatic next_cycle();
    @(negedge clk);
    ctl.step_valid = 1'b0;
    ctl.abort = 1'b0;
    ctl.clear = 1'b0;
    mover.req = 1'b0;
  endtask

  task automatic mover_stall();
    int unsigned gap;
    gap = ($urandom % 4 == 0) ? 1 + $urandom % 3 : 0;
    repeat (gap) next_cycle();
  endtask

  // MOVER TASKS
  task automatic mover_write(input logic [2:0] sel, input logic [WidxW-1:0] addr,
                             input logic [WordW-1:0] data);
    int unsigned waited = 0;
    mover_stall();
    next_cycle();
    mover.req   = 1'b1;
    mover.we    = 1'b1;
    mover.sel   = sel;
    mover.addr  = addr;
    mover.wdata = data;
    #1;
    while (!mover.gnt) begin
      if (++waited > StepTimeout) begin
        fail("mover write never granted");
        return;
      end
      @(negedge clk);
      #1;
    end
  endtask

  task automatic mover_check(input logic [2:0] sel, input logic [WordW-1:0] expected[$]);
    int unsigned issued = 0, returned = 0, waited = 0;
    while (returned < expected.size()) begin
      if (issued < expected.size() && $urandom % 4 != 0) begin
        next_cycle();
        mover.req  = 1'b1;
        mover.we   = 1'b0;
        mover.sel  = sel;
        mover.addr = WidxW'(issued);
      end else begin
        next_cycle();
      end
      #1;
      if (mover.gnt) issued++;
      if (mover.rvalid) begin
        if (mover.rdata !== expected[returned])
          fail(
              $sformatf(
              "sel %0d word %0d: got %h expected %h", sel, returned, mover.rdata, expected[returned]
              ));
        returned++;
      end
      if (++waited > StepTimeout) begin
        fail("mover read timed out");
        return;
      end
    end
  endtask

  // CONTROL TASKS
  task automatic issue_step(input pair_step_t step);
    int unsigned waited = 0;
    next_cycle();
    ctl.step = step;
    ctl.step_valid = 1'b1;
    #1;
    while (!ctl.step_ready) begin
      if (++waited > StepTimeout) begin
        fail("step never accepted");
        return;
      end
      @(negedge clk);
      #1;
    end
    if (steps_accepted < MaxSteps) accept_cycle[steps_accepted] = cycle;
    steps_accepted++;
    done_expected[0] += int'(step.mont0.en);
    done_expected[1] += int'(step.mont1.en);
  endtask

  task automatic wait_idle();
    int unsigned waited = 0;
    next_cycle();
    next_cycle();
    while (!ctl.idle) begin
      if (++waited > StepTimeout) begin
        fail("pair never went idle");
        return;
      end
      next_cycle();
    end
    next_cycle();
    for (int u = 0; u < 2; u++) begin
      if (done_seen[u] != done_expected[u])
        fail($sformatf(
             "mont%0d gave %0d product_done pulses, expected %0d", u, done_seen[u], done_expected[u]
             ));
    end
  endtask

  task automatic measure(input string name, input int unsigned size, input int unsigned count);
    longint unsigned first, interval;
    logic equal;
    first = accept_cycle[steps_accepted-count+1] - accept_cycle[steps_accepted-count];
    equal = 1'b1;
    for (int unsigned k = steps_accepted - count + 1; k < steps_accepted; k++) begin
      interval = accept_cycle[k] - accept_cycle[k-1];
      if (interval != first) equal = 1'b0;
    end
    if (!equal) fail($sformatf("%s chain at s = %0d has unequal product times", name, size));
    // The s^2 + 40 budget applies from s = 16, where the inner loop hides the quotient chain.
    if (size >= 16 && first > longint'(size * size + 40))
      fail($sformatf("%s chain at s = %0d takes %0d cycles, above s^2 + 40", name, size, first));
    if (name == "msd" && (size == 1 || size == 16 || size == 32 || size == 48 || size == 64))
      $display(
          "PRODUCT_CYCLES s=%0d measured=%0d target=%0d (s^2 + 40)", size, first, size * size + 40
      );
    else $display("chain %s s=%0d product cycles %0d", name, size, first);
  endtask

  // CLEAR CHECKS
  // Every word that can hold an operand or a result after a product, read
  // by hierarchical name. The unused pieces of the low-half multiplier are
  // never written and are left out.
`define RPK_UNIT_STATE(U) \
    words.push_back(u_dut.g_unit[U].u_mont.a_in_q); \
    words.push_back(u_dut.g_unit[U].u_mont.b_in_q); \
    words.push_back(u_dut.g_unit[U].u_mont.q_in_q); \
    words.push_back(u_dut.g_unit[U].u_mont.n_in_q); \
    words.push_back(u_dut.g_unit[U].u_mont.y_q); \
    words.push_back(u_dut.g_unit[U].u_mont.b_now_q); \
    words.push_back(u_dut.g_unit[U].u_mont.b_ahead_q); \
    words.push_back(u_dut.g_unit[U].u_mont.b_capture_q); \
    words.push_back(u_dut.g_unit[U].u_mont.ab0_hold_q[WordW-1:0]); \
    words.push_back(u_dut.g_unit[U].u_mont.ab0_hold_q[2*WordW-1:WordW]); \
    words.push_back(u_dut.g_unit[U].u_mont.hi_ab_q); \
    words.push_back(u_dut.g_unit[U].u_mont.hi_qn_q); \
    words.push_back(WordW'(u_dut.g_unit[U].u_mont.t_top_q)); \
    words.push_back(u_dut.g_unit[U].u_mont.main_sum_q[WordW-1:0]); \
    words.push_back(u_dut.g_unit[U].u_mont.main_carry_q[WordW-1:0]); \
    words.push_back(u_dut.g_unit[U].u_mont.open_sum_q[WordW-1:0]); \
    words.push_back(u_dut.g_unit[U].u_mont.open_carry_q[WordW-1:0]); \
    words.push_back(u_dut.g_unit[U].u_mont.main_col_q[WordW-1:0]); \
    words.push_back(u_dut.g_unit[U].u_mont.open_col_q[WordW-1:0]); \
    words.push_back(u_dut.g_unit[U].u_mont.col_y_q); \
    words.push_back(u_dut.g_unit[U].u_mont.x_q[WordW-1:0]); \
    words.push_back(WordW'(u_dut.g_unit[U].u_mont.x_q[WordW+2:WordW])); \
    words.push_back(WordW'(u_dut.g_unit[U].u_mont.k_q)); \
    words.push_back(u_dut.g_unit[U].u_mont.open_low_q); \
    words.push_back(u_dut.g_unit[U].u_mont.d_q); \
    for (int k = 0; k < 4; k++) words.push_back(u_dut.g_unit[U].u_mont.fifo_q[k]); \
    for (int k = 4; k <= 11; k++) words.push_back(u_dut.g_unit[U].u_mont.side_n_q[k]); \
    words.push_back(u_dut.g_unit[U].u_mont.u_t.rdata); \
    words.push_back(u_dut.g_unit[U].u_mont.u_tn.rdata); \
    for (int k = 0; k < 4; k++) for (int l = 0; l < 4; l++) begin \
      words.push_back(WordW'(u_dut.g_unit[U].u_mont.u_mul_ab.piece_q[k][l])); \
      words.push_back(WordW'(u_dut.g_unit[U].u_mont.u_mul_qn.piece_q[k][l])); \
      if (k + l < 4) words.push_back(WordW'(u_dut.g_unit[U].u_mont.u_mul_q.piece_q[k][l])); \
    end \
    words.push_back(u_dut.g_unit[U].u_mont.u_mul_ab.sum_q[WordW-1:0]); \
    words.push_back(u_dut.g_unit[U].u_mont.u_mul_ab.sum_q[2*WordW-1:WordW]); \
    words.push_back(u_dut.g_unit[U].u_mont.u_mul_ab.carry_q[WordW-1:0]); \
    words.push_back(u_dut.g_unit[U].u_mont.u_mul_ab.carry_q[2*WordW-1:WordW]); \
    words.push_back(u_dut.g_unit[U].u_mont.u_mul_ab.low_q[WordW-1:0]); \
    words.push_back(u_dut.g_unit[U].u_mont.u_mul_ab.sum_high_q); \
    words.push_back(u_dut.g_unit[U].u_mont.u_mul_ab.carry_high_q); \
    words.push_back(u_dut.g_unit[U].u_mont.ab_prod[WordW-1:0]); \
    words.push_back(u_dut.g_unit[U].u_mont.ab_prod[2*WordW-1:WordW]); \
    words.push_back(u_dut.g_unit[U].u_mont.u_mul_qn.sum_q[WordW-1:0]); \
    words.push_back(u_dut.g_unit[U].u_mont.u_mul_qn.sum_q[2*WordW-1:WordW]); \
    words.push_back(u_dut.g_unit[U].u_mont.u_mul_qn.carry_q[WordW-1:0]); \
    words.push_back(u_dut.g_unit[U].u_mont.u_mul_qn.carry_q[2*WordW-1:WordW]); \
    words.push_back(u_dut.g_unit[U].u_mont.u_mul_qn.low_q[WordW-1:0]); \
    words.push_back(u_dut.g_unit[U].u_mont.u_mul_qn.sum_high_q); \
    words.push_back(u_dut.g_unit[U].u_mont.u_mul_qn.carry_high_q); \
    words.push_back(u_dut.g_unit[U].u_mont.qn_prod[WordW-1:0]); \
    words.push_back(u_dut.g_unit[U].u_mont.qn_prod[2*WordW-1:WordW]); \
    words.push_back(u_dut.g_unit[U].u_mont.u_mul_q.sum_q); \
    words.push_back(u_dut.g_unit[U].u_mont.u_mul_q.carry_q); \
    for (int w = 0; w < int'(MaxWords); w++) begin \
      memory.push_back(u_dut.g_unit[U].u_mont.u_t.mem[w]); \
      memory.push_back(u_dut.g_unit[U].u_mont.u_tn.mem[w]); \
    end

`define RPK_REGION_STATE(R) \
    for (int w = 0; w < int'(MaxWords); w++) memory.push_back(u_dut.g_region[R].u_region.mem[w]); \
    words.push_back(u_dut.g_region[R].u_region.rdata); \
    words.push_back(u_dut.bypass_data_q[R]);

  task automatic check_cleared(input string where);
    logic [WordW-1:0] words[$];
    logic [WordW-1:0] memory[$];
    int unsigned dirty_words = 0, dirty_memory = 0;
    `RPK_UNIT_STATE(0)
    `RPK_UNIT_STATE(1)
    `RPK_REGION_STATE(0)
    `RPK_REGION_STATE(1)
    `RPK_REGION_STATE(2)
    `RPK_REGION_STATE(3)
    for (int w = 0; w < int'(MaxWords); w++) memory.push_back(u_dut.u_modulus.mem[w]);
    words.push_back(u_dut.u_modulus.rdata);
    words.push_back(u_dut.n0_q);
    words.push_back(u_dut.read_n0_q);
    words.push_back(u_dut.rdata_q);
    foreach (words[k]) begin
      if (words[k] !== '0) begin
        dirty_words++;
        $display("register word %0d holds %h after the clear", k, words[k]);
      end
    end
    foreach (memory[k]) if (memory[k] !== '0) dirty_memory++;
    if (dirty_words != 0 || dirty_memory != 0)
      fail($sformatf("%s: %0d register words and %0d array words not zero after the clear (%0d and %0d checked)",
                     where, dirty_words, dirty_memory, words.size(), memory.size()));
    else
      $display("clear %s: %0d register words and %0d array words zero", where, words.size(),
               memory.size());
  endtask

  // The clear pulse comes in cycle 0, aborts in the listed cycles and a
  // second clear pulse in cycle second_at (0 for none). A step is held from
  // cycle 10 on and must wait for the clear to end. The words are checked in
  // the first cycle after the clear, before that step changes them.
  task automatic clear_under(input string where, input int unsigned second_at,
                             input int unsigned abort_at[$], input pair_step_t held);
    int unsigned length = 0, last = 0;
    logic taken = 1'b0;
    next_cycle();
    ctl.clear = 1'b1;
    foreach (abort_at[j]) if (abort_at[j] == 0) ctl.abort = 1'b1;
    for (int unsigned k = 1; k <= MaxWords + 20 && !taken; k++) begin
      next_cycle();
      foreach (abort_at[j]) if (abort_at[j] == k) ctl.abort = 1'b1;
      if (k == second_at) ctl.clear = 1'b1;
      if (k >= 10) begin
        ctl.step = held;
        ctl.step_valid = 1'b1;
      end
      #1;
      if (ctl.clearing) begin
        length++;
        last = k;
      end
      if (k == MaxWords + 1) check_cleared(where);
      if (ctl.step_valid && ctl.step_ready) begin
        if (ctl.clearing) fail("step accepted during the clear");
        taken = 1'b1;
        if (steps_accepted < MaxSteps) accept_cycle[steps_accepted] = cycle;
        steps_accepted++;
        // A product dropped by the clear gives no product_done.
        done_expected[0] = done_seen[0] + int'(held.mont0.en);
        done_expected[1] = done_seen[1] + int'(held.mont1.en);
      end
    end
    if (!taken) fail({where, ": step not taken after the clear"});
    if (length != MaxWords || last != MaxWords)
      fail($sformatf("%s: clearing high for %0d cycles up to cycle %0d", where, length, last));
  endtask

  // SCRIPT RUNNER
  function automatic pair_step_t step_of(input int unsigned field[12]);
    pair_step_t step;
    step = '0;
    step.len_a = LenW'(field[0]);
    step.len_b = LenW'(field[1]);
    step.p_region = 2'(field[2]);
    step.q_region = 2'(field[3]);
    step.mont0 = '{en: field[4][0], plain: field[5][0], bsrc: bsrc_e'(field[6]), dst: 3'(field[7])};
    step.mont1 = '{
        en: field[8][0],
        plain: field[9][0],
        bsrc: bsrc_e'(field[10]),
        dst: 3'(field[11])
    };
    return step;
  endfunction

  task automatic run_script(input string path);
    int fd, code;
    string command, rest;
    int unsigned sel, count, value, delay;
    logic [WordW-1:0] word;
    logic [WordW-1:0] words[$];
    int unsigned aborts[$];
    int unsigned field[12];

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    $display("script %s", path);
    forever begin
      code = $fscanf(fd, "%s", command);
      if (code != 1) begin
        fail("script ends without end");
        break;
      end
      if (command == "end") break;
      if (command[0] == "#") begin
        code = $fgets(rest, fd);
        $display("cycle %0d:%s", cycle, rest.substr(0, rest.len() - 2));
        continue;
      end
      if (command == "load") begin
        code = $fscanf(fd, "%d %d", sel, count);
        for (int unsigned k = 0; k < count; k++) begin
          code = $fscanf(fd, "%h", word);
          mover_write(3'(sel), WidxW'(k), word);
        end
      end else if (command == "check") begin
        code = $fscanf(fd, "%d %d", sel, count);
        words.delete();
        for (int unsigned k = 0; k < count; k++) begin
          code = $fscanf(fd, "%h", word);
          words.push_back(word);
        end
        mover_check(3'(sel), words);
      end else if (command == "stream") begin
        code = $fscanf(fd, "%d", count);
        words.delete();
        for (int unsigned k = 0; k < count; k++) begin
          code = $fscanf(fd, "%h", word);
          words.push_back(word);
        end
        wait_idle();
        if (stream_words.size() != count)
          fail($sformatf("stream gave %0d words, expected %0d", stream_words.size(), count));
        for (int unsigned k = 0; k < count && k < stream_words.size(); k++) begin
          if (stream_words[k] !== words[k])
            fail($sformatf("stream word %0d: got %h expected %h", k, stream_words[k], words[k]));
        end
        stream_words.delete();
      end else if (command == "step") begin
        for (int k = 0; k < 12; k++) code = $fscanf(fd, "%d", field[k]);
        issue_step(step_of(field));
      end else if (command == "wait") begin
        wait_idle();
      end else if (command == "abort") begin
        code = $fscanf(fd, "%d", delay);
        repeat (delay) next_cycle();
        next_cycle();
        ctl.abort = 1'b1;
        next_cycle();
        // An aborted product may or may not have finished, so the counts restart here.
        done_expected = done_seen;
      end else if (command == "reset") begin
        code = $fscanf(fd, "%d", delay);
        repeat (delay) next_cycle();
        rst_n = 1'b0;
        repeat (2) next_cycle();
        rst_n = 1'b1;
        done_expected = done_seen;
      end else if (command == "clear") begin
        wait_idle();
        ctl.clear = 1'b1;
        wait_idle();
      end else if (command == "clearunder") begin
        code = $fscanf(fd, "%d %d", value, count);
        aborts.delete();
        for (int unsigned k = 0; k < count; k++) begin
          code = $fscanf(fd, "%d", delay);
          aborts.push_back(delay);
        end
        for (int k = 0; k < 12; k++) code = $fscanf(fd, "%d", field[k]);
        clear_under($sformatf("line with %0d aborts", count), value, aborts, step_of(field));
      end else if (command == "idle") begin
        code = $fscanf(fd, "%d", delay);
        repeat (delay) next_cycle();
      end else if (command == "stall") begin
        code = $fscanf(fd, "%d", value);
        stall_until = cycle + 64'(value);
      end else if (command == "flushstream") begin
        stream_words.delete();
      end else if (command == "measure") begin
        code = $fscanf(fd, "%s %d %d", rest, sel, count);
        measure(rest, sel, count);
      end else begin
        fail({"unknown command ", command});
        break;
      end
    end
    $fclose(fd);
  endtask

  // MAIN
  initial begin
    string cases;
    process::self().srandom(1);
    stall_until = 0;
    done_expected = '{0, 0};
    ctl.step = '0;
    ctl.step_valid = 1'b0;
    ctl.abort = 1'b0;
    ctl.clear = 1'b0;
    mover.req = 1'b0;
    mover.we = 1'b0;
    mover.sel = '0;
    mover.addr = '0;
    mover.wdata = '0;
    if (!$value$plusargs("cases=%s", cases)) cases = "dv/tests/cases";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run_script({cases, "/mont_modular.txt"});
    run_script({cases, "/mont_plain.txt"});
    run_script({cases, "/mont_control.txt"});
    run_script({cases, "/mont_random.txt"});
    run_script({cases, "/mont_hazard.txt"});
    run_script({cases, "/mont_clear.txt"});
    run_script({cases, "/mont_secret_plain.txt"});
    run_script({cases, "/mont_ladder.txt"});
    wait_idle();
    $display("gated cycles since the last reset: mont0 %0d, mont1 %0d of %0d", gated_cycles[0],
             gated_cycles[1], cycle);
    if (gated_cycles[0] == 0 || gated_cycles[1] == 0) fail("a clock gate never closed");
    if (errors == 0) $display("PASS rpk_mont_pair_tb, %0d steps", steps_accepted);
    else begin
      $display("FAIL rpk_mont_pair_tb, %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
