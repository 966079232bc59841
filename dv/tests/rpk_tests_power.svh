// POWER, RESET AND CLEARING TESTS
localparam int PowerQchLatency = 8;  // cycles from a request call to the block's answer
localparam int PowerExitCycles = 8;  // cycles from qreqn high in Q_STOPPED to Q_RUN
localparam int PowerStopCycles = 300;  // cycles held in Q_STOPPED by the tests
localparam int PowerGateSettle = 8;  // cycles for the gates to close after reset
localparam int PowerClockStopCycles = 600;  // cycles of clk with the design clock stopped
localparam int PowerRequestDelay = 3;  // qreqn low to Q_REQUEST, two synchronizer flops and the state

class rpk_tests_power extends rpk_tests_keys;

  // Ports that must not move while rst_n is low, sampled mid-cycle
  int power_reset_violations = 0;
  string power_reset_first = "";

  // SHARED STEPS
  function void power_gate_snapshot(output longint unsigned edges[rpk_pkg::NumGates]);
    for (int g = 0; g < int'(rpk_pkg::NumGates); g++) edges[g] = u_toggle.edges_of(g);
  endfunction

  // Gates whose clock ran since the snapshot, as a list of names
  function string power_gates_moved(longint unsigned edges[rpk_pkg::NumGates]);
    string moved = "";
    for (int g = 0; g < int'(rpk_pkg::NumGates); g++)
    if (u_toggle.edges_of(g) != edges[g])
      moved = {
        moved,
        $sformatf(" %s(%0d)", u_toggle.gate_name(g), u_toggle.edges_of(g) - edges[g])
      };
    return moved;
  endfunction

  task power_watch_reset();
    while (!rst_n) begin
      @(negedge clk);
      if (rst_n) break;
      if (pready || km_req || km_ready || trng_ready || m_axi_awvalid || m_axi_arvalid ||
          m_axi_wvalid || m_axi_rready || m_axi_bready || qacceptn) begin
        if (power_reset_violations == 0)
          power_reset_first = $sformatf(
              "pready %0d km_req %0d km_ready %0d trng_ready %0d awvalid %0d arvalid %0d wvalid %0d rready %0d bready %0d qacceptn %0d at cycle %0d",
              pready,
              km_req,
              km_ready,
              trng_ready,
              m_axi_awvalid,
              m_axi_arvalid,
              m_axi_wvalid,
              m_axi_rready,
              m_axi_bready,
              qacceptn,
              cycle_now()
          );
        power_reset_violations++;
      end
    end
  endtask

  // Resets the block with the port rules watched, and returns in the first
  // cycle after reset
  task power_reset(int cycles, bit with_memory, string where);
    power_reset_violations = 0;
    drive_slot();
    fork
      begin
        // The AXI and APB handshake outputs fall with rst_n itself, before
        // the first edge of the reset
        #(DriveSkew / 2);
        #(DriveSkew);
        if (m_axi_awvalid || m_axi_arvalid || m_axi_wvalid || m_axi_rready || m_axi_bready) begin
          power_reset_violations++;
          power_reset_first = $sformatf("AXI valid or ready high before the first edge of the reset at cycle %0d",
                                        cycle_now());
        end
        @(posedge clk);
        power_watch_reset();
      end
    join_none
    dut_reset(cycles, with_memory);
    fw_check(power_reset_violations == 0, $sformatf(
             "%s: %0d cycles with a port active while rst_n was low (%s)",
             where,
             power_reset_violations,
             power_reset_first
             ));
  endtask

  // A Q-Channel request, with the answer and its latency checked
  task power_request(bit expect_accept, string where);
    bit accepted;
    longint unsigned start, answer;
    start = cycle_now();
    u_qch.request(accepted);
    answer = cycle_now();
    fw_check(accepted == expect_accept && u_qch.last_response != rpk_tb_pkg::QCH_NO_RESPONSE,
             $sformatf(
             "%s: Q-Channel request %s, expected %s",
             where,
             u_qch.last_response.name(),
             expect_accept ? "accepted" : "denied"
             ));
    fw_check(answer - start <= PowerQchLatency, $sformatf(
             "%s: Q-Channel answer %0d cycles after the request call, limit %0d", where,
             answer - start, PowerQchLatency));
    $display("NOTE %s: Q-Channel %s %0d cycles after the request call", where,
             u_qch.last_response.name(), answer - start);
    if (accepted) fw_check(!qacceptn && !qdeny, $sformatf("%s: Q_STOPPED shows qdeny", where));
    else fw_check(qacceptn && qdeny, $sformatf("%s: Q_DENIED outputs wrong", where));
  endtask

  task power_release(string where);
    longint unsigned start = cycle_now();
    u_qch.release_request();
    fw_check(u_qch.in_run() && cycle_now() - start <= PowerExitCycles, $sformatf(
             "%s: back in Q_RUN %0d cycles after the release call, limit %0d", where,
             cycle_now() - start, PowerExitCycles));
  endtask

  // Cycles until qacceptn rises, from the first cycle after reset
  task power_wait_exit(int limit, string where);
    int waited = 0;
    while (!qacceptn && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    fw_check(qacceptn && !qdeny, $sformatf(
             "%s: no Q_RUN within %0d cycles of qreqn high in Q_STOPPED", where, limit));
    $display("NOTE %s: qacceptn rose %0d cycles after qreqn was high in Q_STOPPED", where, waited);
  endtask

  // Waits for the record AW of the ring's next completion
  task power_wait_record_aw(int ring, int index, output longint unsigned cycle);
    race_wait_aw(fw_cpl_base[ring] + 64'(16 * index), cycle);
  endtask

  // MODEXP_SEC with the exponent in memory
  function rpk_model_pkg::rpk_job power_sec_job(int bits, int ebits);
    rpk_model_pkg::byte_q_t n, a, e;
    rpk_model_pkg::rpk_job job;
    int len = (bits + 7) / 8;
    fw_random_modulus(bits, n);
    fw_random_below(n, len, a);
    e = {};
    for (int i = 0; i < (ebits + 7) / 8; i++) e.push_back(8'($urandom));
    job = fw_job(8'(rpk_pkg::OP_MODEXP_SEC), bits, ebits);
    job.name = $sformatf("sec_%0d_%0d", bits, ebits);
    fw_place(job, a, e, n, len, $urandom_range(0, 15), $urandom_range(0, 15),
             $urandom_range(0, 15), $urandom_range(0, 15));
    return job;
  endfunction

  // Q-CHANNEL
  task test_qch();
    rpk_model_pkg::rpk_job job;
    longint unsigned edges[rpk_pkg::NumGates];
    longint unsigned aw_cycle;
    logic [31:0] value;
    int ars;
    bit done;
    string moved;

    // Out of reset through Q_STOPPED and Q_EXIT, then a request during the
    // reset sweep
    power_reset(ResetCycles, 1, "qch reset");
    fw_check(!qacceptn && !qdeny, "qch: not in Q_STOPPED in the first cycle after reset");
    power_wait_exit(PowerExitCycles, "qch reset");
    fw_check(!dut.sweep.boot_done, "qch: reset sweep over before the request");
    power_request(0, "qch during the reset sweep");
    power_release("qch during the reset sweep");
    test_start();

    // During a job
    u_mem.set_fixed_latency(100);
    fw_ring_setup(0, 3, 1);
    job = test_random_job(8'(rpk_pkg::OP_MODEXP_PUB), 1024, 64, 1);
    fw_post(0, job);
    fw_doorbell(0);
    while (u_mem.ar_log.size() < 2 && cycle_now() - job.doorbell_cycle < TestSweepTimeout)
      wait_cycles(1);
    power_request(0, "qch during a job");
    fw_check(qactive, "qch: qactive low during a job");
    power_release("qch during a job");
    fw_wait_ring(0, TestJobTimeout, done);
    if (done) fw_check_ring(0);

    // During the record write, which the 100-cycle write response keeps open
    test_wait_idle(TestJobTimeout);
    job = test_small_job();
    fw_post(0, job);
    fw_doorbell(0);
    power_wait_record_aw(0, job.index, aw_cycle);
    power_request(0, "qch during the record write");
    fw_read(fw_ring_reg(0, FwCons), value);
    fw_check(int'(value[9:0]) == job.index, $sformatf(
             "qch: CONS %0d when the denial came, the record's response should be pending",
             value[9:0]));
    power_release("qch during the record write");
    fw_wait_ring(0, TestJobTimeout, done);
    if (done) fw_check_ring(0);

    // While idle: accepted, clocks stopped, a doorbell recorded but not run
    test_wait_idle(TestJobTimeout);
    u_mem.set_latency(1, 16);
    wait_cycles(64);
    fw_clear_logs("qch");
    power_request(1, "qch while idle");
    wait_cycles(PowerGateSettle);
    power_gate_snapshot(edges);
    wait_cycles(PowerStopCycles);
    moved = power_gates_moved(edges);
    fw_check(moved == "", {"qch: gated clocks ran in Q_STOPPED:", moved});
    fw_check(!qactive, "qch: qactive high in Q_STOPPED with no work and no APB transfer");

    job = test_random_job(8'(rpk_pkg::OP_MODMUL), 512, 0, 1);
    fw_post(0, job);
    fw_doorbell(0);
    fw_read_expect(fw_ring_reg(0, FwProd), 1, 0, 32'(fw_prod[0]), 32'h3ff,
                   "qch: PROD written in Q_STOPPED");
    wait_cycles(PowerStopCycles);
    fw_check(qactive, "qch: qactive low in Q_STOPPED with a doorbell waiting");
    fw_check(!qacceptn && !qdeny, "qch: left Q_STOPPED with qreqn low");
    ars = u_mem.ar_log.size();
    fw_check(ars == 0, $sformatf("qch: %0d reads issued in Q_STOPPED", ars));
    moved = power_gates_moved(edges);
    fw_check(moved == "", {"qch: gated clocks ran in Q_STOPPED after the doorbell:", moved});
    fw_read_expect(fw_ring_reg(0, FwCons), 1, 0, 32'(job.index), 32'h3ff,
                   "qch: CONS moved in Q_STOPPED");
    power_release("qch while idle");
    fw_wait_ring(0, TestJobTimeout, done);
    if (done) fw_check_ring(0);

    // Reset in Q_STOPPED, with qreqn held low through it and the memory
    // port left running because nothing is open
    test_wait_idle(TestJobTimeout);
    wait_cycles(64);
    power_request(1, "qch before the reset");
    fw_clear_logs("qch");
    power_reset(ResetCycles, 0, "qch reset in Q_STOPPED");
    fw_check(!qacceptn && !qdeny, "qch: not in Q_STOPPED after a reset with qreqn low");
    wait_cycles(PowerGateSettle);
    power_gate_snapshot(edges);
    fw_read_expect(FwRegStatus, 1, 0, 32'h1, 32'h1, "qch: STATUS.SWEEP in Q_STOPPED after reset");
    fw_ring_setup(1, 3, 0);
    job = test_small_job(200);
    fw_post(1, job);
    fw_doorbell(1);
    wait_cycles(PowerStopCycles);
    fw_check(!qacceptn && !qdeny, "qch: left Q_STOPPED after reset with qreqn low");
    fw_check(u_mem.ar_log.size() == 0, "qch: reads issued in Q_STOPPED after reset");
    fw_check(!dut.sweep.boot_done, "qch: reset sweep ran in Q_STOPPED");
    moved = power_gates_moved(edges);
    fw_check(moved == "", {"qch: gated clocks ran in Q_STOPPED after reset:", moved});
    fw_check(qactive, "qch: qactive low in Q_STOPPED with a doorbell waiting");
    power_release("qch reset in Q_STOPPED");
    fw_wait_ring(1, TestJobTimeout, done);
    if (done) fw_check_ring(1);

    test_wait_idle(TestJobTimeout);
    fw_check(u_qch.accepts == 2 && u_qch.denials == 3, $sformatf(
             "qch: %0d accepts and %0d denials, expected 2 and 3", u_qch.accepts, u_qch.denials));
    fw_finish("qch");
  endtask

  // RESET ON EVERY PORT
  // An EXP key of random words with an odd modulus whose top word is set
  function void power_exp_stream(int words, output bit [63:0] stream[$]);
    stream = {};
    for (int i = 0; i < 2 * words; i++) stream.push_back({$urandom, $urandom});
    stream[0][0] = 1'b1;
    stream[words-1][63] = 1'b1;
  endfunction

  function rpk_model_pkg::rpk_job power_key_load_job(int slot, int bits);
    rpk_model_pkg::rpk_job job = fw_job(8'(rpk_pkg::OP_KEY_LOAD), bits);
    job.name = $sformatf("key_load_slot%0d_%0d", slot, bits);
    job.desc.slot = 3'(slot);
    job.desc.flags[rpk_pkg::FlagKeyExp] = 1'b1;
    return job;
  endfunction

  // First cycle after reset: an APB read, a key word and a TRNG word on
  // offer, and a Q-Channel request, while the reset sweep runs
  task power_after_reset(string where, bit stopped);
    logic [31:0] id;
    bit slverr;
    int taken_km = u_km.words_taken.size();
    int taken_trng = u_trng.words_taken.size();
    int bad_cycles = 0;
    string bad_first = "";
    longint unsigned start = cycle_now();
    longint unsigned edges[rpk_pkg::NumGates];
    string moved;
    bit [63:0] bait[$];

    // The key manager offers only on km_req, so a waiting stream shows an
    // early km_req as a word taken
    bait = '{64'h5a5a_0123_4567_89ab, 64'ha5a5_fedc_ba98_7654};
    u_km.load_stream(bait, 1);
    fw_check(!qacceptn && !qdeny, $sformatf("%s: not in Q_STOPPED in the first cycle after reset",
                                            where));
    fork
      begin
        apb_read(FwRegId, 1, id, slverr);
        fw_check(!slverr && id == 32'h5250_4b01, $sformatf(
                 "%s: ID read 0x%08h PSLVERR %0d in the first cycle after reset", where, id, slverr
                 ));
      end
      begin
        if (stopped) begin
          wait_cycles(PowerGateSettle);
          power_gate_snapshot(edges);
          wait_cycles(PowerStopCycles);
          fw_check(!qacceptn && !qdeny, $sformatf("%s: left Q_STOPPED with qreqn low", where));
          moved = power_gates_moved(edges);
          fw_check(moved == "", {where, ": gated clocks ran in Q_STOPPED after reset:", moved});
          fw_check(!dut.sweep.boot_done, $sformatf("%s: reset sweep ran in Q_STOPPED", where));
          power_release(where);
        end else begin
          power_wait_exit(PowerExitCycles, where);
          power_request(0, {where, ", request during the reset sweep"});
          power_release(where);
        end
      end
      begin
        // Key word, TRNG word and AXI port until the reset sweep has ended
        while (!dut.sweep.boot_done && cycle_now() - start < TestSweepTimeout) begin
          @(posedge clk);
          #(DriveSkew / 2);
          if (km_ready || km_req || trng_ready || m_axi_arvalid || m_axi_awvalid) begin
            if (bad_cycles == 0)
              bad_first = $sformatf(
                  "km_req %0d km_ready %0d trng_ready %0d arvalid %0d awvalid %0d at cycle %0d",
                  km_req,
                  km_ready,
                  trng_ready,
                  m_axi_arvalid,
                  m_axi_awvalid,
                  cycle_now()
              );
            bad_cycles++;
          end
        end
      end
    join
    bait = {};
    u_km.load_stream(bait, -1);
    fw_check(dut.sweep.boot_done, $sformatf("%s: reset sweep not over within %0d cycles", where,
                                            TestSweepTimeout));
    fw_check(bad_cycles == 0, $sformatf("%s: %0d cycles with a port active before the reset sweep ended (%s)",
                                        where, bad_cycles, bad_first));
    fw_check(u_km.words_taken.size() == taken_km && u_trng.words_taken.size() == taken_trng,
             $sformatf("%s: %0d key words and %0d TRNG words taken after reset", where,
                       u_km.words_taken.size() - taken_km,
                       u_trng.words_taken.size() - taken_trng));
    u_clear.scan_buffers();
    fw_check(u_clear.nonzero_words == 0, $sformatf(
             "%s: %0d nonzero unit buffer or working-half words after the reset sweep:%s", where,
             u_clear.nonzero_words, u_clear.nonzero_report));
    fw_check(u_clear.bank_words(0) == 0 && u_clear.bank_words(1) == 0 &&
             u_clear.bank_words(2) == 0 && u_clear.bank_words(3) == 0, $sformatf(
             "%s: scratchpad words left after the reset sweep (banks %0d %0d %0d %0d)",
             where,
             u_clear.bank_words(0),
             u_clear.bank_words(1),
             u_clear.bank_words(2),
             u_clear.bank_words(3)
             ));
  endtask

  // A public job after the reset, with the TRNG untouched
  task power_job_after_reset(string where);
    rpk_model_pkg::rpk_job job;
    bit done;
    fw_ring_setup(0, 3, 1);
    job = test_small_job(300);
    job.name = {where, " job"};
    fw_post(0, job);
    fw_doorbell(0);
    fw_wait_ring(0, TestJobTimeout, done);
    if (done) fw_check_ring(0);
    test_wait_idle(TestJobTimeout);
  endtask

  task test_reset_ports();
    rpk_model_pkg::rpk_job job;
    rpk_key keys[$];
    rpk_key key;
    bit [63:0] stream[$];
    longint unsigned start;

    test_start();
    u_trng.clear_log();

    // In mid-job with reads in flight, the memory port reset too
    u_mem.set_fixed_latency(100);
    fw_ring_setup(0, 3, 1);
    job = test_dma_job(4096, 512, 512, 512, 512, 5);
    fw_post(0, job);
    fw_doorbell(0);
    start = cycle_now();
    while (u_mem.reads_outstanding < 4 && cycle_now() - start < TestSweepTimeout) wait_cycles(1);
    fw_check(u_mem.reads_outstanding >= 4, "reset_ports: fewer than four reads in flight");
    $display("NOTE reset_ports: %0d reads in flight at the reset", u_mem.reads_outstanding);
    fw_clear_logs("reset_ports");
    power_reset(4, 1, "reset in mid-job");
    key_forget_slots();
    u_mem.set_latency(1, 16);
    power_after_reset("reset in mid-job", 0);
    power_job_after_reset("reset in mid-job");

    // In mid-KEY_LOAD, with the key manager slowed so the stream is cut
    keys_read("keys_exp.txt", keys);
    key = keys_find(keys, "exp1000_0");
    fw_ring_setup(0, 3, 1);
    key_stream(key, stream);
    u_km.clear_log();
    u_km.set_rate(10);
    u_km.load_stream(stream, stream.size() - 1);
    job = new();
    job.name = "key_load_cut";
    job.desc = key_load_desc(5, key);
    fw_post(0, job);
    fw_doorbell(0);
    start = cycle_now();
    while (u_km.words_taken.size() < 4 && cycle_now() - start < TestSweepTimeout) wait_cycles(1);
    fw_check(u_km.words_taken.size() >= 4, $sformatf(
             "reset_ports: KEY_LOAD took %0d key words, too few to reset under",
             u_km.words_taken.size()));
    fw_clear_logs("reset_ports");
    power_reset(3, 1, "reset in mid-KEY_LOAD");
    key_forget_slots();
    power_after_reset("reset in mid-KEY_LOAD", 0);
    fw_check(u_km.streams_dropped == 1, $sformatf(
             "reset_ports: key stream not dropped at the reset (%0d dropped)", u_km.streams_dropped));
    u_km.set_rate(100);
    power_job_after_reset("reset in mid-KEY_LOAD");
    power_check_slot_empty(5, key, "reset in mid-KEY_LOAD");

    // In mid-sweep, the reset sweep of a previous reset
    power_reset(2, 1, "reset before the sweep");
    power_wait_exit(PowerExitCycles, "reset before the sweep");
    wait_cycles(300);
    fw_read_expect(FwRegStatus, 1, 0, 32'h1, 32'h1, "reset_ports: STATUS.SWEEP in mid-sweep");
    fw_clear_logs("reset_ports");
    power_reset(2, 1, "reset in mid-sweep");
    key_forget_slots();
    power_after_reset("reset in mid-sweep", 0);
    power_job_after_reset("reset in mid-sweep");

    // In Q_STOPPED, the memory port left running because nothing is open
    wait_cycles(64);
    power_request(1, "reset_ports before the reset in Q_STOPPED");
    fw_clear_logs("reset_ports");
    power_reset(ResetCycles, 0, "reset in Q_STOPPED");
    key_forget_slots();
    power_after_reset("reset in Q_STOPPED", 1);
    power_job_after_reset("reset in Q_STOPPED");

    fw_check(u_trng.words_taken.size() == 0, $sformatf(
             "reset_ports: %0d TRNG words taken with no BLIND job", u_trng.words_taken.size()));
    fw_finish("reset_ports");
  endtask

  // A job naming the slot must find it empty
  task power_check_slot_empty(int slot, rpk_key key, string where);
    rpk_model_pkg::rpk_job job;
    bit done;
    fw_ring_setup(0, 3, 1);
    job = key_random_job(slot, key, 8'h00);
    job.name = {where, " slot check"};
    key_post(0, job);
    fw_check(job.predicted.status == 8'(rpk_pkg::ST_SLOT_EMPTY), $sformatf(
             "%s: slot %0d not empty in the shadow", where, slot));
    fw_doorbell(0);
    fw_wait_ring(0, TestJobTimeout, done);
    if (done) fw_check_ring(0);
  endtask

  // ONE-EDGE RESET FROM POWER-UP
  // The testbench's first reset holds rst_n low for the first rising edge
  // only, with every flop at its power-up value and qreqn low, and this test
  // starts in the first cycle after that edge.
  task power_one_edge_ports();
    #(DriveSkew);
    fw_check(!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid,
             "reset_one_edge: AXI valid in the first cycle after reset");
    fw_check(!km_req && !km_ready && !trng_ready,
             "reset_one_edge: key or TRNG port active in the first cycle after reset");
    fw_check(psel && !penable && !pready,
             "reset_one_edge: no APB setup phase, or pready high, in the first cycle after reset");
  endtask

  task power_one_edge_registers();
    string where = "reset_one_edge: reset value of";
    fw_read_expect(FwRegStatus, 1, 0, 32'h0, '1, {where, " STATUS after the reset sweep"});
    fw_read_expect(FwRegIrqSummary, 1, 0, 32'h0, '1, {where, " IRQ_SUMMARY"});
    fw_read_expect(FwRegEntropyTimeout, 1, 0, 32'h0, '1, {where, " ENTROPY_TIMEOUT"});
    for (int ring = 0; ring < rpk_pkg::NumRings; ring++) begin
      string name = $sformatf("%s ring %0d", where, ring);
      fw_read_expect(fw_ring_reg(ring, FwDescBaseLo), 1, 0, 32'h0, '1, {name, " DESC_BASE_LO"});
      fw_read_expect(fw_ring_reg(ring, FwDescBaseHi), 1, 0, 32'h0, '1, {name, " DESC_BASE_HI"});
      fw_read_expect(fw_ring_reg(ring, FwCplBaseLo), 1, 0, 32'h0, '1, {name, " CPL_BASE_LO"});
      fw_read_expect(fw_ring_reg(ring, FwCplBaseHi), 1, 0, 32'h0, '1, {name, " CPL_BASE_HI"});
      fw_read_expect(fw_ring_reg(ring, FwSize), 1, 0, 32'h2, '1, {name, " SIZE"});
      fw_read_expect(fw_ring_reg(ring, FwCtrl), 1, 0, 32'h0, '1, {name, " CTRL"});
      fw_read_expect(fw_ring_reg(ring, FwProd), 1, 0, 32'h0, '1, {name, " PROD"});
      fw_read_expect(fw_ring_reg(ring, FwCons), 1, 0, 32'h0, '1, {name, " CONS"});
      fw_read_expect(fw_ring_reg(ring, FwIrqStatus), 1, 0, 32'h0, '1, {name, " IRQ_STATUS"});
      fw_read_expect(fw_ring_reg(ring, FwIrqEnable), 1, 0, 32'h0, '1, {name, " IRQ_ENABLE"});
      fw_read_expect(fw_ring_reg(ring, FwRingStatus), 1, 0, 32'h4, '1, {name, " RING_STATUS"});
    end
    fw_check(!irq_w, "reset_one_edge: irq high after reset");
  endtask

  task test_reset_one_edge();
    rpk_model_pkg::rpk_job job;
    rpk_key keys[$];
    rpk_key key;
    logic [7:0] status;
    bit done;

    fw_check(rst_n && cycle_now() == 1, $sformatf(
             "reset_one_edge: test started in cycle %0d, expected cycle 1 after a one-edge reset",
             cycle_now()));
    fw_check(!qreqn, "reset_one_edge: qreqn was not held low through the reset");
    key_forget_slots();
    u_trng.clear_log();
    fork
      power_one_edge_ports();
    join_none
    power_after_reset("reset_one_edge", 1);
    test_start();
    power_one_edge_registers();

    // Every slot empty
    fw_ring_setup(0, 3, 1);
    fw_ring_setup(1, 3, 0);
    key_watch_start();
    for (int slot = 0; slot < rpk_pkg::NumSlots; slot++) key_use_empty(0, slot, 1024);

    // Public jobs on both rings at once, so the security alternates
    for (int ring = 0; ring < 2; ring++) begin
      job = test_random_job(8'(rpk_pkg::OP_MODMUL), ring ? 1024 : 512, 0, 1);
      fw_post(ring, job);
      job = test_random_job(8'(rpk_pkg::OP_MODEXP_PUB), ring ? 128 : 256, 64, 0);
      fw_post(ring, job);
      job = test_random_job(8'(rpk_pkg::OP_MODINV), 190, 0, 1);
      fw_post(ring, job);
    end
    fw_doorbell(0);
    fw_doorbell(1);
    for (int ring = 0; ring < 2; ring++) begin
      fw_wait_ring(ring, TestJobTimeout, done);
      if (done) fw_check_ring(ring);
      else fw_pending[ring].delete();
    end

    // A key load and a job on its slot, then a public job on each ring
    keys_read("keys_exp.txt", keys);
    key = keys_find(keys, "exp300_0");
    key_load(0, 3, key, status);
    fw_check(status == 8'(rpk_pkg::ST_OK), $sformatf("reset_one_edge: KEY_LOAD gave %s",
                                                    rpk_model_pkg::status_name(status)));
    if (status == 8'(rpk_pkg::ST_OK)) begin
      key_check_vault(3, key, "reset_one_edge");
      key_use(0, 3);
    end
    for (int ring = 0; ring < 2; ring++) begin
      fw_post(ring, test_small_job(300));
      fw_run(ring, TestJobTimeout);
    end

    fw_check(u_trng.words_taken.size() == 0, $sformatf(
             "reset_one_edge: %0d TRNG words taken with no BLIND job", u_trng.words_taken.size()));
    test_wait_idle(TestJobTimeout);
    fw_finish("reset_one_edge");
  endtask

  // FIRST PICK AFTER RESET
  // Ring 0 counts as served last after every reset, so four rings that all
  // have work at the first pick are served 1, 2, 3, 0. Each part sets the
  // rings up while no job can start, with every ring holding two jobs.
  task power_rings_post(string where);
    for (int ring = 0; ring < rpk_pkg::NumRings; ring++) begin
      fw_ring_setup(ring, 3, ring % 2 == 0);
      for (int i = 0; i < 2; i++) begin
        rpk_model_pkg::rpk_job job = test_small_job(64 + 64 * ring);
        job.name = $sformatf("%s ring %0d job %0d", where, ring, i);
        fw_post(ring, job);
      end
      fw_doorbell(ring);
    end
  endtask

  task power_rings_order(string where);
    int order[$];
    int expected_order[$] = '{1, 2, 3, 0, 1, 2, 3, 0};
    for (int ring = 0; ring < rpk_pkg::NumRings; ring++) begin
      bit done;
      fw_wait_ring(ring, TestJobTimeout, done);
      if (done) fw_check_ring(ring);
      else fw_pending[ring].delete();
    end
    fw_fetch_rings(order);
    fw_check(fw_same_order(order, expected_order), $sformatf(
             "%s: descriptor fetch order %p, expected %p", where, order, expected_order));
  endtask

  task test_reset_round_robin();
    logic [31:0] status;
    longint unsigned start;
    string where;

    // Power-up reset with qreqn low, rings set up in Q_STOPPED
    where = "reset_round_robin after power-up";
    fw_check(!qreqn && !qacceptn && !qdeny, {where, ": not in Q_STOPPED with qreqn low"});
    power_rings_post(where);
    fw_read_expect(FwRegStatus, 1, 0, 32'h1, 32'h3, {where, ": STATUS in Q_STOPPED"});
    fw_check(u_mem.ar_log.size() == 0, {where, ": descriptor read in Q_STOPPED"});
    power_release(where);
    power_rings_order(where);

    // Reset in Q_STOPPED with ring 3 served last
    where = "reset_round_robin after an idle reset";
    test_wait_idle(TestJobTimeout);
    fw_post(3, test_small_job(64));
    fw_run(3, TestJobTimeout);
    test_wait_idle(TestJobTimeout);
    wait_cycles(64);
    power_request(1, where);
    fw_clear_logs(where);
    power_reset(ResetCycles, 0, where);
    fw_check(!qacceptn && !qdeny, {where, ": not in Q_STOPPED after a reset with qreqn low"});
    power_rings_post(where);
    fw_read_expect(FwRegStatus, 1, 0, 32'h1, 32'h3, {where, ": STATUS in Q_STOPPED"});
    fw_check(u_mem.ar_log.size() == 0, {where, ": descriptor read in Q_STOPPED"});
    power_release(where);
    power_rings_order(where);

    // Reset with a job open on ring 2, rings set up during the reset sweep
    where = "reset_round_robin after a reset in mid-job";
    test_wait_idle(TestJobTimeout);
    u_mem.set_fixed_latency(100);
    fw_ring_setup(2, 3, 1);
    fw_post(2, test_dma_job(4096, 512, 512, 512, 512, 7));
    fw_doorbell(2);
    start = cycle_now();
    while (u_mem.reads_outstanding < 2 && cycle_now() - start < 5000) wait_cycles(1);
    fw_check(u_mem.reads_outstanding >= 2, {where, ": no reads in flight to reset under"});
    fw_clear_logs(where);
    power_reset(4, 1, where);
    u_mem.clear_logs();
    u_mem.set_latency(1, 16);
    power_rings_post(where);
    fw_read(FwRegStatus, status);
    fw_check(status[1:0] == 2'b01, $sformatf(
             "%s: STATUS 0x%0h after the last doorbell, expected the reset sweep still running",
             where, status));
    fw_check(u_mem.ar_log.size() == 0, {where, ": descriptor read during the reset sweep"});
    power_rings_order(where);

    test_wait_idle(TestJobTimeout);
    fw_finish("reset_round_robin");
  endtask

  // IDLE TARGET
  // Runs the posted jobs of a ring, then stays idle with reads only and
  // checks that the toggle monitor held an idle window after them
  task power_run_idle(int ring, string what);
    int windows_before = u_toggle.windows;
    bit done;
    fw_doorbell(ring);
    fw_wait_ring(ring, TestJobTimeout, done);
    if (done) fw_check_ring(ring);
    else fw_pending[ring].delete();
    power_hold_idle(windows_before, what);
  endtask

  task power_hold_idle(int windows_before, string what);
    wait_cycles(32 + PowerStopCycles);
    fw_check(u_toggle.windows == windows_before + 1 && u_toggle.window &&
             u_toggle.window_length >= 64'(PowerStopCycles - 16), $sformatf(
             "idle after %s: %0d idle windows opened, the last %0d cycles long and %s",
             what,
             u_toggle.windows - windows_before,
             u_toggle.window_length,
             u_toggle.window ? "open" : "closed"
             ));
    $display("NOTE idle after %s: %0d cycles with no gated clock edge", what,
             u_toggle.window_length);
  endtask

  task test_idle_all();
    rpk_model_pkg::rpk_job job;
    rpk_key keys[$];
    rpk_key rsa;
    logic [7:0] status;
    int windows_before;
    longint unsigned edges[rpk_pkg::NumGates];
    longint unsigned design_edges;
    int changes;
    string first;
    string moved;

    test_start();
    fw_ring_setup(0, 3, 1);
    fw_ring_setup(1, 3, 0);

    fw_post(1, test_random_job(8'(rpk_pkg::OP_MODMUL), 1024, 0, 1));
    power_run_idle(1, "MODMUL");
    fw_post(1, test_random_job(8'(rpk_pkg::OP_MODEXP_PUB), 512, 64, 1));
    power_run_idle(1, "MODEXP_PUB");
    fw_post(1, test_random_job(8'(rpk_pkg::OP_MODINV), 256, 0, 1));
    power_run_idle(1, "MODINV");
    key_post(0, power_sec_job(256, 256));
    power_run_idle(0, "MODEXP_SEC");

    keys_read("keys_rsa.txt", keys);
    rsa = keys_find(keys, "rsa1024_0");
    windows_before = u_toggle.windows;
    key_load(0, 1, rsa, status);
    fw_check(status == 8'(rpk_pkg::ST_OK), $sformatf("idle_all: KEY_LOAD status 0x%02h", status));
    power_hold_idle(windows_before, "KEY_LOAD");

    job = key_random_job(1, rsa, 8'h00);
    key_post(0, job);
    power_run_idle(0, "RSA_CRT_PRIV");

    windows_before = u_toggle.windows;
    zeroize(0, 1, 0, status);
    fw_check(status == 8'(rpk_pkg::ST_OK), $sformatf("idle_all: ZEROIZE status 0x%02h", status));
    power_hold_idle(windows_before, "ZEROIZE");

    // Scan mode in Q_STOPPED, with test_en moved only while the clock is stopped
    power_request(1, "idle_all test_en");
    wait_cycles(PowerGateSettle);
    design_clock_stop();
    test_en = 1;
    design_clock_hold(8, changes, first);
    fw_check(changes == 0, $sformatf(
             "idle_all: %0d output port changes while test_en rose with the clock stopped, first %s",
             changes, first));
    design_clock_start();
    wait_cycles(4);
    power_gate_snapshot(edges);
    design_edges = dut_clk_edges;
    wait_cycles(100);
    fw_check(dut_clk_edges - design_edges == 100, $sformatf(
             "idle_all: %0d design clock edges in 100 cycles", dut_clk_edges - design_edges));
    for (int g = 0; g < int'(rpk_pkg::NumGates); g++)
      fw_check(u_toggle.edges_of(g) - edges[g] == 100, $sformatf(
               "idle_all: gated clock %s ran %0d times in 100 cycles of Q_STOPPED with test_en high",
               u_toggle.gate_name(g), u_toggle.edges_of(g) - edges[g]));
    fw_check(!qacceptn && !qdeny, $sformatf(
             "idle_all: qacceptn %0d qdeny %0d with test_en high, expected Q_STOPPED", qacceptn,
             qdeny));

    design_clock_stop();
    test_en = 0;
    design_clock_hold(8, changes, first);
    fw_check(changes == 0, $sformatf(
             "idle_all: %0d output port changes while test_en fell with the clock stopped, first %s",
             changes, first));
    design_clock_start();
    power_gate_snapshot(edges);
    wait_cycles(100);
    moved = power_gates_moved(edges);
    fw_check(moved == "", {"idle_all: gated clocks ran in Q_STOPPED after test_en fell:", moved});
    power_release("idle_all test_en");

    wait_cycles(8);
    fw_post(1, test_random_job(8'(rpk_pkg::OP_MODMUL), 256, 0, 1));
    power_run_idle(1, "MODMUL after test_en");

    fw_finish("idle_all");
  endtask

  // CLOCK GATES UNDER MODEXP_PUB
  // e = 5 has the signed digits +1, 0, +1, so mont1 is idle in the middle
  // step while its first result may still be streaming out
  task test_gate_modexp();
    rpk_model_pkg::rpk_job jobs[$];
    rpk_model_pkg::rpk_job posted[$];
    int sizes[$] = '{64, 256, 1024, 2048};
    int zero_before = u_toggle.zero_steps;
    int cut_before = u_toggle.steps_cut;
    int zero_expected = 0;
    int zero_seen;

    test_start();
    fw_ring_setup(0, 4, 1);
    foreach (sizes[k]) begin
      rpk_model_pkg::rpk_job job = test_random_job(8'(rpk_pkg::OP_MODEXP_PUB), sizes[k], 3, 1);
      rpk_model_pkg::byte_q_t five;
      five = '{8'h05};
      job.desc.len_b = 1;
      fw_mem_write(job.desc.addr_b, five);
      job.name = $sformatf("e5_%0d", sizes[k]);
      jobs.push_back(job);
    end
    for (int i = 0; i < 8; i++)
      jobs.push_back(test_random_job(8'(rpk_pkg::OP_MODEXP_PUB), sizes[i%4], $urandom_range(2, 300),
                                     i % 2));
    posted = jobs;
    test_run_jobs(0, jobs, TestJobTimeout);
    test_wait_idle(TestJobTimeout);

    // Expected zero-digit steps from the exponents. Every digit position
    // but the last has a squaring, so each zero digit below the last one
    // is a step, and a binary rerun adds its zero bits below the top one.
    foreach (posted[i]) begin
      bit [4103:0] exponent = '0;
      bit [4103:0] rest;
      int ebits = int'(posted[i].desc.ebits);
      int digits[$];
      int weight = 0;
      int positions;
      foreach (posted[i].b[k]) exponent = {exponent[4095:0], posted[i].b[k]};
      exponent &= ~({4104{1'b1}} << ebits);
      rest = exponent;
      while (rest != '0) begin
        int digit = rest[0] ? (rest[1] ? -1 : 1) : 0;
        if (digit == 1) rest -= 1;
        else if (digit == -1) rest += 1;
        digits.push_back(digit);
        weight += digit != 0;
        rest >>= 1;
      end
      fw_check(weight == posted[i].predicted.naf_weight, $sformatf(
               "gate_modexp: %s has signed-digit weight %0d, the model gives %0d",
               posted[i].name, weight, posted[i].predicted.naf_weight));
      positions = digits.size() > ebits ? digits.size() : ebits;
      for (int k = 0; k < positions - 1; k++)
        if (k >= digits.size() || digits[k] == 0) zero_expected++;
      if (posted[i].predicted.rerun)
        for (int k = 0; k < ebits - 1; k++) if (!exponent[k]) zero_expected++;
    end

    zero_seen = u_toggle.zero_steps - zero_before;
    fw_check(zero_seen == zero_expected && zero_seen >= 4, $sformatf(
             "gate_modexp: %0d zero-digit steps seen, %0d expected from the exponents", zero_seen,
             zero_expected));
    fw_check(u_toggle.steps_cut == cut_before, $sformatf(
             "gate_modexp: %0d steps met by an abort, clear or reset", u_toggle.steps_cut - cut_before));
    fw_check(u_toggle.zero_steps_failed == 0 && u_toggle.other_steps_failed == 0, $sformatf(
             "gate_modexp: mont1 enable high past its tail in %0d zero-digit and %0d other steps",
             u_toggle.zero_steps_failed, u_toggle.other_steps_failed));
    $display("NOTE gate_modexp: %0d zero-digit steps, mont1 clocked in at most %0d cycles of one",
             zero_seen, u_toggle.zero_clocked_max);
    fw_finish("gate_modexp");
  endtask

  // CLEARING OF SECRET STATE
  // Record AW cycle of the job at `index`, from the memory model's AW log
  function longint unsigned power_record_aw(int ring, int index);
    longint unsigned addr = fw_cpl_base[ring] + 64'(16 * index);
    foreach (u_mem.aw_log[i]) if (u_mem.aw_log[i].addr == addr) return u_mem.aw_log[i].cycle;
    return 0;
  endfunction

  // A MODMUL from the non-secure ring after each secret job
  task power_public_after(string where);
    rpk_model_pkg::rpk_job job;
    bit done;
    job = test_random_job(8'(rpk_pkg::OP_MODMUL), 512, 0, 1);
    job.name = {where, " modmul"};
    fw_post(1, job);
    fw_doorbell(1);
    fw_wait_ring(1, TestJobTimeout, done);
    if (done) fw_check_ring(1);
  endtask

  // Runs `make_job` once to learn the timeline, then again with an abort
  // at offsets spread over the job and inside each clear
  task power_abort_sweep(string where, int slot, rpk_key key, int points);
    rpk_model_pkg::rpk_job job;
    longint unsigned doorbell, abort_access, record_aw, length;
    longint unsigned offsets[$];
    longint unsigned clear_mid[3];
    string clear_names[3] = '{"pair", "addinv", "working-half"};
    int dirty_before = u_clear.dirty_checks;
    int checks_before = u_clear.secret_checks;
    int counts[3];
    bit done;

    // Reference run
    foreach (counts[k]) counts[k] = u_clear.clear_count[k];
    u_mem.clear_logs();
    job = power_sweep_job(slot, key);
    key_post(0, job);
    race_write_now(fw_ring_reg(0, FwProd), 32'(fw_prod[0]), doorbell);
    foreach (fw_pending[0][i]) fw_pending[0][i].doorbell_cycle = doorbell;
    fw_wait_ring(0, TestJobTimeout, done);
    if (done) fw_check_ring(0);
    else fw_pending[0].delete();
    record_aw = power_record_aw(0, job.index);
    fw_check(record_aw > doorbell, $sformatf("%s: no record AW in the reference run", where));
    length = record_aw > doorbell ? record_aw - doorbell : 1000;
    for (int k = 0; k < 3; k++) begin
      bit seen = u_clear.clear_count[k] > counts[k] && u_clear.clear_start[k] > doorbell;
      fw_check(seen, $sformatf("%s: no %s clear in the reference run", where, clear_names[k]));
      clear_mid[k] = seen ? (u_clear.clear_start[k] + u_clear.clear_end[k]) / 2 - doorbell : 0;
      if (seen) offsets.push_back(clear_mid[k]);
      $display("NOTE %s: %s clear from %0d to %0d cycles after the doorbell", where, clear_names[k],
               seen ? u_clear.clear_start[k] - doorbell : 0,
               seen ? u_clear.clear_end[k] - doorbell : 0);
    end
    for (int i = 0; i < points; i++) offsets.push_back(1 + (length + 8) * 64'(i) / 64'(points));
    $display("NOTE %s: record AW %0d cycles after the doorbell, %0d abort points", where, length,
             offsets.size());
    power_public_after({where, " reference"});

    // Aborted runs
    foreach (offsets[i]) begin
      rpk_pkg::record_t record;
      test_wait_idle(TestJobTimeout);
      job = power_sweep_job(slot, key);
      job.may_abort = 1;
      job.output_undefined = 1;
      key_post(0, job);
      race_write_now(fw_ring_reg(0, FwProd), 32'(fw_prod[0]), doorbell);
      foreach (fw_pending[0][k]) fw_pending[0][k].doorbell_cycle = doorbell;
      race_write_at(doorbell + offsets[i], fw_ring_reg(0, FwAbort), 32'h1, abort_access);
      race_wait_inactive(0);
      wait_cycles(16);
      record = key_record(job);
      $display("NOTE %s: abort %0d cycles after the doorbell gave %s", where,
               abort_access - doorbell, rpk_model_pkg::status_name(record.status));
      fw_check_ring(0);
      fw_ring_enable(0, 1);
      power_public_after($sformatf("%s abort %0d", where, i));
    end

    fw_check(u_clear.secret_checks - checks_before >= offsets.size(), $sformatf(
             "%s: %0d secret records checked for %0d jobs", where,
             u_clear.secret_checks - checks_before, offsets.size() + 1));
    fw_check(u_clear.dirty_checks == dirty_before, $sformatf(
             "%s: %0d records with secret state left", where, u_clear.dirty_checks - dirty_before));
  endtask

  function rpk_model_pkg::rpk_job power_sweep_job(int slot, rpk_key key);
    if (key == null) return power_sec_job(192, 192);
    return key_random_job(slot, key, 8'h00);
  endfunction

  task test_clear_abort();
    rpk_key keys[$];
    rpk_key rsa;
    logic [7:0] status;

    test_start();
    race_monitor_start();
    u_mem.set_fixed_latency(20);
    fw_ring_setup(0, 3, 1);
    fw_ring_setup(1, 3, 0);
    power_abort_sweep("clear_abort MODEXP_SEC", 0, null, 10);

    keys_read("keys_rsa.txt", keys);
    rsa = keys_find(keys, "rsa1024_0");
    key_load(0, 2, rsa, status);
    fw_check(status == 8'(rpk_pkg::ST_OK), $sformatf("clear_abort: KEY_LOAD status 0x%02h", status));
    power_abort_sweep("clear_abort RSA_CRT_PRIV", 2, rsa, 10);
    race_monitor_on = 0;
    fw_finish("clear_abort");
  endtask

  // Aborts of public jobs must clear the unit buffers too
  task test_clear_abort_public();
    rpk_model_pkg::rpk_job job;
    longint unsigned doorbell, abort_access;
    int checks_before, dirty_before;
    bit done, started;
    logic [31:0] value;

    test_start();
    race_monitor_start();
    u_mem.set_fixed_latency(20);
    fw_ring_setup(1, 3, 0);
    checks_before = u_clear.aborted_checks;
    dirty_before  = u_clear.aborted_dirty;
    for (int i = 0; i < 10; i++) begin
      longint unsigned offset = i < 6 ? 64'(i + 1) : 64'(1500 * (i - 5));
      rpk_pkg::record_t record;

      // A finished job leaves its words in the unit buffers
      fw_post(1, test_random_job(8'(rpk_pkg::OP_MODMUL), 512, 0, 1));
      fw_run(1, TestJobTimeout);
      test_wait_idle(TestJobTimeout);

      job = test_random_job(i % 2 ? 8'(rpk_pkg::OP_MODEXP_PUB) : 8'(rpk_pkg::OP_MODMUL), 1024,
                            128, 1);
      job.may_abort = 1;
      job.output_undefined = 1;
      fw_post(1, job);
      race_write_now(fw_ring_reg(1, FwProd), 32'(fw_prod[1]), doorbell);
      foreach (fw_pending[1][k]) fw_pending[1][k].doorbell_cycle = doorbell;
      race_write_at(doorbell + offset, fw_ring_reg(1, FwAbort), 32'h1, abort_access);
      race_wait_inactive(1);
      wait_cycles(16);

      // An abort ahead of the job's start only disables the ring
      fw_read(fw_ring_reg(1, FwCons), value);
      started = int'(value[9:0]) != job.index;
      record = key_record(job);
      $display("NOTE clear_abort_public: abort %0d cycles after the doorbell, %s", abort_access - doorbell,
               started ? rpk_model_pkg::status_name(record.status) : "before the job started");
      if (started) fw_check_ring(1);
      fw_ring_enable(1, 1);
      if (!started) begin
        fw_wait_ring(1, TestJobTimeout, done);
        if (done) fw_check_ring(1);
      end
    end
    race_monitor_on = 0;
    fw_check(u_clear.aborted_checks > checks_before, "clear_abort_public: no ABORTED record checked");
    fw_check(u_clear.aborted_dirty == dirty_before, $sformatf(
             "clear_abort_public: %0d of %0d ABORTED records left words in the unit buffers",
             u_clear.aborted_dirty - dirty_before, u_clear.aborted_checks - checks_before));
    fw_finish("clear_abort_public");
  endtask

  // A secret job that ends on a bus error must clear as well
  task test_clear_bus_error();
    rpk_model_pkg::rpk_job job;
    int checks_before;

    test_start();
    fw_ring_setup(0, 3, 1);
    fw_ring_setup(1, 3, 0);
    checks_before = u_clear.secret_checks;
    for (int i = 0; i < 4; i++) begin
      power_public_after($sformatf("clear_bus_error %0d", i));
      job = power_sec_job(i < 2 ? 71 : 512, i < 2 ? 71 : 512);
      job.bus_error = 1;
      job.bus_write = 0;
      job.bus_resp = i % 2 ? RespDecerr : RespSlverr;
      u_mem.add_error(job.desc.addr_b, job.desc.addr_b, job.bus_resp, 1, 0);
      key_post(0, job);
      fw_run(0, TestJobTimeout);
      u_mem.clear_errors();
    end
    fw_check(u_clear.secret_checks - checks_before == 4, $sformatf(
             "clear_bus_error: %0d secret records checked, expected 4",
             u_clear.secret_checks - checks_before));
    fw_finish("clear_bus_error");
  endtask

  // APB TRANSFERS AND QUIESCENCE
  // Back-to-back reads keep psel high from one transfer to the next
  bit power_apb_loop_on = 0;
  int power_apb_cycles = 0;  // cycles seen with psel high
  int power_apb_inactive = 0;  // of those, cycles with qactive low

  task power_apb_loop(int reads);
    logic [31:0] value;
    bit slverr;
    for (int i = 0; i < reads && power_apb_loop_on; i++) apb_read(FwRegId, 1, value, slverr);
  endtask

  task power_watch_qactive();
    while (power_apb_loop_on) begin
      @(posedge clk);
      #(2 * DriveSkew);
      if (psel) begin
        power_apb_cycles++;
        if (!qactive) power_apb_inactive++;
      end
    end
  endtask

  task power_apb_burst(int reads, string where);
    power_apb_cycles = 0;
    power_apb_inactive = 0;
    power_apb_loop_on = 1;
    fork
      power_watch_qactive();
    join_none
    wait_cycles(1);
    power_apb_loop(reads);
    power_apb_loop_on = 0;
    @(posedge clk);
    fw_check(power_apb_cycles >= 2 * reads && power_apb_inactive == 0, $sformatf(
             "%s: qactive low in %0d of %0d cycles with psel high", where, power_apb_inactive,
             power_apb_cycles));
  endtask

  task test_qch_psel();
    rpk_model_pkg::rpk_job job;
    bit done;

    test_start();
    wait_cycles(64);

    // Quiet block in Q_STOPPED: qactive follows psel
    power_request(1, "qch_psel idle");
    wait_cycles(PowerGateSettle);
    fw_check(!qactive, "qch_psel: qactive high in Q_STOPPED with no work and psel low");
    power_apb_burst(4, "qch_psel in Q_STOPPED");
    wait_cycles(2);
    fw_check(!qactive, "qch_psel: qactive high after the APB reads in Q_STOPPED");
    power_release("qch_psel idle");

    // A request while psel stays high is denied
    wait_cycles(16);
    power_apb_cycles = 0;
    power_apb_inactive = 0;
    power_apb_loop_on = 1;
    fork
      power_watch_qactive();
      begin
        power_apb_loop(40);
        power_apb_loop_on = 0;
      end
      begin
        wait_cycles(6);
        power_request(0, "qch_psel during APB reads");
      end
    join
    fw_check(power_apb_inactive == 0, $sformatf(
             "qch_psel: qactive low in %0d of %0d cycles with psel high", power_apb_inactive,
             power_apb_cycles));
    power_release("qch_psel during APB reads");

    // Quiet again, then a job
    wait_cycles(16);
    power_request(1, "qch_psel after the reads");
    power_release("qch_psel after the reads");
    fw_ring_setup(0, 3, 1);
    job = test_small_job(200);
    fw_post(0, job);
    fw_run(0, TestJobTimeout);
    fw_finish("qch_psel");
  endtask

  // DOORBELL AROUND A REQUEST
  // A doorbell on an idle ring is swept across the fall of qreqn. Whatever
  // the answer, no read may be issued while qacceptn is low, and the job
  // must run once after the release.
  bit power_watch_reads_on = 0;
  int power_reads_stopped = 0;

  task power_watch_reads();
    while (power_watch_reads_on) begin
      @(posedge clk);
      #(2 * DriveSkew);
      if (rst_n && m_axi_arvalid && !qacceptn) power_reads_stopped++;
    end
  endtask

  task test_qch_doorbell();
    rpk_model_pkg::rpk_job job;
    int answers[2] = '{0, 0};

    test_start();
    u_mem.set_fixed_latency(4);
    fw_ring_setup(0, 4, 1);
    power_watch_reads_on = 1;
    fork
      power_watch_reads();
    join_none

    for (int offset = -6; offset <= 10; offset++) begin
      string where = $sformatf("qch_doorbell offset %0d", offset);
      bit accepted = 0;
      bit done;
      test_wait_idle(TestJobTimeout);
      wait_cycles(40);
      fw_clear_logs(where);
      job = test_small_job(64);
      job.name = where;
      fw_post(0, job);
      fork
        begin
          if (offset < 0) begin
            fw_doorbell(0);
            wait_cycles(-offset);
          end
          u_qch.request(accepted);
        end
        begin
          if (offset >= 0) begin
            while (qreqn) @(posedge clk);
            wait_cycles(offset);
            fw_doorbell(0);
          end
        end
      join
      answers[accepted]++;

      if (accepted) begin
        wait_cycles(64);
        fw_check(u_mem.ar_log.size() == 0, $sformatf(
                 "%s: %0d reads issued in Q_STOPPED", where, u_mem.ar_log.size()));
        fw_check(qactive, {where, ": qactive low in Q_STOPPED with a doorbell waiting"});
      end
      $display("NOTE %s: request %s, %0d reads before the release", where,
               accepted ? "accepted" : "denied", u_mem.ar_log.size());
      power_release(where);
      fw_wait_ring(0, TestJobTimeout, done);
      test_wait_idle(TestJobTimeout);
      race_once(0, job.index, where);
      if (done) fw_check_ring(0);
      else fw_pending[0].delete();
    end
    power_watch_reads_on = 0;
    fw_check(power_reads_stopped == 0, $sformatf(
             "qch_doorbell: ARVALID high in %0d cycles with qacceptn low", power_reads_stopped));
    fw_check(answers[0] > 0 && answers[1] > 0, $sformatf(
             "qch_doorbell: %0d denials and %0d accepts, the sweep must see both", answers[0],
             answers[1]));
    u_mem.set_latency(1, 16);
    fw_finish("qch_doorbell");
  endtask

  // DESIGN CLOCK STOPPED IN Q_STOPPED
  task power_clock_stop(int cycles, string where);
    int changes;
    string first;
    design_clock_stop();
    design_clock_hold(cycles, changes, first);
    fw_check(changes == 0, $sformatf("%s: %0d output port changes with the design clock stopped, first %s",
                                     where, changes, first));
    design_clock_start();
  endtask

  // PROD, CONS and ACTIVE of a ring whose jobs must wait in Q_STOPPED
  task power_ring_waiting(int ring, int cons, string where);
    fw_read_expect(fw_ring_reg(ring, FwProd), fw_secure[ring], 0, 32'(fw_prod[ring]), 32'h3ff,
                   $sformatf("%s: ring %0d PROD", where, ring));
    fw_read_expect(fw_ring_reg(ring, FwCons), fw_secure[ring], 0, 32'(cons), 32'h3ff,
                   $sformatf("%s: ring %0d CONS", where, ring));
    fw_read_expect(fw_ring_reg(ring, FwRingStatus), fw_secure[ring], 0, 32'h0, 32'h1,
                   $sformatf("%s: ring %0d RING_STATUS.ACTIVE", where, ring));
  endtask

  task test_qch_clock_stop();
    rpk_key rsa_keys[$], exp_keys[$];
    rpk_key rsa, exp_key;
    logic [7:0] status;
    logic [7:0] blind_verify;
    longint unsigned edges[rpk_pkg::NumGates];
    int cons[2];
    string moved;
    bit done;

    key_setup();
    u_mem.set_latency(1, 16);
    keys_read("keys_rsa.txt", rsa_keys);
    keys_read("keys_exp.txt", exp_keys);
    rsa = keys_find(rsa_keys, "rsa576_0");
    exp_key = keys_find(exp_keys, "exp300_0");
    blind_verify = '0;
    blind_verify[rpk_pkg::FlagBlind] = 1;
    blind_verify[rpk_pkg::FlagVerify] = 1;

    // Key slots
    key_load(0, 2, rsa, status);
    fw_check(status == 8'(rpk_pkg::ST_OK), $sformatf("qch_clock_stop: RSA KEY_LOAD status 0x%02h",
                                                     status));
    key_load(0, 5, exp_key, status);
    fw_check(status == 8'(rpk_pkg::ST_OK), $sformatf("qch_clock_stop: EXP KEY_LOAD status 0x%02h",
                                                     status));

    // Granted request on an idle block
    test_wait_idle(TestJobTimeout);
    wait_cycles(64);
    fw_clear_logs("qch_clock_stop");
    power_request(1, "qch_clock_stop");
    wait_cycles(PowerGateSettle);
    power_gate_snapshot(edges);
    fw_check(!qactive, "qch_clock_stop: qactive high in Q_STOPPED before the doorbells");

    // Jobs on two rings, recorded but not started
    for (int ring = 0; ring < 2; ring++) cons[ring] = fw_prod[ring];
    key_post(0, key_random_job(2, rsa, blind_verify));
    key_post(0, key_random_job(5, exp_key, 8'h00));
    fw_post(1, test_random_job(8'(rpk_pkg::OP_MODMUL), 512, 0, 1));
    fw_post(1, test_random_job(8'(rpk_pkg::OP_MODEXP_PUB), 256, 64, 1));
    fw_doorbell(0);
    fw_doorbell(1);
    for (int ring = 0; ring < 2; ring++) power_ring_waiting(ring, cons[ring], "qch_clock_stop");
    wait_cycles(16);
    fw_check(qactive, "qch_clock_stop: qactive low in Q_STOPPED with doorbells waiting");

    // Clock stopped, then running again in Q_STOPPED
    power_clock_stop(PowerClockStopCycles, "qch_clock_stop");
    fw_check(!qacceptn && !qdeny && qactive, $sformatf(
             "qch_clock_stop: qacceptn %0d qdeny %0d qactive %0d after the clock stop, expected 0 0 1",
             qacceptn, qdeny, qactive));
    wait_cycles(32);
    fw_check(u_mem.ar_log.size() == 0 && u_mem.aw_log.size() == 0, $sformatf(
             "qch_clock_stop: %0d reads and %0d writes in Q_STOPPED", u_mem.ar_log.size(),
             u_mem.aw_log.size()));
    for (int ring = 0; ring < 2; ring++) power_ring_waiting(ring, cons[ring], "qch_clock_stop restart");
    moved = power_gates_moved(edges);
    fw_check(moved == "", {"qch_clock_stop: gated clocks ran in Q_STOPPED:", moved});

    // Every waiting job after the exit
    power_release("qch_clock_stop");
    for (int ring = 0; ring < 2; ring++) begin
      fw_wait_ring(ring, TestJobTimeout, done);
      if (done) fw_check_ring(ring);
      else fw_pending[ring].delete();
    end

    // The slots after the stop
    test_wait_idle(TestJobTimeout);
    key_check_vault(2, rsa, "qch_clock_stop after the stop");
    key_check_vault(5, exp_key, "qch_clock_stop after the stop");
    key_use(0, 2, 8'h00);
    key_use(0, 2, blind_verify);
    key_use(0, 5, 8'h00);

    // A stop with nothing waiting keeps qactive low
    test_wait_idle(TestJobTimeout);
    wait_cycles(64);
    power_request(1, "qch_clock_stop idle");
    wait_cycles(PowerGateSettle);
    power_clock_stop(PowerStopCycles, "qch_clock_stop idle");
    fw_check(!qactive && !qacceptn && !qdeny, $sformatf(
             "qch_clock_stop idle: qacceptn %0d qdeny %0d qactive %0d after the clock stop, expected 0 0 0",
             qacceptn, qdeny, qactive));
    wait_cycles(8);
    power_release("qch_clock_stop idle");
    key_use(0, 5, 8'h00);
    fw_post(1, test_random_job(8'(rpk_pkg::OP_MODMUL), 256, 0, 1));
    fw_run(1, TestJobTimeout);
    fw_finish("qch_clock_stop");
  endtask

  // DOORBELL IN THE Q_REQUEST CYCLE
  // Ports sampled each cycle after the drive skew, as the race monitor does
  typedef struct {
    longint unsigned cycle;
    bit qreqn;
    bit qacceptn;
    bit qdeny;
    bit qactive;
    bit psel;
    bit axi_valid;  // ARVALID, AWVALID or WVALID
  } power_sample_t;

  power_sample_t power_log[$];
  bit power_log_on = 0;
  int power_race_answers[2] = '{0, 0};  // denials, accepts
  int power_race_job_first = 0;  // denials by a job opened ahead of Q_REQUEST

  task power_log_ports();
    while (power_log_on) begin
      power_sample_t x;
      @(posedge clk);
      #(2 * DriveSkew);
      x.cycle = cycle_count;
      x.qreqn = qreqn;
      x.qacceptn = qacceptn;
      x.qdeny = qdeny;
      x.qactive = qactive;
      x.psel = psel;
      x.axi_valid = m_axi_arvalid || m_axi_awvalid || m_axi_wvalid;
      power_log.push_back(x);
    end
  endtask

  // First logged cycle from `from` on with the block's answer to a request
  function longint unsigned power_answer_cycle(longint unsigned from);
    foreach (power_log[i])
    if (power_log[i].cycle >= from && (!power_log[i].qacceptn || power_log[i].qdeny))
      return power_log[i].cycle;
    return 0;
  endfunction

  // First logged cycle after `from` in Q_RUN again
  function longint unsigned power_run_cycle(longint unsigned from);
    foreach (power_log[i])
    if (power_log[i].cycle > from && power_log[i].qacceptn && !power_log[i].qdeny)
      return power_log[i].cycle;
    return 0;
  endfunction

  task power_wait_cycle(longint unsigned target);
    @(posedge clk);
    #(DriveSkew / 2);
    while (cycle_now() < target) begin
      @(posedge clk);
      #(DriveSkew / 2);
    end
  endtask

  // One doorbell whose access phase is `offset` cycles from the Q_REQUEST
  // cycle q. A doorbell in q or q + 1 has psel high in q, so the block is
  // not quiet and must deny. From q + 2 on it finds Q_STOPPED, and in q - 1
  // its job cannot open before q, where no job starts, so the block must
  // accept. Earlier doorbells are denied if their job opened before q and
  // accepted otherwise.
  task power_race_point(int offset);
    string where = $sformatf("qch_request_race offset %0d", offset);
    rpk_model_pkg::rpk_job job;
    longint unsigned request, access, answer, q, fetch, run, release_cycle, record_b;
    longint unsigned edges[rpk_pkg::NumGates];
    longint unsigned desc_addr;
    int landed, stray, active_missing, active_stray;
    bit accepted, expect_deny, expect_accept, done;
    string moved, first_missing, first_stray;

    test_wait_idle(TestJobTimeout);
    wait_cycles(40);
    race_clear_logs(where);
    job = test_small_job(64);
    job.name = where;
    fw_post(0, job);
    desc_addr = fw_desc_base[0] + 64'(64 * job.index);
    power_log.delete();

    // qreqn low from cycle `request`, the doorbell aimed at Q_REQUEST plus offset
    request = cycle_now() + 16;
    fork
      begin
        power_wait_cycle(request);
        drive_slot();
        u_qch.request_now(accepted);
      end
      race_write_at(request + PowerRequestDelay + 64'(offset), fw_ring_reg(0, FwProd),
                    32'(fw_prod[0]), access);
    join
    foreach (fw_pending[0][i]) fw_pending[0][i].doorbell_cycle = access;
    power_gate_snapshot(edges);

    answer = power_answer_cycle(request);
    q = answer - 1;
    landed = int'(access) - int'(q);
    fw_check(answer != 0 && q == request + PowerRequestDelay, $sformatf(
             "%s: answer in cycle %0d, qreqn low from cycle %0d, expected Q_REQUEST %0d cycles after it",
             where, answer, request, PowerRequestDelay));
    fw_check(landed == offset, $sformatf("%s: doorbell access phase %0d cycles from Q_REQUEST",
                                         where, landed));

    expect_deny = landed == 0 || landed == 1;
    expect_accept = landed == -1 || landed >= 2;
    fw_check(!(expect_deny && accepted), $sformatf(
             "%s: request accepted with the doorbell's psel high in the Q_REQUEST cycle", where));
    fw_check(!(expect_accept && !accepted), $sformatf(
             "%s: request denied, the doorbell %s", where,
             landed == -1 ? "ended one cycle before Q_REQUEST, too late to open its job" :
                            "came after the Q_REQUEST cycle"));
    power_race_answers[accepted]++;
    if (!accepted && landed <= -2) power_race_job_first++;

    // Accepted: the job waits, nothing is started or fetched
    if (accepted) begin
      wait_cycles(64);
      fw_read_expect(fw_ring_reg(0, FwCons), 1, 0, 32'(job.index), 32'h3ff,
                     {where, ": CONS in Q_STOPPED"});
      fw_read_expect(fw_ring_reg(0, FwRingStatus), 1, 0, 32'h0, 32'h1,
                     {where, ": RING_STATUS.ACTIVE in Q_STOPPED"});
      moved = power_gates_moved(edges);
      fw_check(moved == "", {where, ": gated clocks ran in Q_STOPPED:", moved});
    end else begin
      wait_cycles(32);
    end
    release_cycle = cycle_now();
    power_release(where);
    fw_wait_ring(0, TestJobTimeout, done);
    test_wait_idle(TestJobTimeout);
    race_once(0, job.index, where);
    if (done) fw_check_ring(0);
    else fw_pending[0].delete();

    // The fetch against the answer
    fetch = 0;
    foreach (u_mem.ar_log[i]) if (u_mem.ar_log[i].addr == desc_addr) fetch = u_mem.ar_log[i].cycle;
    run = power_run_cycle(answer);
    if (accepted)
      fw_check(fetch > run && run > release_cycle, $sformatf(
               "%s: accepted, descriptor fetched in cycle %0d, back in Q_RUN in cycle %0d", where,
               fetch, run));
    else
      fw_check(fetch > 0 && fetch < release_cycle, $sformatf(
               "%s: denied, descriptor fetched in cycle %0d, request released in cycle %0d", where,
               fetch, release_cycle));

    // No transfer while stopped. qactive follows psel alone before the
    // doorbell's setup phase and once CONS has advanced, and is high from the
    // one to the other. CONS advances at the end of the cycle after the
    // record's write response, so that cycle still counts as busy.
    record_b = race_record_b(0, job.index);
    stray = 0;
    active_missing = 0;
    active_stray = 0;
    first_missing = "";
    first_stray = "";
    foreach (power_log[i]) begin
      power_sample_t x = power_log[i];
      bit busy = x.cycle + 1 >= access && x.cycle <= record_b + 1;
      if (x.axi_valid && !x.qacceptn) stray++;
      if (!busy && x.qactive != x.psel) begin
        if (active_stray == 0)
          first_stray = $sformatf("first in cycle %0d with qactive %0d psel %0d", x.cycle,
                                  x.qactive, x.psel);
        active_stray++;
      end
      if (busy && !x.qactive) begin
        if (active_missing == 0) first_missing = $sformatf("first in cycle %0d", x.cycle);
        active_missing++;
      end
    end
    fw_check(stray == 0, $sformatf("%s: AXI valid in %0d cycles with qacceptn low", where, stray));
    fw_check(active_stray == 0, $sformatf(
             "%s: qactive differs from psel in %0d cycles with no work and no job, %s (doorbell %0d, record response %0d)",
             where, active_stray, first_stray, access, record_b));
    fw_check(active_missing == 0, $sformatf(
             "%s: qactive low in %0d cycles from the doorbell to the record's response, %s", where,
             active_missing, first_missing));
    $display("NOTE %s: qreqn low in cycle %0d, Q_REQUEST %0d, doorbell %0d, %s, descriptor AR %0d cycles from Q_REQUEST",
             where, request, q, access, accepted ? "accepted" : "denied", longint'(fetch - q));
  endtask

  task test_qch_request_race();
    test_start();
    race_monitor_start();
    u_mem.set_fixed_latency(4);
    fw_ring_setup(0, 4, 1);
    power_log_on = 1;
    fork
      power_log_ports();
    join_none

    for (int offset = -7; offset <= 4; offset++) power_race_point(offset);

    power_log_on = 0;
    race_monitor_on = 0;
    fw_check(power_race_answers[0] > 0 && power_race_answers[1] > 0, $sformatf(
             "qch_request_race: %0d denials and %0d accepts, the sweep must reach both",
             power_race_answers[0], power_race_answers[1]));
    fw_check(power_race_job_first > 0,
             "qch_request_race: no denial by a job opened ahead of Q_REQUEST");
    $display("NOTE qch_request_race: %0d denials, %0d of them by a job opened ahead of Q_REQUEST, %0d accepts",
             power_race_answers[0], power_race_job_first, power_race_answers[1]);
    u_mem.set_latency(1, 16);
    fw_finish("qch_request_race");
  endtask

  // RING REGISTERS IN Q_STOPPED
  // Samples qactive after the APB transfer and the register it moved
  task power_expect_qactive(bit expected, string where);
    wait_cycles(4);
    fw_check(qactive == expected, $sformatf("%s: qactive %0d, expected %0d", where, qactive,
                                            expected));
  endtask

  task test_qch_ring_stopped();
    rpk_model_pkg::rpk_job job, other;
    longint unsigned edges[rpk_pkg::NumGates];
    string moved;
    bit done;

    test_start();
    fw_ring_setup(0, 3, 1);
    fw_ring_setup(1, 3, 0);
    wait_cycles(64);
    fw_clear_logs("qch_ring_stopped");
    power_request(1, "qch_ring_stopped idle");
    wait_cycles(PowerGateSettle);
    power_gate_snapshot(edges);

    // A doorbell and then an abort of its ring, which has no running job
    job = test_small_job(200);
    job.name = "qch_ring_stopped_aborted_ring";
    fw_post(0, job);
    fw_doorbell(0);
    power_expect_qactive(1, "qch_ring_stopped doorbell");
    fw_write(fw_ring_reg(0, FwAbort), 32'h1);
    power_expect_qactive(0, "qch_ring_stopped abort of the only ring with work");
    fw_read_expect(fw_ring_reg(0, FwCtrl), 1, 0, 32'h2, 32'h3,
                   "qch_ring_stopped: CTRL after the abort");
    fw_read_expect(fw_ring_reg(0, FwProd), 1, 0, 32'(fw_prod[0]), 32'h3ff,
                   "qch_ring_stopped: PROD after the abort");
    fw_read_expect(fw_ring_reg(0, FwCons), 1, 0, 32'(job.index), 32'h3ff,
                   "qch_ring_stopped: CONS after the abort");
    fw_read_expect(fw_ring_reg(0, FwRingStatus), 1, 0, 32'h0, 32'h1,
                   "qch_ring_stopped: ACTIVE after the abort");

    // Ring 1 set up again with a new size, and given work
    fw_ring_setup(1, 4, 0);
    other = test_small_job(64);
    other.name = "qch_ring_stopped_new_size";
    fw_post(1, other);
    fw_doorbell(1);
    power_expect_qactive(1, "qch_ring_stopped doorbell on the new ring");
    wait_cycles(PowerStopCycles);
    fw_check(!qacceptn && !qdeny, "qch_ring_stopped: left Q_STOPPED with qreqn low");
    fw_check(u_mem.ar_log.size() == 0 && u_mem.aw_log.size() == 0, $sformatf(
             "qch_ring_stopped: %0d reads and %0d writes issued in Q_STOPPED", u_mem.ar_log.size(),
             u_mem.aw_log.size()));
    moved = power_gates_moved(edges);
    fw_check(moved == "", {"qch_ring_stopped: gated clocks ran in Q_STOPPED:", moved});

    // After the release only the enabled ring runs
    power_release("qch_ring_stopped first stop");
    fw_wait_ring(1, TestJobTimeout, done);
    if (done) fw_check_ring(1);
    test_wait_idle(TestJobTimeout);
    wait_cycles(200);
    fw_check(fw_reads_in(fw_desc_base[0] + 64'(64 * job.index), 64) == 0,
             "qch_ring_stopped: the aborted ring's descriptor was fetched while it was disabled");
    fw_read_expect(fw_ring_reg(1, FwIrqStatus), 0, 0, 32'h1, 32'h3,
                   "qch_ring_stopped: DONE of the new ring");

    // A second stop: W1C of DONE and ENABLE of the aborted ring
    wait_cycles(64);
    power_request(1, "qch_ring_stopped second stop");
    fw_check(irq_w, "qch_ring_stopped: irq low with DONE set and enabled");
    fw_write(fw_ring_reg(1, FwIrqStatus), 32'h1, 0);
    wait_cycles(4);
    fw_check(!irq_w, "qch_ring_stopped: irq high after the W1C in Q_STOPPED");
    fw_read_expect(fw_ring_reg(1, FwIrqStatus), 0, 0, 32'h0, 32'h3,
                   "qch_ring_stopped: IRQ_STATUS after the W1C in Q_STOPPED");
    fw_ring_enable(0, 1);
    power_expect_qactive(1, "qch_ring_stopped ENABLE of a ring with work");
    wait_cycles(100);
    fw_check(fw_reads_in(fw_desc_base[0] + 64'(64 * job.index), 64) == 0,
             "qch_ring_stopped: a descriptor was fetched in Q_STOPPED");
    power_release("qch_ring_stopped second stop");
    fw_wait_ring(0, TestJobTimeout, done);
    if (done) fw_check_ring(0);
    test_wait_idle(TestJobTimeout);
    race_once(0, job.index, "qch_ring_stopped");
    race_once(1, other.index, "qch_ring_stopped");
    fw_finish("qch_ring_stopped");
  endtask

  // REQUEST AGAINST THE END OF A JOB
  // The Q_REQUEST cycle is aimed at `aim` cycles after the doorbell's access
  // phase, with no APB transfer in between. Returns the doorbell's cycle, the
  // Q_REQUEST cycle, the record's write response and the answer.
  task power_end_point(longint unsigned aim, output longint unsigned doorbell,
                       output longint unsigned q, output longint unsigned response,
                       output bit accepted);
    rpk_model_pkg::rpk_job job;
    longint unsigned request, answer;
    int stray;
    bit done;

    test_wait_idle(TestJobTimeout);
    fw_write(fw_ring_reg(0, FwIrqStatus), 32'h3);
    wait_cycles(40);
    race_clear_logs("qch_end_race");

    // Fixed offsets keep the job's length, which the aim is taken from
    job = test_dma_job(64, 8, 8, 8, 8, 0);
    job.name = "qch_end_race";
    fw_post(0, job);
    job.doorbell_cycle = cycle_now();
    power_log.delete();
    race_write_now(fw_ring_reg(0, FwProd), 32'(fw_prod[0]), doorbell);
    request = doorbell + aim - PowerRequestDelay;
    power_wait_cycle(request);
    drive_slot();
    u_qch.request_now(accepted);
    answer = power_answer_cycle(request);
    q = answer - 1;
    fw_check(answer != 0 && q == request + PowerRequestDelay, $sformatf(
             "qch_end_race: answer in cycle %0d, qreqn low from cycle %0d", answer, request));
    if (accepted) begin
      wait_cycles(32);
      stray = 0;
      foreach (power_log[i]) if (power_log[i].axi_valid && !power_log[i].qacceptn) stray++;
      fw_check(stray == 0, $sformatf("qch_end_race: AXI valid in %0d cycles with qacceptn low",
                                     stray));
    end
    power_release("qch_end_race");
    fw_wait_ring(0, TestJobTimeout, done);
    wait_cycles(8);
    response = race_record_b(0, job.index);
    if (done) fw_check_ring(0);
    else fw_pending[0].delete();
  endtask

  task test_qch_end_race();
    longint unsigned doorbell, q, response, aim, rise;
    bit accepted;
    int seen[7];
    int answers[2] = '{0, 0};

    test_start();
    race_monitor_start();
    u_mem.set_fixed_latency(4);
    fw_ring_setup(0, 4, 1);
    power_log_on = 1;
    fork
      power_log_ports();
    join_none

    // Reference: a request long after the job, then the CONS update from irq
    power_end_point(4_000, doorbell, q, response, accepted);
    rise = race_irq_rises.size() != 0 ? race_irq_rises[0] : 0;
    race_calibrate(0);
    race_irq_rises = {rise};
    aim = race_event_cycle(response) - doorbell;
    fw_check(accepted && q > response, "qch_end_race: request after the job denied");
    $display("NOTE qch_end_race: CONS update %0d cycles after the doorbell", aim);

    // Q_REQUEST from 3 cycles before to 3 cycles after the CONS update. Up to
    // that cycle the job is open and the block must deny, and from the next
    // it is quiet and must accept.
    seen = '{default: 0};
    for (int attempt = 0; attempt < 35; attempt++) begin
      string where;
      longint relative;
      int delta = attempt % 7 - 3;
      if (attempt >= 7 && seen[delta+3] != 0) continue;
      power_end_point(aim + 64'(delta), doorbell, q, response, accepted);
      relative = longint'(q) - longint'(race_event_cycle(response));
      if (relative >= -3 && relative <= 3) seen[int'(relative)+3]++;
      answers[accepted]++;
      where = $sformatf("qch_end_race: Q_REQUEST %0d cycles from the CONS update", relative);
      $display("NOTE %s: accepted %0d", where, accepted);
      if (relative <= 0) fw_check(!accepted, {where, ": request accepted with the job open"});
      else fw_check(accepted, {where, ": request denied with no job open"});
    end
    for (int k = 0; k < 7; k++)
    fw_check(seen[k] != 0, $sformatf(
             "qch_end_race: no run placed Q_REQUEST %0d cycles from the CONS update", k - 3));
    $display("NOTE qch_end_race: %0d denials and %0d accepts", answers[0], answers[1]);

    power_log_on = 0;
    race_monitor_on = 0;
    u_mem.set_latency(1, 16);
    fw_finish("qch_end_race");
  endtask

endclass

// DISPATCH
task automatic run_test_power(input string name, output bit found);
  rpk_tests_power tests = new();
  found = 1;
  case (name)
    "qch": tests.test_qch();
    "reset_ports": tests.test_reset_ports();
    "reset_one_edge": tests.test_reset_one_edge();
    "reset_round_robin": tests.test_reset_round_robin();
    "idle_all": tests.test_idle_all();
    "gate_modexp": tests.test_gate_modexp();
    "clear_abort": tests.test_clear_abort();
    "clear_abort_public": tests.test_clear_abort_public();
    "clear_bus_error": tests.test_clear_bus_error();
    "qch_psel": tests.test_qch_psel();
    "qch_doorbell": tests.test_qch_doorbell();
    "qch_clock_stop": tests.test_qch_clock_stop();
    "qch_request_race": tests.test_qch_request_race();
    "qch_ring_stopped": tests.test_qch_ring_stopped();
    "qch_end_race": tests.test_qch_end_race();
    default: found = 0;
  endcase
endtask
