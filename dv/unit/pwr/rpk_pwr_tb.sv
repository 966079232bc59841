// Unit testbench for power control.
module rpk_pwr_tb;
  import rpk_pkg::*;

  localparam int unsigned HoldCycles = 4;
  localparam int unsigned RandomCycles = 200_000;
  localparam longint unsigned Watchdog = 300_000;  // cycles

  typedef enum int {
    M_STOPPED,
    M_EXIT,
    M_RUN,
    M_REQUEST,
    M_DENIED
  } model_state_e;

  logic                clk;
  logic                rst_n;
  logic                test_en;
  logic                qreqn;
  logic                qacceptn;
  logic                qdeny;
  logic                qactive;
  logic [NumGates-1:0] active;
  logic [NumGates-1:0] gclk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  rpk_pwr_if pwr_bus ();

  rpk_pwr u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .test_en (test_en),
      .qreqn   (qreqn),
      .qacceptn(qacceptn),
      .qdeny   (qdeny),
      .qactive (qactive),
      .pwr     (pwr_bus.pwr),
      .active  (active),
      .gclk    (gclk)
  );

  // BOOKKEEPING
  int errors = 0;
  int checks = 0;
  longint unsigned cycle = 0;

  function automatic void fail(input string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void expect_bit(input string what, input logic got, input logic want);
    checks++;
    if (got !== want) fail($sformatf("%s is %b, expected %b", what, got, want));
  endfunction

  // GATED CLOCK EDGES AND RACE PROBE
  // Each gated domain samples a free-running count kept on clk. A gated flop
  // that saw the count after the edge instead of before it shows a race.
  logic [31:0] tick;
  int unsigned edges[NumGates] = '{default: 0};
  logic [31:0] sample[NumGates];

  always_ff @(posedge clk) tick <= tick + 1;

  for (genvar g = 0; g < int'(NumGates); g++) begin : g_probe
    logic [31:0] probe;

    always_ff @(posedge gclk[g]) probe <= tick;
    always @(posedge gclk[g]) edges[g]++;
    assign sample[g] = probe;
  end

  // REFERENCE MODEL
  // Written from the state table of the interface note, with qreqn seen
  // through two flops.
  model_state_e model_state;
  logic         model_sync1;
  logic         model_sync2;
  int unsigned  model_count [NumGates];
  int unsigned  model_edges [NumGates];
  int unsigned  last_edges  [NumGates];

  function automatic logic model_enable(input int g);
    return !rst_n || (model_state != M_STOPPED && (active[g] || model_count[g] != 0));
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $display("FAIL rpk_pwr_tb: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
    for (int g = 0; g < int'(NumGates); g++) begin
      if (model_enable(g) || test_en) model_edges[g]++;
    end
    if (!rst_n) begin
      model_state = M_STOPPED;
      model_sync1 = 0;
      model_sync2 = 0;
      for (int g = 0; g < int'(NumGates); g++) model_count[g] = 0;
    end else begin
      unique case (model_state)
        M_STOPPED: if (model_sync2) model_state = M_EXIT;
        M_EXIT: model_state = M_RUN;
        M_RUN: if (!model_sync2) model_state = M_REQUEST;
        M_REQUEST: model_state = pwr_bus.quiet ? M_STOPPED : M_DENIED;
        M_DENIED: if (model_sync2) model_state = M_RUN;
        default: model_state = M_STOPPED;
      endcase
      model_sync2 = model_sync1;
      model_sync1 = qreqn;
      for (int g = 0; g < int'(NumGates); g++) begin
        if (active[g]) model_count[g] = HoldCycles;
        else if (model_count[g] != 0) model_count[g]--;
      end
    end
  end

  // Outputs are compared in the middle of the high phase.
  always @(posedge clk) begin
    #2;
    expect_bit("qacceptn", qacceptn, rst_n && (model_state inside {M_RUN, M_REQUEST, M_DENIED}));
    expect_bit("qdeny", qdeny, rst_n && model_state == M_DENIED);
    expect_bit("hold", pwr_bus.hold, !rst_n || (model_state inside {M_STOPPED, M_EXIT, M_REQUEST}));
    expect_bit("qactive", qactive, !pwr_bus.quiet || pwr_bus.work);
    for (int g = 0; g < int'(NumGates); g++) begin
      checks++;
      if (edges[g] != model_edges[g])
        fail($sformatf("gate %0d had %0d edges, expected %0d", g, edges[g], model_edges[g]));
      if (edges[g] != last_edges[g] && sample[g] != tick - 1)
        fail($sformatf(
             "gate %0d sampled count %0d at the edge, expected %0d", g, sample[g], tick - 1));
      last_edges[g] = edges[g];
    end
  end

  // STIMULUS HELPERS
  // Inputs change on the falling edge.
  task automatic cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_block(input int count);
    rst_n = 1'b0;
    cycles(count);
    rst_n = 1'b1;
  endtask

  // Waits until qacceptn and qdeny match, or fails after limit cycles.
  task automatic wait_for(input string what, input logic acceptn, input logic deny,
                          input int limit);
    int waited = 0;
    while (!(qacceptn === acceptn && qdeny === deny) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (!(qacceptn === acceptn && qdeny === deny))
      fail($sformatf("%s: no qacceptn=%b qdeny=%b within %0d cycles", what, acceptn, deny, limit));
  endtask

  task automatic wait_hold(input string what, input logic level, input int limit);
    int waited = 0;
    while (pwr_bus.hold !== level && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (pwr_bus.hold !== level)
      fail($sformatf("%s: hold not %b within %0d cycles", what, level, limit));
  endtask

  function automatic int total_edges();
    int sum = 0;
    for (int g = 0; g < int'(NumGates); g++) sum += edges[g];
    return sum;
  endfunction

  // DIRECTED CASES
  // Each case checks its own outcome besides the model comparison.
  task automatic case_reset_and_exit();
    int start;
    qreqn  = 1'b1;
    active = '1;
    start  = total_edges();
    reset_block(5);
    checks++;
    if (total_edges() - start != 5 * int'(NumGates))
      fail($sformatf("reset gave %0d gated edges, expected %0d", total_edges() - start, 5 * NumGates
           ));
    expect_bit("qacceptn right after reset", qacceptn, 1'b0);
    expect_bit("hold right after reset", pwr_bus.hold, 1'b1);
    start = total_edges();
    cycles(2);
    checks++;
    if (total_edges() != start) fail("a gate ran in Q_STOPPED after reset");
    wait_for("exit after reset", 1'b1, 1'b0, 6);
    expect_bit("hold in Q_RUN", pwr_bus.hold, 1'b0);
    active = '0;
    cycles(HoldCycles + 2);
  endtask

  task automatic case_accept_and_exit();
    int start;
    pwr_bus.quiet = 1'b1;
    pwr_bus.work = 1'b0;
    qreqn = 1'b0;
    wait_for("accept", 1'b0, 1'b0, 6);
    expect_bit("hold in Q_STOPPED", pwr_bus.hold, 1'b1);
    expect_bit("qactive quiet in Q_STOPPED", qactive, 1'b0);

    // units asking for a clock in Q_STOPPED get none
    active = '1;
    start  = total_edges();
    cycles(20);
    checks++;
    if (total_edges() != start) fail("a gate ran in Q_STOPPED");

    // a doorbell in Q_STOPPED raises qactive
    pwr_bus.work = 1'b1;
    #1 expect_bit("qactive with work", qactive, 1'b1);
    qreqn = 1'b1;
    wait_for("exit", 1'b1, 1'b0, 6);
    cycles(2);
    checks++;
    if (total_edges() - start != 2 * int'(NumGates) + int'(NumGates))
      fail($sformatf("exit gave %0d gated edges, expected %0d", total_edges() - start, 3 * NumGates
           ));
    active = '0;
    pwr_bus.work = 1'b0;
    cycles(HoldCycles + 2);
  endtask

  task automatic case_deny();
    pwr_bus.quiet = 1'b0;
    qreqn = 1'b0;
    wait_for("deny", 1'b1, 1'b1, 6);
    expect_bit("hold in Q_DENIED", pwr_bus.hold, 1'b0);
    expect_bit("qactive when busy", qactive, 1'b1);

    // quiet again while denied changes nothing until qreqn rises
    pwr_bus.quiet = 1'b1;
    cycles(10);
    expect_bit("qdeny held", qdeny, 1'b1);
    qreqn = 1'b1;
    wait_for("deny released", 1'b1, 1'b0, 6);
  endtask

  // The answer is decided by quiet in the cycle of Q_REQUEST alone.
  task automatic case_quiet_in_request();
    pwr_bus.quiet = 1'b0;
    qreqn = 1'b0;
    wait_hold("request", 1'b1, 6);
    pwr_bus.quiet = 1'b1;
    @(negedge clk);
    expect_bit("accepted on quiet in Q_REQUEST", qacceptn, 1'b0);
    qreqn = 1'b1;
    wait_for("exit", 1'b1, 1'b0, 6);

    qreqn = 1'b0;
    wait_hold("request", 1'b1, 6);
    pwr_bus.quiet = 1'b0;
    @(negedge clk);
    expect_bit("denied on busy Q_REQUEST", qdeny, 1'b1);
    qreqn = 1'b1;
    wait_for("release", 1'b1, 1'b0, 6);
    pwr_bus.quiet = 1'b1;
  endtask

  // qreqn changes in Q_EXIT and Q_REQUEST are taken only in the states that
  // look at qreqn.
  task automatic case_request_in_every_state();
    // Q_STOPPED: qreqn low keeps it there
    pwr_bus.quiet = 1'b1;
    qreqn = 1'b0;
    wait_for("accept", 1'b0, 1'b0, 6);
    cycles(10);
    expect_bit("still stopped", qacceptn, 1'b0);

    // Q_EXIT: a qreqn drop right after the rise runs Q_RUN then Q_REQUEST
    qreqn = 1'b1;
    @(negedge clk);
    qreqn = 1'b0;
    wait_for("run after exit", 1'b1, 1'b0, 6);
    wait_for("accept after exit", 1'b0, 1'b0, 6);

    // Q_REQUEST: qreqn high in that cycle does not cancel the accept
    qreqn = 1'b1;
    wait_for("exit", 1'b1, 1'b0, 6);
    qreqn = 1'b0;
    wait_hold("request", 1'b1, 6);
    qreqn = 1'b1;
    @(negedge clk);
    expect_bit("accepted with qreqn high", qacceptn, 1'b0);
    wait_for("exit", 1'b1, 1'b0, 6);

    // Q_DENIED: qreqn staying low keeps qdeny
    pwr_bus.quiet = 1'b0;
    qreqn = 1'b0;
    wait_for("deny", 1'b1, 1'b1, 6);
    cycles(10);
    expect_bit("still denied", qdeny, 1'b1);
    qreqn = 1'b1;
    wait_for("release", 1'b1, 1'b0, 6);
    pwr_bus.quiet = 1'b1;
  endtask

  task automatic case_reset_in_stopped();
    int start;
    pwr_bus.quiet = 1'b1;
    qreqn = 1'b0;
    wait_for("accept", 1'b0, 1'b0, 6);
    active = '0;
    start  = total_edges();
    reset_block(3);
    checks++;
    if (total_edges() - start != 3 * int'(NumGates)) fail("gates closed in reset");
    expect_bit("qacceptn after reset in Q_STOPPED", qacceptn, 1'b0);
    cycles(10);
    expect_bit("stays stopped with qreqn low", qacceptn, 1'b0);
    qreqn = 1'b1;
    wait_for("exit after reset", 1'b1, 1'b0, 6);
  endtask

  // A pulse between two rising edges is never sampled. A pulse across one
  // edge is a full one-cycle request, which the block must answer.
  task automatic case_glitches();
    pwr_bus.quiet = 1'b1;
    @(posedge clk);
    #1 qreqn = 1'b0;
    #3 qreqn = 1'b1;
    cycles(6);
    expect_bit("short glitch ignored", qacceptn, 1'b1);
    expect_bit("short glitch ignored", qdeny, 1'b0);

    @(posedge clk);
    #3 qreqn = 1'b0;
    @(posedge clk);
    #3 qreqn = 1'b1;
    wait_for("glitch accepted", 1'b0, 1'b0, 6);
    wait_for("glitch exit", 1'b1, 1'b0, 6);

    pwr_bus.quiet = 1'b0;
    @(posedge clk);
    #3 qreqn = 1'b0;
    @(posedge clk);
    #3 qreqn = 1'b1;
    wait_for("glitch denied", 1'b1, 1'b1, 6);
    wait_for("glitch released", 1'b1, 1'b0, 6);
    @(negedge clk);
  endtask

  task automatic case_hold_counts();
    int start[NumGates];
    active = '0;
    cycles(HoldCycles + 2);
    for (int length = 1; length <= 6; length++) begin
      for (int g = 0; g < int'(NumGates); g++) start[g] = edges[g];
      active[length%NumGates] = 1'b1;
      cycles(length);
      active = '0;
      cycles(HoldCycles + 4);
      for (int g = 0; g < int'(NumGates); g++) begin
        checks++;
        if (g == length % NumGates && edges[g] - start[g] != length + HoldCycles)
          fail($sformatf(
               "gate %0d active %0d cycles gave %0d edges, expected %0d",
               g,
               length,
               edges[g] - start[g],
               length + HoldCycles
               ));
        else if (g != length % NumGates && edges[g] != start[g])
          fail($sformatf("idle gate %0d had %0d edges", g, edges[g] - start[g]));
      end
    end

    // a second pulse inside the hold restarts it
    for (int g = 0; g < int'(NumGates); g++) start[g] = edges[g];
    active[GATE_MONT1] = 1'b1;
    cycles(1);
    active = '0;
    cycles(2);
    active[GATE_MONT1] = 1'b1;
    cycles(1);
    active = '0;
    cycles(HoldCycles + 4);
    checks++;
    if (edges[GATE_MONT1] - start[GATE_MONT1] != 3 + 1 + HoldCycles)
      fail($sformatf("restarted hold gave %0d edges", edges[GATE_MONT1] - start[GATE_MONT1]));
  endtask

  task automatic case_test_en();
    int start;
    pwr_bus.quiet = 1'b1;
    qreqn = 1'b0;
    active = '0;
    wait_for("accept", 1'b0, 1'b0, 6);
    start   = total_edges();
    test_en = 1'b1;
    cycles(10);
    test_en = 1'b0;
    cycles(3);
    checks++;
    if (total_edges() - start != 10 * int'(NumGates))
      fail($sformatf(
           "test_en in Q_STOPPED gave %0d edges, expected %0d", total_edges() - start, 10 * NumGates
           ));
    qreqn = 1'b1;
    wait_for("exit", 1'b1, 1'b0, 6);
  endtask

  // RANDOM
  // Random qreqn, quiet, work, active and test_en levels, with rare resets.
  task automatic random_phase(input int count);
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      if ($urandom_range(0, 15) == 0) qreqn = !qreqn;
      if ($urandom_range(0, 7) == 0) pwr_bus.quiet = !pwr_bus.quiet;
      if ($urandom_range(0, 7) == 0) pwr_bus.work = !pwr_bus.work;
      for (int g = 0; g < int'(NumGates); g++) begin
        if ($urandom_range(0, 5) == 0) active[g] = !active[g];
      end
      test_en = ($urandom_range(0, 999) < 5);
      rst_n   = ($urandom_range(0, 1999) != 0);
    end
    rst_n   = 1'b1;
    test_en = 1'b0;
  endtask

  initial begin
    rst_n = 1'b0;
    test_en = 1'b0;
    qreqn = 1'b1;
    active = '0;
    pwr_bus.quiet = 1'b1;
    pwr_bus.work = 1'b0;
    for (int g = 0; g < int'(NumGates); g++) begin
      last_edges[g]  = 0;
      model_edges[g] = 0;
      model_count[g] = 0;
    end
    @(negedge clk);

    case_reset_and_exit();
    case_accept_and_exit();
    case_deny();
    case_quiet_in_request();
    case_request_in_every_state();
    case_reset_in_stopped();
    case_glitches();
    case_hold_counts();
    case_test_en();
    random_phase(RandomCycles);
    cycles(10);

    if (errors == 0 && checks > 0)
      $display("PASS rpk_pwr_tb: %0d checks over %0d cycles", checks, cycle);
    else $display("FAIL rpk_pwr_tb: %0d errors in %0d checks", errors, checks);
    if (errors != 0 || checks == 0) $fatal(1);
    $finish;
  end

endmodule
