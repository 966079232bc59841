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

  rpk_mont_pair u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctl     (ctl),
      .buf_port(mover)
  );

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

  // SCRIPT RUNNER
  task automatic run_script(input string path);
    int fd, code;
    string command, rest;
    int unsigned sel, count, value, delay;
    logic [WordW-1:0] word;
    logic [WordW-1:0] words[$];
    pair_step_t step;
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
        step = '0;
        step.len_a = LenW'(field[0]);
        step.len_b = LenW'(field[1]);
        step.p_region = 2'(field[2]);
        step.q_region = 2'(field[3]);
        step.mont0 = '{
            en: field[4][0],
            plain: field[5][0],
            bsrc: bsrc_e'(field[6]),
            dst: 3'(field[7])
        };
        step.mont1 = '{
            en: field[8][0],
            plain: field[9][0],
            bsrc: bsrc_e'(field[10]),
            dst: 3'(field[11])
        };
        issue_step(step);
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
    wait_idle();
    if (errors == 0) $display("PASS rpk_mont_pair_tb, %0d steps", steps_accepted);
    else begin
      $display("FAIL rpk_mont_pair_tb, %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
