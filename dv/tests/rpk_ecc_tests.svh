// LIMITS OF THE TESTS
localparam longint unsigned EccCycleTarget[EccCurves] = '{340_000, 660_000, 230_000};
localparam int EccBudgetLatency = 100;
localparam int EccCtLatency = 20;
localparam int EccCtJobs = 200;
localparam int EccCtShards = 8;
localparam int EccPickTimeout = 200_000;  // cycles for one part of ecc_reset_round_robin

class rpk_ecc_tests extends rpk_ecc_fw;

  // CURVE OF A TEST
  // BITS names the curve by its field size: 256, 384, or 255 for Ed25519
  function int test_curve();
    case (tb_bits)
      384: return EccP384;
      255: return EccEd25519;
      default: return EccP256;
    endcase
  endfunction

  function string test_tag(string base);
    return $sformatf("%s_%0d", base, tb_bits == 0 ? 256 : tb_bits);
  endfunction

  // One job alone on ring 0, with the TRNG log of that job
  task test_one(rpk_ecc_job job, longint unsigned timeout = EccJobTimeout);
    ecc_run_one(0, job, timeout);
  endtask

  // BASIC JOBS
  task test_basic();
    int curve = test_curve();
    string tag = test_tag("basic");
    rpk_model_pkg::byte_q_t k, p, q, g, neg;
    logic [7:0] mul_flags[$] = '{
        8'h00,
        EccBase,
        EccBlind,
        EccVerify,
        EccBlind | EccVerify | EccBase
    };

    ecc_setup(4 * EccJobTimeout * 64'(mul_flags.size() + 4));
    ecc_generator(curve, g);

    foreach (mul_flags[i]) begin
      ecc_random_scalar(curve, k);
      ecc_random_point(curve, p);
      test_one(
          ecc_mul(
          curve, mul_flags[i], k, p, $sformatf("%s_mul_%s", tag, ecc_flags_name(mul_flags[i])), i));
    end

    ecc_random_point(curve, p);
    ecc_random_point(curve, q);
    test_one(ecc_add(curve, p, q, {tag, "_add"}, 3));
    test_one(ecc_add(curve, p, p, {tag, "_add_double"}));
    ecc_neg(curve, g, neg);
    test_one(ecc_add(curve, g, neg, {tag, "_add_inverse"}));
    test_one(ecc_check(curve, p, {tag, "_check"}, 5));
    test_one(ecc_check(curve, g, {tag, "_check_g"}));
    ecc_finish(tag);
  endtask

  // RANDOM JOBS ON FOUR RINGS
  // Every opcode, curve and flag set, with random memory latency and
  // backpressure and a TRNG that offers a word in half the cycles. BITS
  // gives the number of rounds.
  function rpk_ecc_job test_random_job(int number, bit allow_mul);
    rpk_model_pkg::byte_q_t k, p, q;
    int curve = $urandom_range(EccCurves - 1);
    int choice = allow_mul ? 2 : $urandom_range(1);
    string name = $sformatf("random_%0d", number);
    int offset = $urandom_range(15);
    ecc_random_point(curve, p);
    case (choice)
      0: begin
        ecc_random_point(curve, q);
        if ($urandom_range(4) == 0) q = p;
        return ecc_add(curve, p, q, name, offset);
      end
      1: return ecc_check(curve, p, name, offset);
      default: begin
        ecc_random_scalar(curve, k);
        return ecc_mul(curve, 8'($urandom_range(7)), k, p, name, offset);
      end
    endcase
  endfunction

  task test_random();
    int rounds = (tb_bits > 0) ? tb_bits : 2;
    int number = 0;

    ecc_setup(EccJobTimeout * 64'(4 * rounds + 4));
    u_mem.set_latency(1, 40);
    u_mem.set_backpressure(25);
    u_trng.set_rate(50);

    // Each round gives every ring one multiplication among cheaper jobs
    for (int round = 0; round < rounds; round++) begin
      bit done;
      for (int ring = 0; ring < rpk_pkg::NumRings; ring++) begin
        int jobs = 2 + $urandom_range(3);
        int mul_at = $urandom_range(jobs - 1);
        for (int j = 0; j < jobs; j++) ecc_post(ring, test_random_job(number++, j == mul_at));
      end
      for (int ring = 0; ring < rpk_pkg::NumRings; ring++) ecc_doorbell(ring);
      for (int ring = 0; ring < rpk_pkg::NumRings; ring++) begin
        ecc_wait(ring, EccJobTimeout * 64'(6 * rpk_pkg::NumRings), done);
        if (!done) begin
          ecc_finish("random");
          return;
        end
      end
      // The TRNG count of a ring covers the jobs of every ring, so it is
      // checked over the round instead
      test_check_round();
    end
    ecc_finish("random");
  endtask

  // Ring of the job whose descriptor, operand, output or record holds the
  // byte, or -1
  function int test_ring_of(longint unsigned addr, rpk_ecc_job jobs[$]);
    foreach (jobs[i]) begin
      rpk_ecc_job job = jobs[i];
      longint unsigned desc = fw_desc_base[job.ring] + 64'(64 * job.index);
      longint unsigned record = fw_cpl_base[job.ring] + 64'(16 * job.index);
      if (addr >= desc && addr < desc + 64) return job.ring;
      if (addr >= record && addr < record + 16) return job.ring;
      if (test_in(
              addr, job.desc.addr_a, job.desc.len_a
          ) || test_in(
              addr, job.desc.addr_b, job.desc.len_b
          ) || test_in(
              addr, job.desc.addr_n, job.desc.len_n
          ) || test_in(
              addr, job.desc.addr_out, job.desc.len_out
          ))
        return job.ring;
    end
    return -1;
  endfunction

  function bit test_in(longint unsigned addr, longint unsigned base, int len);
    return len > 0 && addr >= (base & ~64'hf) && addr < base + 64'(len);
  endfunction

  // Every request carries the security of its ring in AxPROT[1]
  function void test_check_prot(rpk_ecc_job jobs[$], string where);
    int bad = 0;
    int unknown = 0;
    foreach (u_mem.ar_log[i]) begin
      int ring = test_ring_of(u_mem.ar_log[i].addr, jobs);
      if (ring < 0) unknown++;
      else if (u_mem.ar_log[i].prot != (fw_secure[ring] ? 0 : 2)) bad++;
    end
    foreach (u_mem.aw_log[i]) begin
      int ring = test_ring_of(u_mem.aw_log[i].addr, jobs);
      if (ring < 0) unknown++;
      else if (u_mem.aw_log[i].prot != (fw_secure[ring] ? 0 : 2)) bad++;
    end
    fw_check(
        bad == 0 && unknown == 0, $sformatf(
        "%s: %0d requests with the wrong AxPROT, %0d at no address of a job", where, bad, unknown));
  endfunction

  function void test_check_round();
    int taken = u_trng.words_taken.size() - ecc_trng_before[0];
    int expected = 0;
    bit known = 1;
    rpk_ecc_job jobs[$];
    for (int ring = 0; ring < rpk_pkg::NumRings; ring++) begin
      while (fw_pending[ring].size() != 0) begin
        rpk_ecc_job job;
        rpk_model_pkg::byte_q_t bytes;
        void'($cast(job, fw_pending[ring].pop_front()));
        jobs.push_back(job);
        fw_mem_read(fw_cpl_base[ring] + 64'(16 * job.index), 16, bytes);
        ecc_check_record(job, rpk_model_pkg::record_from_bytes(bytes),
                         cycle_now() - job.doorbell_cycle);
        if (job.record.status == job.predicted.status) expected += job.trng_expected;
        else known = 0;
      end
    end
    if (known)
      fw_check(taken == expected, $sformatf(
               "random round: %0d TRNG words taken, the jobs take %0d", taken, expected));
    test_check_prot(jobs, "random round");
    fw_clear_logs("random round");
  endfunction

  // CONSTANT TIME
  // A shard runs EccCtJobs / EccCtShards jobs of one curve and flag set.
  // Byte offsets change the number of AXI beats, so the layout is fixed.
  task test_constant_time(bit blind);
    int curve = test_curve();
    int shard = int'(tb_seed % EccCtShards);
    int count = EccCtJobs / EccCtShards;
    logic [7:0] flags = blind ? (EccBlind | EccVerify) : EccVerify;
    string op = blind ? "EC_MUL_BLIND_VERIFY" : "EC_MUL_VERIFY";
    string where = $sformatf(
        "constant_time_%s_%s_shard%0d", blind ? "blind" : "plain", ecc_curve_name(curve), shard
    );
    longint unsigned first[4];
    longint unsigned figures[4];
    int jobs = 0;
    int differ = 0;
    string requests;
    string first_requests;

    ecc_setup(EccJobTimeout * 64'(count + 2));
    u_mem.set_fixed_latency(EccCtLatency);
    for (int i = 0; i < count; i++) begin
      rpk_model_pkg::byte_q_t k, p;
      rpk_ecc_job job;
      ecc_random_scalar(curve, k);
      ecc_random_point(curve, p);
      job = ecc_mul(curve, flags, k, p, $sformatf("ct_%0d_%0d", shard, i));
      fw_clear_logs(job.name);
      test_one(job);
      if (!job.checked || job.record.status != 8'(rpk_pkg::ST_OK) &&
          job.record.status != 8'(rpk_pkg::ST_POINT_INFINITY))
        continue;
      figures = '{
          64'(job.record.cycles),
          64'(job.record.products0),
          64'(job.record.products1),
          ecc_doorbell_to_record(job)
      };
      requests = test_axi_sequence(job);
      if (jobs == 0) begin
        first = figures;
        first_requests = requests;
      end else begin
        tb_check_count++;
        if (job.record.status == 8'(rpk_pkg::ST_OK) && requests != first_requests) begin
          differ++;
          tb_error($sformatf("%s: AXI requests %s, first job %s", job.name, requests, first_requests
                   ));
        end
        if (figures != first) begin
          differ++;
          tb_error($sformatf(
                   "%s: cycles %0d p0 %0d p1 %0d doorbell %0d, first job %0d %0d %0d %0d",
                   job.name,
                   figures[0],
                   figures[1],
                   figures[2],
                   figures[3],
                   first[0],
                   first[1],
                   first[2],
                   first[3]
                   ));
        end
      end
      jobs++;
    end
    fw_check(jobs == count, $sformatf("%s: %0d of %0d jobs completed", where, jobs, count));
    $display(
        "CONSTANT_TIME op=%s bits=%0d shard=%0d jobs=%0d cycles=%0d p0=%0d p1=%0d doorbell=%0d result=%s",
        op, tb_bits == 0 ? 256 : tb_bits, shard, jobs, first[0], first[1], first[2], first[3],
        jobs < 2 ? string'("unmeasured") : differ == 0 ? string'("equal") : string'("differ"));
    ecc_finish(where);
  endtask

  // Kind, length and cycle from the doorbell of every AXI request of a job
  function string test_axi_sequence(rpk_ecc_job job);
    string text = "";
    foreach (u_mem.ar_log[i])
    text = {
      text, $sformatf(" R%0d@%0d", u_mem.ar_log[i].len, u_mem.ar_log[i].cycle - job.doorbell_write)
    };
    foreach (u_mem.aw_log[i])
    text = {
      text, $sformatf(" W%0d@%0d", u_mem.aw_log[i].len, u_mem.aw_log[i].cycle - job.doorbell_write)
    };
    return text;
  endfunction

  // CYCLE BUDGET
  // EC_MUL with BLIND and VERIFY at 100-cycle memory latency, from the
  // doorbell's access phase to the record's AW
  task test_cycles();
    int curve = test_curve();
    rpk_model_pkg::byte_q_t k, p;
    rpk_ecc_job job;
    longint unsigned measured;
    longint unsigned target = EccCycleTarget[curve];
    bit ok;

    ecc_setup(4 * EccJobTimeout);
    u_mem.set_fixed_latency(EccBudgetLatency);
    ecc_random_scalar(curve, k);
    ecc_random_point(curve, p);
    job = ecc_mul(curve, EccBlind | EccVerify, k, p, test_tag("cycles"));
    test_one(job, 2 * EccJobTimeout);
    ok = job.checked && job.record.status == 8'(rpk_pkg::ST_OK);
    measured = ok ? ecc_doorbell_to_record(job) : 0;
    $display("ECC_CYCLES curve=%s doorbell_to_record=%0d record=%0d p0=%0d p1=%0d target=%0d %s",
             ecc_curve_name(curve), measured, job.record.cycles, job.record.products0,
             job.record.products1, target,
             !ok ? "not measured" : measured <= target ? string'("met") : string'("MISSED"));
    fw_check(ok, "cycles: the job did not complete OK");
    fw_check(measured <= target, $sformatf(
             "%s EC_MUL with BLIND and VERIFY took %0d cycles from doorbell to record, target %0d",
             ecc_curve_name(
                 curve
             ),
             measured,
             target
             ));
    ecc_finish(test_tag("cycles"));
  endtask

  // Q-CHANNEL REQUEST DURING A JOB
  task test_qch();
    int curve = test_curve();
    rpk_model_pkg::byte_q_t k, p;
    rpk_ecc_job job;
    bit accepted;
    bit done;
    logic [31:0] status;

    ecc_setup(4 * EccJobTimeout);

    // Denied while the job runs, and the job completes
    ecc_random_scalar(curve, k);
    ecc_random_point(curve, p);
    job = ecc_mul(curve, EccBlind | EccVerify, k, p, "qch_during_job");
    ecc_post(0, job);
    ecc_doorbell(0);
    wait_cycles(2000);
    fw_read(FwRegStatus, status);
    fw_check(status[1] == 1, $sformatf("qch: STATUS 0x%0h, no job running 2,000 cycles in", status
             ));
    u_qch.request(accepted);
    fw_check(!accepted && u_qch.last_response == QCH_DENIED,
             "qch: a request during a job was not denied");
    u_qch.release_request();
    ecc_wait(0, EccJobTimeout, done);
    if (done) ecc_check_ring(0);

    // Accepted once idle, and the next job runs after the exit
    ecc_wait_idle(EccClearTimeout);
    wait_cycles(64);
    u_qch.request(accepted);
    fw_check(accepted, "qch: a request while idle was not accepted");
    fw_check(qacceptn == 0 && qdeny == 0, "qch: not in Q_STOPPED after the accept");
    if (accepted) begin
      ecc_random_point(curve, p);
      job = ecc_check(curve, p, "qch_doorbell_in_stopped");
      ecc_post(0, job);
      ecc_doorbell(0);
      wait_cycles(200);
      fw_check(u_mem.ar_log.size() == 0 || u_mem.ar_log[$].cycle < job.doorbell_write,
               "qch: a descriptor was fetched in Q_STOPPED");
      fw_check(qactive == 1, "qch: QACTIVE low with a doorbell pending in Q_STOPPED");
      u_qch.release_request();
      ecc_wait(0, EccJobTimeout, done);
      if (done) ecc_check_ring(0);
    end
    ecc_random_scalar(curve, k);
    ecc_random_point(curve, p);
    test_one(ecc_mul(curve, EccVerify, k, p, "qch_after_exit"));
    ecc_finish("qch");
  endtask

  // IDLE AFTER EVERY JOB TYPE
  task test_idle_after(rpk_ecc_job job);
    int windows = idle_windows;
    test_one(job);
    wait_cycles(IdleDelay + 200);
    fw_check(idle_windows > windows && idle_window_length >= 150, $sformatf(
             "idle: no idle window of 150 cycles after job %s (%0d windows, last %0d cycles)",
             job.name,
             idle_windows - windows,
             idle_window_length
             ));
  endtask

  task test_idle();
    int curve = test_curve();
    rpk_model_pkg::byte_q_t k, p, q, g, neg, bad;
    rpk_ecc_job job;
    logic [7:0] mul_flags[$] = '{8'h00, EccBlind | EccVerify, EccBase};

    ecc_setup(EccJobTimeout * 8);
    ecc_generator(curve, g);
    foreach (mul_flags[i]) begin
      ecc_random_scalar(curve, k);
      ecc_random_point(curve, p);
      test_idle_after(
          ecc_mul(curve, mul_flags[i], k, p, $sformatf("idle_mul_%s", ecc_flags_name(mul_flags[i]))
          ));
    end
    ecc_scalar_small(curve, 0, k);
    ecc_random_point(curve, p);
    test_idle_after(ecc_mul(curve, EccVerify, k, p, "idle_mul_k0"));
    ecc_random_point(curve, p);
    ecc_random_point(curve, q);
    test_idle_after(ecc_add(curve, p, q, "idle_add"));
    ecc_neg(curve, g, neg);
    test_idle_after(ecc_add(curve, g, neg, "idle_add_inverse"));
    test_idle_after(ecc_check(curve, p, "idle_check"));
    bad = p;
    bad[bad.size()-1] ^= 8'h01;
    test_idle_after(ecc_check(curve, bad, "idle_check_bad_point"));
    job = ecc_check(curve, p, "idle_bad_opcode");
    job.desc.opcode = 8'h13;
    test_idle_after(job);

    // Gates opened by force in an idle window must be seen
    begin
      int toggles = idle_toggles;
      int planted;
      fw_check(idle_window, "idle: no idle window before the planted toggles");
      idle_plant(8);
      wait_cycles(8);
      planted = idle_claim();
      fw_check(idle_toggles > toggles && planted > 0, $sformatf(
               "idle: gates forced open in the idle window gave %0d toggles and %0d errors",
               idle_toggles - toggles,
               planted
               ));
      $display("NOTE idle: %0d planted toggle errors claimed", planted);
    end
    ecc_finish("idle");
  endtask

  // RESET IN MID-JOB
  // A reference run gives the job's length, a second job of the same kind is
  // reset half way, and every port is used in the first cycle after reset
  task test_reset();
    int curve = test_curve();
    rpk_model_pkg::byte_q_t k, p, out;
    rpk_model_pkg::byte_q_t record_bytes;
    rpk_ecc_job job;
    longint unsigned length;
    int taken;
    bit accepted;
    bit slverr;
    bit trng_ready_seen = 0;
    logic [31:0] value;
    longint unsigned reset_at;

    ecc_setup(EccJobTimeout * 6);
    ecc_random_scalar(curve, k);
    ecc_random_point(curve, p);
    job = ecc_mul(curve, EccBlind | EccVerify, k, p, "reset_reference");
    test_one(job);
    length = job.checked ? 64'(job.record.cycles) : 200_000;

    ecc_random_scalar(curve, k);
    ecc_random_point(curve, p);
    job = ecc_mul(curve, EccBlind | EccVerify, k, p, "reset_dropped");
    ecc_post(0, job);
    ecc_doorbell(0);
    wait_cycles(int'(length / 2));
    fw_read(FwRegStatus, value);
    fw_check(value[1] == 1, $sformatf("reset: STATUS 0x%0h, no job running before the reset", value
             ));
    taken = u_trng.words_taken.size();
    reset_at = cycle_now();

    dut_reset(3, 1);

    // First cycle after reset: APB write, TRNG word offered, AXI idle
    apb_write(FwRegEntropyTimeout, 32'h0000_1234, 1, slverr);
    fork
      begin
        for (int i = 0; i < 400; i++) begin
          @(posedge clk);
          if (trng_ready) trng_ready_seen = 1;
        end
      end
    join_none
    fw_check(!slverr, "reset: the APB write in the first cycle after reset gave PSLVERR");
    fw_read_expect(FwRegEntropyTimeout, 1, 0, 32'h0000_1234, '1,
                   "reset: ENTROPY_TIMEOUT written in the first cycle");
    fw_read_expect(FwRegId, 0, 0, EccId, '1, "reset: ID after reset");
    fw_read_expect(fw_ring_reg(0, FwCtrl), 1, 0, 32'h0, '1, "reset: ring 0 CTRL");
    fw_read_expect(fw_ring_reg(0, FwCons), 1, 0, 32'h0, '1, "reset: ring 0 CONS");
    fw_read_expect(fw_ring_reg(0, FwSize), 1, 0, 32'h2, '1, "reset: ring 0 SIZE");

    // A request as soon as the block runs meets the reset clear
    u_qch.request(accepted);
    fw_check(!accepted, "reset: a Q-Channel request during the reset clear was accepted");
    u_qch.release_request();
    ecc_wait_idle(EccClearTimeout);
    wait_cycles(400);
    fw_check(!trng_ready_seen, "reset: trng_ready high without a job after reset");
    fw_check(u_trng.words_taken.size() == taken, "reset: TRNG words taken after reset");
    fw_check(u_mem.ar_log.size() == 0 || u_mem.ar_log[$].cycle < reset_at,
             "reset: a read was issued after reset with every ring disabled");
    test_check_cleared("reset in mid-ladder");

    // The dropped job left no record and no output
    fw_mem_read(fw_cpl_base[0] + 64'(16 * job.index), 16, record_bytes);
    fw_check(rpk_model_pkg::record_from_bytes(record_bytes).phase == 0,
             "reset: the dropped job has a record");
    fw_mem_read(job.desc.addr_out, int'(job.desc.len_out), out);
    foreach (out[i])
      if (out[i] != FwOutFill) begin
        fw_fail($sformatf("reset: output byte %0d of the dropped job written", i));
        break;
      end
    fw_pending[0].delete();
    fw_write(FwRegEntropyTimeout, 32'h0);

    // Jobs run again after the rings are set up anew
    for (int ring = 0; ring < rpk_pkg::NumRings; ring++)
      ecc_ring_setup(ring, EccRingLog2, ring == 0);
    ecc_random_scalar(curve, k);
    ecc_random_point(curve, p);
    test_one(ecc_mul(curve, EccBlind | EccVerify, k, p, "reset_after"));
    ecc_finish("reset");
  endtask

  // ONE-EDGE RESET AT POWER-UP
  // The run's first reset is one rising edge of clk from flops at random
  // values, with qreqn low (see ecc_first_reset_edges). The block must be in
  // Q_STOPPED and answer APB from the first cycle after reset, run its reset
  // clear after Q_EXIT and then run one job of each opcode.
  task test_reset_one_edge();
    int curve = test_curve();
    string tag = test_tag("reset_one_edge");
    rpk_model_pkg::byte_q_t k, p, q;
    longint unsigned setup_cycle;
    longint unsigned elapsed;
    bit slverr;

    // First cycle after reset, in Q_STOPPED
    fw_check(qacceptn == 0 && qdeny == 0, $sformatf(
             "%s: qacceptn %0d qdeny %0d in the first cycle after reset, expected Q_STOPPED",
             tag,
             qacceptn,
             qdeny
             ));
    setup_cycle = cycle_now();
    apb_write(FwRegEntropyTimeout, 32'h0000_1234, 1, slverr);
    elapsed = cycle_now() - setup_cycle;
    fw_check(!slverr && elapsed == 2, $sformatf(
             "%s: APB write with its setup phase in the first cycle after reset took %0d cycles, PSLVERR %0d",
             tag,
             elapsed,
             slverr
             ));
    fw_read_expect(FwRegEntropyTimeout, 1, 0, 32'h0000_1234, '1, {tag, ": ENTROPY_TIMEOUT"});
    fw_read_expect(FwRegId, 0, 0, EccId, '1, {tag, ": ID"});
    fw_read_expect(FwRegStatus, 1, 0, 32'h1, 32'h3, {tag, ": STATUS in Q_STOPPED"});
    for (int ring = 0; ring < rpk_pkg::NumRings; ring++) begin
      logic [11:0] zero_regs[$] = '{
          FwDescBaseLo,
          FwDescBaseHi,
          FwCplBaseLo,
          FwCplBaseHi,
          FwCtrl,
          FwProd,
          FwCons,
          FwIrqStatus,
          FwIrqEnable
      };
      string name = $sformatf("%s: ring %0d", tag, ring);
      foreach (zero_regs[i])
      fw_read_expect(fw_ring_reg(ring, zero_regs[i]), 1, 0, 32'h0, '1, $sformatf(
                     "%s register 0x%02h", name, zero_regs[i]));
      fw_read_expect(fw_ring_reg(ring, FwSize), 1, 0, 32'h2, '1, {name, " SIZE"});
      fw_read_expect(fw_ring_reg(ring, FwRingStatus), 1, 0, 32'h4, '1, {name, " RING_STATUS"});
    end
    fw_write(FwRegEntropyTimeout, 32'h0);

    // Q_EXIT, then the reset clear
    u_qch.release_request();
    ecc_wait_idle(EccClearTimeout);
    test_check_cleared({tag, ": reset clear"});

    // One job of each opcode
    ecc_setup(EccJobTimeout * 4);
    ecc_random_scalar(curve, k);
    ecc_random_point(curve, p);
    test_one(ecc_mul(curve, EccBlind | EccVerify, k, p, {tag, "_mul"}, 3));
    ecc_random_point(curve, p);
    ecc_random_point(curve, q);
    test_one(ecc_add(curve, p, q, {tag, "_add"}, 7));
    test_one(ecc_check(curve, p, {tag, "_check"}, 11));
    ecc_finish(tag);
  endtask

  // Every register-file word and both multipliers' T stores read zero once
  // the clear has ended
  function void test_check_cleared(string where);
    int nonzero;
    string first;
    ecc_state_nonzero(nonzero, first);
    fw_check(nonzero == 0, $sformatf("%s: %0d words not cleared, first %s", where, nonzero, first));
  endfunction

  // FIRST RING PICK AFTER RESET
  // Ring 0 counts as the ring served last after every reset. Each part sets
  // up the four rings while no job can start, posts an EC_CHECK and a
  // decode reject on each and rings every doorbell, so the first eight
  // descriptor fetches must come from rings 1, 2, 3, 0, 1, 2, 3, 0.
  task test_reset_round_robin();
    int curve = test_curve();
    string tag = test_tag("reset_round_robin");

    test_pick_power_up(curve, {tag, "_power_up"});
    test_pick_warm(curve, {tag, "_warm"});
    test_pick_sweep(curve, {tag, "_sweep"});
    ecc_finish(tag);
  endtask

  // Power-up reset of the usual length with qreqn low (see
  // ecc_first_reset_edges)
  task test_pick_power_up(int curve, string tag);
    rpk_ecc_job jobs[$];

    test_pick_setup(curve, tag, 0, jobs);
    test_pick_stopped(tag);
    u_qch.release_request();
    test_pick_finish(tag, jobs);
  endtask

  // Reset in Q_STOPPED after a job on ring 3 alone, qreqn held low
  task test_pick_warm(int curve, string tag);
    rpk_model_pkg::byte_q_t p;
    rpk_ecc_job jobs[$];
    rpk_ecc_job last;
    int rings[$];
    bit accepted;

    // Ring 3 served last
    fw_clear_logs(tag);
    ecc_random_point(curve, p);
    last = ecc_check(curve, p, {tag, "_ring3_alone"}, 5);
    ecc_run_one(3, last, EccPickTimeout);
    fw_fetch_rings(rings);
    fw_check(rings.size() == 1 && rings[0] == 3, $sformatf(
             "%s: setup not shown, the job before the reset gave descriptor fetches from rings %p, expected ring 3 alone",
             tag,
             rings
             ));

    // Q_STOPPED, then the reset
    ecc_wait_idle(EccClearTimeout);
    wait_cycles(64);
    u_qch.request(accepted);
    fw_check(accepted, {
             tag, ": setup not shown, the Q-Channel request before the reset was not accepted"});
    fw_check(qreqn == 0 && qacceptn == 0 && qdeny == 0, $sformatf(
             "%s: setup not shown, qreqn %0d qacceptn %0d qdeny %0d before the reset, expected Q_STOPPED",
             tag,
             qreqn,
             qacceptn,
             qdeny
             ));

    dut_reset(ResetCycles, 0);
    test_pick_setup(curve, tag, 0, jobs);
    test_pick_stopped(tag);
    u_qch.release_request();
    test_pick_finish(tag, jobs);
  endtask

  // Reset with an EC_MUL open on ring 2 and qreqn high, so the reset clear
  // starts at once and the rings are set up while it runs
  task test_pick_sweep(int curve, string tag);
    rpk_model_pkg::byte_q_t k, p;
    rpk_ecc_job jobs[$];
    rpk_ecc_job open;
    logic [31:0] status;
    longint unsigned reset_at;
    int rings[$];

    // EC_MUL open on ring 2
    fw_clear_logs(tag);
    ecc_random_scalar(curve, k);
    ecc_random_point(curve, p);
    open = ecc_mul(curve, EccVerify, k, p, {tag, "_ring2_open"}, 9);
    ecc_post(2, open);
    ecc_doorbell(2);
    wait_cycles(2000);
    fw_read(FwRegStatus, status);
    fw_fetch_rings(rings);
    fw_check(status[1] == 1 && rings.size() == 1 && rings[0] == 2, $sformatf(
             "%s: setup not shown, STATUS 0x%0h and descriptor fetches from rings %p before the reset, expected a job open on ring 2",
             tag,
             status,
             rings
             ));
    fw_check(qreqn == 1, $sformatf("%s: setup not shown, qreqn low before the reset", tag));

    // Rings set up in the reset clear
    dut_reset(ResetCycles, 1);
    reset_at = cycle_now();
    fw_pending[2].delete();
    test_pick_setup(curve, tag, 1, jobs);
    fw_read(FwRegStatus, status);
    $display("NOTE %s: STATUS 0x%0h read %0d cycles after reset", tag, status,
             cycle_now() - reset_at);
    fw_check(status[0] == 1 && u_mem.ar_log.size() == 0, $sformatf(
             "%s: setup not shown, STATUS 0x%0h with %0d reads after the last doorbell, expected SWEEP high and no fetch",
             tag,
             status,
             u_mem.ar_log.size()
             ));
    test_pick_finish(tag, jobs);
  endtask

  // Sets up every ring anew, posts two jobs on each and rings the doorbells
  // in ring order. The quick setup writes only the low bases and CTRL over
  // the reset values, because the reset clear is over in about 70 cycles
  // and a full setup of four rings takes 80.
  task test_pick_setup(int curve, string tag, bit quick, output rpk_ecc_job jobs[$]);
    jobs = {};
    fw_clear_logs(tag);
    for (int ring = 0; ring < rpk_pkg::NumRings; ring++) begin
      if (quick) begin
        // SIZE and the high bases keep their reset values
        fw_ring_state(ring, fw_desc_area(ring), fw_cpl_area(ring), 2, ring == 0);
        ecc_watch_records(ring);
      end else ecc_ring_setup(ring, EccRingLog2, ring == 0);
    end

    // EC_CHECK and decode reject per ring
    for (int ring = 0; ring < rpk_pkg::NumRings; ring++) begin
      rpk_model_pkg::byte_q_t p;
      rpk_ecc_job job;
      ecc_random_point(curve, p);
      job = ecc_check(curve, p, $sformatf("%s_ring%0d_check", tag, ring), ring);
      ecc_post(ring, job);
      jobs.push_back(job);
      ecc_random_point(curve, p);
      job = ecc_check(curve, p, $sformatf("%s_ring%0d_bad_opcode", tag, ring), 4 + ring);
      job.desc.opcode = 8'h13;
      ecc_post(ring, job);
      jobs.push_back(job);
      fw_check(job.predicted.status == 8'(rpk_pkg::ST_BAD_OPCODE), $sformatf(
               "%s: model predicts %s for opcode 0x13",
               tag,
               rpk_model_pkg::status_name(
                   job.predicted.status
               )
               ));
    end

    if (quick)
      for (int ring = 0; ring < rpk_pkg::NumRings; ring++) begin
        fw_write(fw_ring_reg(ring, FwDescBaseLo), fw_desc_base[ring][31:0]);
        fw_write(fw_ring_reg(ring, FwCplBaseLo), fw_cpl_base[ring][31:0]);
        fw_write(fw_ring_reg(ring, FwCtrl), {30'b0, fw_secure[ring], 1'b1});
      end
    for (int ring = 0; ring < rpk_pkg::NumRings; ring++) ecc_doorbell(ring);
  endtask

  // The block must still be in Q_STOPPED with nothing fetched after the last
  // doorbell
  task test_pick_stopped(string tag);
    logic [31:0] status;
    fw_read(FwRegStatus, status);
    fw_check(
        qreqn == 0 && qacceptn == 0 && qdeny == 0 && status[1] == 0 && u_mem.ar_log.size() == 0,
        $sformatf(
        "%s: setup not shown, qreqn %0d qacceptn %0d qdeny %0d STATUS 0x%0h and %0d reads after the last doorbell, expected Q_STOPPED and no fetch",
        tag,
        qreqn,
        qacceptn,
        qdeny,
        status,
        u_mem.ar_log.size()
        ));
  endtask

  // Waits for every ring, checks every record and the fetch order
  task test_pick_finish(string tag, rpk_ecc_job jobs[$]);
    int expected[$] = '{1, 2, 3, 0, 1, 2, 3, 0};
    int rings[$];
    bit done;

    for (int ring = 0; ring < rpk_pkg::NumRings; ring++) begin
      ecc_wait(ring, EccPickTimeout, done);
      if (done) ecc_check_ring(ring);
      else fw_pending[ring].delete();
    end
    fw_fetch_rings(rings);
    $display("NOTE %s: descriptor fetches from rings %p", tag, rings);
    fw_check(fw_same_order(rings, expected), $sformatf(
             "%s: descriptor fetches from rings %p, expected %p", tag, rings, expected));
    test_check_prot(jobs, tag);
    fw_clear_logs(tag);
  endtask

  // VERIFY_FAULT BY A FORCED ZERO
  // A reference run gives the job's length and the ladder's registers. The
  // force holds the results of the multiplier that writes one point at zero
  // for EccForceCycles in mid-ladder, longer than a ladder step, so that
  // point becomes all-zero, and it stays zero after the release because a
  // zero point stays zero through both formulas.
  task test_verify_fault();
    int curve = test_curve();
    rpk_model_pkg::byte_q_t k, p;
    rpk_ecc_job job;
    longint unsigned length;
    int ladder = 8 * ecc_bytes(curve);
    int regs[$];
    bit done;
    string names[2] = '{"R0", "R1"};

    ecc_setup(EccJobTimeout * 6);
    ecc_random_scalar(curve, k);
    ecc_random_point(curve, p);
    job = ecc_mul(curve, EccVerify, k, p, test_tag("verify_reference"));
    swap_count.delete();
    swap_watch = 1;
    test_one(job);
    swap_watch = 0;
    length = job.checked ? 64'(job.record.cycles) : 200_000;
    foreach (swap_count[pair])
      $display(
          "NOTE verify_fault: ALU_SWAP a=%0d b=%0d %0d times",
          pair[15:8],
          pair[7:0],
          swap_count[pair]
      );

    for (int side = 0; side < 2; side++) begin
      ecc_ladder_registers(side, ladder, regs);
      fw_check(regs.size() == (curve == EccEd25519 ? 4 : 3), $sformatf(
               "verify_fault: %0d registers swapped %0d times or more as %s, expected one per coordinate",
               regs.size(),
               ladder,
               names[side]
               ));
      if (regs.size() == 0) continue;
      ecc_random_scalar(curve, k);
      ecc_random_point(curve, p);
      job = ecc_mul(curve, EccVerify, k, p, test_tag($sformatf("verify_fault_%s", names[side])));
      ecc_post(0, job);
      job.predicted.status = 8'(rpk_pkg::ST_VERIFY_FAULT);
      job.predicted.products_known = 0;
      ecc_doorbell(0);
      wait_cycles(int'(length / 2));
      $display("NOTE verify_fault: mont%0d results (registers %p) held at zero from cycle %0d",
               side, regs, cycle_now());
      // The multiplier checkers see the forced words, which break the
      // product invariants on purpose, so assertions are off meanwhile
      $assertoff;
      ecc_force_zero(side, 1);
      wait_cycles(EccForceCycles);
      ecc_force_zero(side, 0);
      wait_cycles(2);
      $asserton;
      ecc_wait(0, EccJobTimeout, done);
      if (done) ecc_check_ring(0);
    end
    ecc_finish(test_tag("verify_fault"));
  endtask

  // SCALAR SCOREBOARD
  // The scoreboard's k' of a BLIND job must be the model's, and a word it
  // watches must be reported when the block writes it. The planted word is
  // the x coordinate of the job's own result.
  task test_scoreboard();
    int curve = test_curve();
    rpk_model_pkg::byte_q_t k, p, x;
    rpk_ecc_job job;
    int reports;
    string blinded;

    ecc_setup(EccJobTimeout * 4);
    ecc_random_scalar(curve, k);
    ecc_random_point(curve, p);
    job = ecc_mul(curve, EccBlind, k, p, "scoreboard_blind");
    u_trng.clear_log();
    test_one(job);
    if (u_trng.words_taken.size() == 0) begin
      fw_fail("scoreboard: the BLIND job took no TRNG word");
    end else begin
      blinded = rpk_ecc_model_pkg::ecc_blind_scalar_hex(curve, k, u_trng.words_taken[0]);
      fw_check(u_scalar.watches_blinded(blinded), $sformatf(
               "scoreboard: the model's k' %s is not among the watched words", blinded));
    end

    ecc_random_scalar(curve, k);
    ecc_random_point(curve, p);
    job = ecc_mul(curve, 8'h00, k, p, "scoreboard_planted");
    ecc_post(0, job);
    x = {};
    for (int i = 0; i < ecc_bytes(curve) && i < job.predicted.out.size(); i++)
      x.push_back(job.predicted.out[i]);
    u_scalar.add_scalar(x, "", "planted x coordinate");
    ecc_run(0);
    reports = u_scalar.claim_reports();
    fw_check(reports > 0, "scoreboard: the planted word written in the result was not reported");
    $display("NOTE scoreboard: %0d reports of the planted word claimed", reports);
    ecc_finish("scoreboard");
  endtask

endclass

// FIRST RESET
// Rising edges of clk with rst_n low at power-up, or 0 for the bench's
// reset of ResetCycles cycles with qreqn high. A test with its own first
// reset starts with qreqn low and raises it itself.
function automatic int ecc_first_reset_edges(input string name);
  case (name)
    "ecc_reset_one_edge": return 1;
    "ecc_reset_round_robin": return ResetCycles + 1;
    default: return 0;
  endcase
endfunction

// DISPATCH
task automatic run_ecc_test(input string name);
  rpk_ecc_tests tests = new();
  case (name)
    "ecc_basic": tests.test_basic();
    "ecc_random": tests.test_random();
    "ecc_constant_time": tests.test_constant_time(0);
    "ecc_constant_time_blind": tests.test_constant_time(1);
    "ecc_cycles": tests.test_cycles();
    "ecc_qch": tests.test_qch();
    "ecc_idle": tests.test_idle();
    "ecc_reset": tests.test_reset();
    "ecc_reset_one_edge": tests.test_reset_one_edge();
    "ecc_reset_round_robin": tests.test_reset_round_robin();
    "ecc_verify_fault": tests.test_verify_fault();
    "ecc_scoreboard": tests.test_scoreboard();
    default: begin
      bit found;
      run_ecc_test_errors(name, found);
      if (!found) tb_error({"unknown test ", name});
    end
  endcase
endtask
