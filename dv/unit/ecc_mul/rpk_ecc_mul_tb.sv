// Unit testbench of the field register file and the two field multipliers.
module rpk_ecc_mul_tb;
  import rpk_pkg::*;
  import rpk_ecc_pkg::*;

  localparam longint unsigned Watchdog = 64'd2_000_000;
  localparam int unsigned Timeout = 5_000;
  localparam int unsigned NumWords = NumRegs * RegWords;
  localparam int unsigned Chains = 8;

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
  rpk_ecc_mul_if mul ();
  rpk_ecc_rf_if rf ();
  rpk_spad_if #(.Aw(HalfAw)) dma ();
  rpk_ecc_rf_port_if mont0_port ();
  rpk_ecc_rf_port_if mont1_port ();
  rpk_ecc_rf_port_if alu_port ();
  logic [1:0] mont_clk;

  rpk_ecc_rf u_rf (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctl       (rf),
      .dma_port  (dma),
      .mont0_port(mont0_port),
      .mont1_port(mont1_port),
      .alu_port  (alu_port)
  );

  // Register-file words in address order, gathered from the banks.
  logic [WordW-1:0] rf_words[NumWords];

  for (genvar b = 0; b < RfBanks; b++) begin : g_rf_bank
    for (genvar i = 0; i < NumWords / RfBanks; i++) begin : g_word
      assign rf_words[b*(NumWords/RfBanks)+i] = u_rf.g_bank[b].u_bank.word_q[i];
    end
  end

  rpk_ecc_mul u_mul (
      .clk       (clk),
      .mont_clk  (mont_clk),
      .rst_n     (rst_n),
      .ctl       (mul),
      .mont0_port(mont0_port),
      .mont1_port(mont1_port)
  );

  // CLOCK GATES
  // Each instance runs on the enable that power control gives it, plus four
  // cycles, and the gates are open in reset.
  localparam int unsigned GateHold = 4;

  logic [1:0] gate_want, gate_en;
  int unsigned gate_hold[2];
  longint unsigned gated_cycles[2];

  always_comb begin
    for (int u = 0; u < 2; u++) begin
      gate_want[u] = mul.busy[u] || mul.valid[u] || mul.clearing || mul.abort;
      gate_en[u]   = !rst_n || gate_want[u] || gate_hold[u] != 0;
    end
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

  // BOOKKEEPING
  typedef struct {
    int unsigned     unit;
    int unsigned     op;
    int unsigned     dst;
    int unsigned     a;
    int unsigned     b;
    int unsigned     chain;
    logic            reads_done;
    longint unsigned accepted;
  } command_t;

  command_t commands[$];
  int last_on_unit[2];
  int unsigned errors = 0;
  int unsigned checked_words = 0;
  int unsigned products = 0;
  int unsigned done_seen[2];
  int unsigned done_expected[2];
  string case_name;
  int unsigned case_words;

  always_ff @(posedge clk) begin
    for (int u = 0; u < 2; u++) begin
      if (!rst_n) done_seen[u] <= 0;
      else done_seen[u] <= done_seen[u] + int'(mul.done[u]);
    end
  end

  // LATENCIES
  // Cycles from acceptance to ready again and to the done pulse, per
  // command kind and s, for the timing rules of the unit note.
  longint unsigned pending_accept[2][$];
  longint unsigned ready_from[2];
  logic [1:0] ready_due;
  int unsigned ready_op[2];
  int unsigned pending_op[2][$];
  int unsigned latency_min[string], latency_max[string];

  function automatic string op_name(input int unsigned op);
    string name;
    name = op == 0 ? "MUL_MONT" : "MUL_PLAIN";
    return name;
  endfunction

  function automatic void note_latency(input string key, input longint unsigned value);
    if (!latency_min.exists(key)) begin
      latency_min[key] = int'(value);
      latency_max[key] = int'(value);
    end else begin
      if (int'(value) < latency_min[key]) latency_min[key] = int'(value);
      if (int'(value) > latency_max[key]) latency_max[key] = int'(value);
    end
  endfunction

  always @(negedge clk) begin
    #2;
    for (int u = 0; u < 2; u++) begin
      if (rst_n && mul.ready[u] && ready_due[u] && ready_from[u] < cycle) begin
        note_latency($sformatf("%s s=%0d accept_to_ready", op_name(ready_op[u]), case_words),
                     cycle - ready_from[u]);
        ready_due[u] = 1'b0;
      end
      if (rst_n && mul.done[u] && pending_accept[u].size() != 0) begin
        note_latency($sformatf("%s s=%0d accept_to_done", op_name(pending_op[u][0]), case_words),
                     cycle - pending_accept[u][0]);
        void'(pending_accept[u].pop_front());
        void'(pending_op[u].pop_front());
      end
    end
  end

  task automatic fail(input string text);
    errors++;
    $display("ERROR cycle %0d case %s: %s", cycle, case_name, text);
  endtask

  // Every action starts at a falling edge, which also ends the last pulse.
  task automatic next_cycle();
    @(negedge clk);
    mul.valid = '0;
    mul.abort = 1'b0;
    mul.clear = 1'b0;
    rf.clear = 1'b0;
    dma.req = 1'b0;
    alu_port.rd_en = 1'b0;
    alu_port.wr_en = 1'b0;
  endtask

  // From the cycle ready is high again after a command, its sources are free
  // and its destination may be streamed.
  task automatic note_ready();
    for (int u = 0; u < 2; u++) begin
      if (last_on_unit[u] >= 0 && mul.ready[u] && commands[last_on_unit[u]].accepted < cycle)
        commands[last_on_unit[u]].reads_done = 1'b1;
    end
  endtask

  function automatic logic may_issue(input command_t next);
    foreach (commands[k]) begin
      if (!commands[k].reads_done) begin
        if (commands[k].dst == next.a || commands[k].dst == next.b) return 1'b0;
        if (commands[k].dst == next.dst) return 1'b0;
        if (commands[k].a == next.dst || commands[k].b == next.dst) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drop_commands();
    foreach (commands[k]) commands[k].reads_done = 1'b1;
    done_expected = done_seen;
    for (int u = 0; u < 2; u++) begin
      pending_accept[u].delete();
      pending_op[u].delete();
    end
    ready_due = '0;
  endtask

  // COMMANDS
  task automatic issue(input command_t next);
    int unsigned waited = 0;
    forever begin
      next_cycle();
      #1;
      note_ready();
      if (mul.ready[next.unit] && may_issue(next)) break;
      if (++waited > Timeout) begin
        fail("command never issued");
        return;
      end
    end
    mul.cmd[next.unit] = '{
        op: ecc_mul_op_e'(next.op),
        dst: RegW'(next.dst),
        a: RegW'(next.a),
        b: RegW'(next.b)
    };
    mul.valid[next.unit] = 1'b1;
    next.accepted = cycle;
    next.reads_done = 1'b0;
    if (last_on_unit[next.unit] >= 0) commands[last_on_unit[next.unit]].reads_done = 1'b1;
    commands.push_back(next);
    last_on_unit[next.unit] = commands.size() - 1;
    done_expected[next.unit]++;
    products++;
    pending_accept[next.unit].push_back(cycle);
    pending_op[next.unit].push_back(next.op);
    ready_from[next.unit] = cycle;
    ready_due[next.unit]  = 1'b1;
    ready_op[next.unit]   = next.op;
  endtask

  task automatic wait_idle();
    int unsigned waited = 0;
    next_cycle();
    next_cycle();
    while (mul.busy != '0 || mul.clearing || rf.clearing) begin
      if (++waited > Timeout) begin
        fail("multipliers never went idle");
        return;
      end
      next_cycle();
    end
    next_cycle();
    #1;
    note_ready();
    for (int u = 0; u < 2; u++) begin
      if (done_seen[u] != done_expected[u])
        fail($sformatf(
             "mont%0d gave %0d done pulses, expected %0d", u, done_seen[u], done_expected[u]));
    end
  endtask

  task automatic measure(input int unsigned chain, input int unsigned target, input string label);
    longint unsigned previous, interval;
    int unsigned count = 0;
    logic equal = 1'b1;
    longint unsigned first = 0;
    foreach (commands[k]) begin
      if (commands[k].chain == chain) begin
        if (count == 1) first = commands[k].accepted - previous;
        if (count >= 1) begin
          interval = commands[k].accepted - previous;
          if (interval != first) equal = 1'b0;
        end
        previous = commands[k].accepted;
        count++;
      end
    end
    if (count < 2) fail($sformatf("chain %0d has %0d products", chain, count));
    else if (!equal) fail($sformatf("%s: unequal product times", label));
    else if (first > longint'(target))
      fail($sformatf("%s: %0d cycles per product, target %0d", label, first, target));
    $display("PRODUCT_CYCLES %s s=%0d %s measured=%0d target=%0d (12s + 11) products=%0d",
             case_name, case_words, label, first, target, count);
  endtask

  // REGISTER ACCESS THROUGH THE ALU PORT
  task automatic load_register(input int unsigned register, input logic [WordW-1:0] words[8]);
    for (int w = 0; w < int'(RegWords); w++) begin
      next_cycle();
      alu_port.wr_en   = 1'b1;
      alu_port.wr_reg  = RegW'(register);
      alu_port.wr_word = RegWordW'(w);
      alu_port.wr_data = words[w];
    end
  endtask

  task automatic check_register(input int unsigned register, input logic [WordW-1:0] words[8]);
    for (int w = 0; w < int'(RegWords); w++) begin
      next_cycle();
      alu_port.rd_en    = 1'b1;
      alu_port.rd_reg_a = RegW'(register);
      alu_port.rd_reg_b = RegW'((register + 1) % NumRegs);
      alu_port.rd_word  = RegWordW'(w);
      next_cycle();
      checked_words++;
      if (alu_port.rd_data_a !== words[w])
        fail($sformatf(
             "register %0d word %0d: got %h expected %h", register, w, alu_port.rd_data_a, words[w]
             ));
    end
  endtask

  // DMA WINDOW
  task automatic dma_write(input logic [HalfAw-1:0] address, input logic [WordW-1:0] data);
    next_cycle();
    dma.req   = 1'b1;
    dma.we    = 1'b1;
    dma.addr  = address;
    dma.wdata = data;
    #1;
    if (!dma.gnt) fail("DMA write not granted");
  endtask

  task automatic dma_read(input logic [HalfAw-1:0] address, input logic [WordW-1:0] expected);
    next_cycle();
    dma.req  = 1'b1;
    dma.we   = 1'b0;
    dma.addr = address;
    #1;
    if (!dma.gnt) fail("DMA read not granted");
    repeat (PortReadLat) next_cycle();
    #1;
    checked_words++;
    if (!dma.rvalid) fail("DMA read gave no data");
    else if (dma.rdata !== expected)
      fail($sformatf("DMA read of %h: got %h expected %h", address, dma.rdata, expected));
  endtask

  // CLEAR AND ABORT
  // Every word that can hold an operand or a result, read by hierarchical
  // name: the register file with its read registers, and T and T-N of both
  // instances with theirs.
  task automatic check_cleared();
    int unsigned dirty = 0, total = 0;
    for (int w = 0; w < int'(NumWords); w++) begin
      total++;
      if (rf_words[w] !== '0) dirty++;
    end
    for (int p = 0; p < 3; p++) begin
      total += 2;
      if (u_rf.rd_data_a_q[p] !== '0 || u_rf.rd_data_b_q[p] !== '0) dirty++;
    end
    total++;
    if (u_rf.dma_rdata_q !== '0) dirty++;
    for (int w = 0; w < int'(MaxWords); w++) begin
      total += 4;
      if (u_mul.g_unit[0].u_mont.u_t.mem[w] !== '0) dirty++;
      if (u_mul.g_unit[0].u_mont.u_tn.mem[w] !== '0) dirty++;
      if (u_mul.g_unit[1].u_mont.u_t.mem[w] !== '0) dirty++;
      if (u_mul.g_unit[1].u_mont.u_tn.mem[w] !== '0) dirty++;
    end
    total += 4;
    if (u_mul.g_unit[0].u_mont.u_t.rdata !== '0 || u_mul.g_unit[0].u_mont.u_tn.rdata !== '0 ||
        u_mul.g_unit[1].u_mont.u_t.rdata !== '0 || u_mul.g_unit[1].u_mont.u_tn.rdata !== '0)
      dirty++;
    if (dirty != 0) fail($sformatf("%0d of %0d words not zero after the clear", dirty, total));
    else $display("clear %s: %0d words zero", case_name, total);
  endtask

  task automatic clear_all(input int delay);
    int unsigned length = 0, waited = 0;
    if (delay < 0) wait_idle();
    else repeat (delay) next_cycle();
    next_cycle();
    mul.clear = 1'b1;
    rf.clear  = 1'b1;
    forever begin
      next_cycle();
      #1;
      if (!mul.clearing) break;
      if (mul.ready != '0) fail("multiplier ready during the clear");
      length++;
      if (++waited > Timeout) begin
        fail("clear never ended");
        break;
      end
    end
    if (length != MaxWords) fail($sformatf("clearing high for %0d cycles", length));
    check_cleared();
    drop_commands();
  endtask

  // SCRIPT RUNNER
  task automatic run_script(input string path);
    int fd, code;
    string command, rest;
    int unsigned value, count, target;
    int delay;
    logic [WordW-1:0] words[8];
    logic [WordW-1:0] word;
    command_t next;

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
        continue;
      end
      if (command == "case") begin
        code = $fscanf(fd, "%s %d %d", case_name, value, case_words);
        if (code != 3) fail("bad case line");
        wait_idle();
        mul.curve = curve_e'(value);
        mul.words = LenW'(case_words);
        rf.words  = LenW'(case_words);
        commands.delete();
        last_on_unit = '{-1, -1};
      end else if (command == "load") begin
        code = $fscanf(fd, "%d", value);
        for (int w = 0; w < int'(RegWords); w++) code = $fscanf(fd, "%h", words[w]);
        load_register(value, words);
      end else if (command == "check") begin
        code = $fscanf(fd, "%d", value);
        for (int w = 0; w < int'(RegWords); w++) code = $fscanf(fd, "%h", words[w]);
        check_register(value, words);
      end else if (command == "mul") begin
        code = $fscanf(fd, "%d %d %d %d %d %d", next.unit, next.op, next.dst, next.a, next.b,
                       next.chain);
        if (code != 6) fail("bad mul line");
        issue(next);
      end else if (command == "wait") begin
        wait_idle();
      end else if (command == "measure") begin
        code = $fscanf(fd, "%d %d %s", value, target, rest);
        measure(value, target, rest);
      end else if (command == "abort") begin
        code = $fscanf(fd, "%d", delay);
        repeat (delay) next_cycle();
        next_cycle();
        mul.abort = 1'b1;
        #1;
        if (mul.ready != '0) fail("multiplier ready during an abort");
        next_cycle();
        drop_commands();
      end else if (command == "clear") begin
        code = $fscanf(fd, "%d", delay);
        clear_all(delay);
      end else if (command == "dmaw") begin
        code = $fscanf(fd, "%h %h", count, word);
        dma_write(HalfAw'(count), word);
      end else if (command == "dmar") begin
        code = $fscanf(fd, "%h %h", count, word);
        dma_read(HalfAw'(count), word);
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
    done_expected = '{0, 0};
    ready_due = '0;
    last_on_unit = '{-1, -1};
    mul.curve = CURVE_P256;
    mul.words = LenW'(4);
    mul.cmd = '0;
    mul.valid = '0;
    mul.abort = 1'b0;
    mul.clear = 1'b0;
    rf.words = LenW'(4);
    rf.clear = 1'b0;
    dma.req = 1'b0;
    dma.we = 1'b0;
    dma.addr = '0;
    dma.wdata = '0;
    alu_port.rd_en = 1'b0;
    alu_port.rd_reg_a = '0;
    alu_port.rd_reg_b = '0;
    alu_port.rd_word = '0;
    alu_port.wr_en = 1'b0;
    alu_port.wr_reg = '0;
    alu_port.wr_word = '0;
    alu_port.wr_data = '0;
    if (!$value$plusargs("cases=%s", cases)) cases = "dv/tests/cases";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // the reset clear, as the sequencer runs it
    clear_all(-1);
    run_script({cases, "/ecc_mul_directed.txt"});
    run_script({cases, "/ecc_mul_random.txt"});
    run_script({cases, "/ecc_mul_control.txt"});
    wait_idle();
    $display("gated cycles: mont0 %0d, mont1 %0d of %0d", gated_cycles[0], gated_cycles[1], cycle);
    if (gated_cycles[0] == 0 || gated_cycles[1] == 0) fail("a clock gate never closed");
    foreach (latency_min[key])
    $display("LATENCY %s min=%0d max=%0d", key, latency_min[key], latency_max[key]);
    if (products == 0 || checked_words == 0) fail("nothing was run");
    if (errors == 0)
      $display("PASS rpk_ecc_mul_tb, %0d products, %0d words checked", products, checked_words);
    else begin
      $display("FAIL rpk_ecc_mul_tb, %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
