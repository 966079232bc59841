// SECRET AND KEY TRAFFIC ON FOUR RINGS
localparam longint unsigned SoakCycleBudget = 20_000_000;  // estimated job cycles per run
localparam int SoakBigJobs = 2;  // jobs posted on 2,048-bit keys per run
localparam int SoakRecentSlots = 6;

// A job with what the watcher saw on the key and TRNG ports while it ran
class rpk_soak_job extends rpk_model_pkg::rpk_job;
  rpk_key          key;  // KEY_LOAD that passes decode, else null
  bit       [63:0] stream  [$];
  int              last_at;

  bit              km_seen;
  int              km_first;
  int              km_taken;
  int              trng_taken;
  int              wait_longest;
  bit              timed_out;

  longint unsigned fetch_cycle;
  int              fetches;
  longint unsigned record_cycle;
  int              records;

  function new();
    super.new();
    key = null;
    last_at = -1;
    km_seen = 0;
    km_first = 0;
    km_taken = 0;
    trng_taken = 0;
    wait_longest = 0;
    timed_out = 0;
    fetch_cycle = 0;
    fetches = 0;
    record_cycle = 0;
    records = 0;
  endfunction
endclass

class rpk_tests_secret_stress extends rpk_tests_secret;

  // SLOT STATE
  // The replay shadow, mirrored into the model's slot table. A slot left
  // either unchanged or empty by an aborted KEY_LOAD or ZEROIZE reads as
  // empty in the model, keeps its other state in soak_alternative and
  // carries the number of the abort that made it unsure.
  rpk_key soak_slot_key[rpk_pkg::NumSlots];
  rpk_key soak_alternative[rpk_pkg::NumSlots];
  int soak_group[rpk_pkg::NumSlots];
  int soak_next_group = 0;

  // Slots as the posted jobs would leave them in posting order, for picking
  rpk_key soak_planned[rpk_pkg::NumSlots];
  int soak_recent[$];

  // Key pools with their weights
  rpk_key soak_rsa[$];
  int soak_rsa_weight[$];
  rpk_key soak_exp[$];
  int soak_exp_weight[$];
  rpk_key soak_bad[$];

  // Watcher state
  rpk_soak_job soak_current;
  int soak_wait_run = 0;
  int unsigned soak_timeout = 0;  // ENTROPY_TIMEOUT of the epoch
  bit soak_busy = 0;

  longint unsigned soak_cost = 0;
  int soak_big = 0;
  int soak_count[string];

  // KEYS
  function void soak_pool_add(string name, int weight, bit rsa);
    rpk_key key = sec_named(name);
    if (key == null) return;
    if (rsa) begin
      soak_rsa.push_back(key);
      soak_rsa_weight.push_back(weight);
    end else begin
      soak_exp.push_back(key);
      soak_exp_weight.push_back(weight);
    end
  endfunction

  function void soak_pools();
    soak_pool_add("rsa128_0", 4, 1);
    soak_pool_add("rsa192_0", 3, 1);
    soak_pool_add("rsa576_0", 4, 1);
    soak_pool_add("rsa1024_0", 1, 1);
    soak_pool_add("rsa1024_1", 1, 1);
    soak_pool_add("rsa1024_3", 1, 1);
    soak_pool_add("rsa1024_e3_0", 1, 1);
    soak_pool_add("crt_exp_1_1024", 1, 1);
    soak_pool_add("rsa2048_0", 1, 1);
    soak_pool_add("exp61_0", 2, 0);
    soak_pool_add("exp64_0", 1, 0);
    soak_pool_add("exp65_0", 2, 0);
    soak_pool_add("exp128_0", 2, 0);
    soak_pool_add("exp190_0", 1, 0);
    soak_pool_add("exp300_0", 1, 0);
    soak_pool_add("exp128_zero", 1, 0);
    soak_pool_add("exp128_one", 1, 0);
    soak_pool_add("prime64", 2, 0);
    soak_pool_add("prime128", 2, 0);
    soak_pool_add("prime256", 2, 0);
    soak_pool_add("prime_61_random", 1, 0);
    soak_pool_add("prime_61_zero", 1, 0);
    soak_pool_add("prime_190_random", 1, 0);
    soak_pool_add("prime_512_random", 2, 0);
    soak_pool_add("prime_512_one", 1, 0);
    soak_pool_add("prime1024", 1, 0);
    foreach (sec_bad_keys[i])
    if (sec_bad_keys[i].name inside {"bad_even_p", "bad_top_q", "bad_top_n", "bad_even_mod"})
      soak_bad.push_back(sec_bad_keys[i]);
    fw_check(soak_bad.size() == 4, $sformatf(
             "secret_stress: %0d of the 4 bad keys found", soak_bad.size()));
  endfunction

  // Keys of 2,048 bits drop out of the draw once their job quota is used
  function rpk_key soak_pick_key(bit rsa);
    rpk_key pool[$];
    int weight[$];
    int total = 0;
    int pick;
    if (rsa) begin
      pool   = soak_rsa;
      weight = soak_rsa_weight;
    end else begin
      pool   = soak_exp;
      weight = soak_exp_weight;
    end
    foreach (pool[i]) if (pool[i].bits < 2048 || soak_big < SoakBigJobs) total += weight[i];
    pick = $urandom_range(0, total - 1);
    foreach (pool[i]) begin
      if (pool[i].bits >= 2048 && soak_big >= SoakBigJobs) continue;
      if (pick < weight[i]) return pool[i];
      pick -= weight[i];
    end
    return pool[0];
  endfunction

  // SLOT SHADOW
  function void soak_fill(int slot, rpk_key key);
    soak_slot_key[slot] = key;
    if (key == null) rpk_model_pkg::rpk_model::slot_empty(slot);
    else if (key.rsa)
      rpk_model_pkg::rpk_model::slot_fill_rsa(
          slot, key.bits, fw_hex(key.n), fw_hex(key.e), fw_hex(key.p), fw_hex(key.q),
          fw_hex(key.dp), fw_hex(key.dq), fw_hex(key.qinv));
    else rpk_model_pkg::rpk_model::slot_fill_exp(slot, key.bits, key.prime, fw_hex(key.n),
                                                 fw_hex(key.e));
  endfunction

  function void soak_settle(int slot, rpk_key key);
    soak_group[slot] = 0;
    soak_alternative[slot] = null;
    soak_fill(slot, key);
  endfunction

  // The job that made a slot unsure may have left it alone or emptied it
  function void soak_unsure(int slot, int group);
    if (soak_group[slot] == 0 && soak_slot_key[slot] == null) return;
    if (soak_group[slot] == 0) soak_alternative[slot] = soak_slot_key[slot];
    soak_group[slot] = group;
    soak_fill(slot, null);
  endfunction

  function void soak_resolve(int group, bit full, string why);
    for (int k = 0; k < rpk_pkg::NumSlots; k++) begin
      if (soak_group[k] != group) continue;
      $display("NOTE secret_stress: slot %0d taken as %s by %s", k, full ? "unchanged" : "empty",
               why);
      soak_settle(k, full ? soak_alternative[k] : null);
    end
    soak_count[full ? "unsure slot unchanged" : "unsure slot empty"]++;
  endfunction

  function bit soak_uses_slot(rpk_model_pkg::rpk_desc d);
    return d.opcode == 8'(rpk_pkg::OP_RSA_CRT_PRIV) ||
        d.opcode == 8'(rpk_pkg::OP_MODEXP_SEC) && d.flags[rpk_pkg::FlagSlotExp];
  endfunction

  // JOB BUILDING
  function longint unsigned soak_product(int s);
    int period = (s > 11) ? s : 11;
    return 64'(22 + (s - 1) * period + s);
  endfunction

  // Rough cycles of a job that runs, to bound the run
  function longint unsigned soak_estimate(rpk_soak_job job);
    rpk_model_pkg::rpk_desc d = job.desc;
    int s = test_words(int'(d.bits));
    int h = (s + 1) / 2;
    if (d.opcode == 8'(rpk_pkg::OP_RSA_CRT_PRIV))
      return 64'(2 * 64 * (h + 1)) * soak_product(h) + 64'(20) * soak_product(s) + 6000;
    if (d.opcode == 8'(rpk_pkg::OP_MODEXP_SEC) && d.flags[rpk_pkg::FlagSlotExp])
      return 64'(64 * (s + 1)) * soak_product(s) + 4000;
    if (d.opcode == 8'(rpk_pkg::OP_MODEXP_SEC)) return 64'(d.ebits) * soak_product(s) + 4000;
    return 6000;
  endfunction

  function rpk_soak_job soak_wrap(rpk_model_pkg::rpk_job job);
    rpk_soak_job soak = new();
    soak.name = job.name;
    soak.desc = job.desc;
    return soak;
  endfunction

  // Public jobs and decode rejects of the stress test. Its reject list is
  // checked against the model with every slot empty, so the table is
  // emptied while the list is drawn. An RSA_CRT_PRIV reject is drawn again,
  // because it would run on a loaded slot with the list's shared addresses.
  function rpk_soak_job soak_public_job(int ring);
    rpk_model_pkg::rpk_slot saved[rpk_pkg::NumSlots];
    rpk_model_pkg::rpk_job job;
    for (int k = 0; k < rpk_pkg::NumSlots; k++) saved[k] = rpk_model_pkg::rpk_model::slot_get(k);
    rpk_model_pkg::rpk_model::slot_empty_all();
    do job = stress_job(ring); while (job.desc.opcode == 8'(rpk_pkg::OP_RSA_CRT_PRIV));
    for (int k = 0; k < rpk_pkg::NumSlots; k++) rpk_model_pkg::rpk_model::slots[k] = saved[k];
    return soak_wrap(job);
  endfunction

  // A KEY_LOAD gets its stream only where it can pass decode
  function rpk_soak_job soak_key_load_job(int ring);
    rpk_soak_job job = new();
    rpk_key key;
    int slot = $urandom_range(0, rpk_pkg::NumSlots - 1);
    int pick = $urandom_range(0, 99);
    if (pick < 8) key = soak_bad[$urandom_range(0, soak_bad.size() - 1)];
    else key = soak_pick_key(pick < 50);
    if (key.bits >= 2048) soak_big++;
    job.desc = key_load_desc(slot, key);
    job.name = $sformatf("key_load_%s_slot%0d", key.name, slot);
    if (fw_secure[ring]) begin
      job.key = key;
      key_stream(key, job.stream);
      job.last_at = job.stream.size() - 1;
    end
    return job;
  endfunction

  // Most slot jobs name a slot that the posted jobs leave holding a key of
  // the right kind. The rest name any slot with any key's size, which
  // gives empty slots, wrong types and wrong sizes.
  function rpk_soak_job soak_slot_job(bit rsa);
    rpk_model_pkg::rpk_job made;
    rpk_model_pkg::byte_q_t m;
    rpk_key key;
    int candidates[$];
    int slot;
    int len;
    int pick;
    logic [7:0] flags;
    logic [7:0] opcode = rsa ? 8'(rpk_pkg::OP_RSA_CRT_PRIV) : 8'(rpk_pkg::OP_MODEXP_SEC);

    for (int k = 0; k < rpk_pkg::NumSlots; k++)
    if (soak_planned[k] != null && soak_planned[k].rsa == rsa) candidates.push_back(k);
    if (candidates.size() != 0 && $urandom_range(0, 9) < 8) begin
      slot = candidates[$urandom_range(0, candidates.size()-1)];
      key  = soak_planned[slot];
      if (key.bits >= 2048 && soak_big >= SoakBigJobs) key = soak_pick_key(rsa);
    end else begin
      slot = $urandom_range(0, rpk_pkg::NumSlots - 1);
      key  = soak_pick_key(rsa);
    end
    if (key.bits >= 2048) soak_big++;

    if (rsa) flags = 8'($urandom_range(0, 3));
    else flags = ($urandom_range(0, 99) < (key.prime ? 50 : 10)) ? 8'h01 : 8'h00;

    // message below n, 0, 1, n, or 8s bytes of ones
    len  = (key.bits + 7) / 8;
    pick = $urandom_range(0, 99);
    m = {};
    if (pick < 80) begin
      fw_random_below(key.n, len, m);
    end else if (pick < 92) begin
      for (int i = 0; i < len; i++) m.push_back(8'h00);
      if (pick >= 86) m[len-1] = 8'h01;
    end else if (pick < 96) begin
      m = key.n;
    end else begin
      for (int i = 0; i < 8 * test_words(key.bits); i++) m.push_back(8'hff);
    end

    made = sec_slot_job(opcode, slot, key, m, flags, $sformatf(
                        "%s_slot%0d_%s", rsa ? "rsa" : "sec", slot, key.name));
    soak_recent.push_back(slot);
    if (soak_recent.size() > SoakRecentSlots) void'(soak_recent.pop_front());
    return soak_wrap(made);
  endfunction

  // Mostly a slot that a job posted shortly before names
  function rpk_soak_job soak_zeroize_job();
    rpk_soak_job job = new();
    job.desc.opcode = 8'(rpk_pkg::OP_ZEROIZE);
    job.desc.bits = 0;
    if (soak_recent.size() != 0 && $urandom_range(0, 9) < 6)
      job.desc.slot = 3'(soak_recent[$urandom_range(0, soak_recent.size()-1)]);
    else job.desc.slot = 3'($urandom_range(0, rpk_pkg::NumSlots - 1));
    job.desc.flags[rpk_pkg::FlagAll] = $urandom_range(0, 99) < 8;
    job.name = job.desc.flags[rpk_pkg::FlagAll] ? "zeroize_all" :
        $sformatf("zeroize_slot%0d", job.desc.slot);
    return job;
  endfunction

  function rpk_soak_job soak_job(int ring);
    int pick = $urandom_range(0, 99);
    int planned = 0;
    foreach (soak_planned[k]) if (soak_planned[k] != null) planned++;
    if (fw_secure[ring]) begin
      if (pick < 16 || planned < 3 && pick < 50) return soak_key_load_job(ring);
      if (pick < 22) return soak_zeroize_job();
      if (pick < 42) return soak_slot_job(1);
      if (pick < 60) return soak_slot_job(0);
      return soak_public_job(ring);
    end
    if (pick < 8) return soak_key_load_job(ring);
    if (pick < 12) return soak_zeroize_job();
    if (pick < 20) return soak_slot_job(1);
    if (pick < 28) return soak_slot_job(0);
    return soak_public_job(ring);
  endfunction

  // POSTING
  // The outcome is decided after the epoch from the order the jobs ran in,
  // so only the record area is opened here. The output area is filled
  // whenever its address is valid, so any write to it shows.
  function void soak_post(int ring, rpk_soak_job job);
    rpk_model_pkg::byte_q_t bytes;
    logic [7:0] op = job.desc.opcode;
    job.ring = ring;
    job.secure = fw_secure[ring];
    job.index = fw_prod[ring];
    job.phase = fw_prod_phase[ring];

    job.desc.to_bytes(bytes);
    fw_mem_write(fw_desc_base[ring] + 64'(64 * job.index), bytes);
    fw_allow_write(fw_cpl_base[ring] + 64'(16 * job.index), 16);
    if (job.desc.len_out != 0 &&
        !rpk_model_pkg::rpk_model::address_bad(job.desc.addr_out, job.desc.len_out))
      u_mem.fill(job.desc.addr_out, job.desc.len_out, FwOutFill);

    fw_pending[ring].push_back(job);
    fw_prod[ring] = (fw_prod[ring] + 1) % fw_ring_entries(ring);
    if (fw_prod[ring] == 0) fw_prod_phase[ring] = !fw_prod_phase[ring];

    // planned slots
    if (job.secure && op == 8'(rpk_pkg::OP_KEY_LOAD) && job.key != null)
      soak_planned[job.desc.slot] = key_format_good(job.key) ? job.key : null;
    if (job.secure && op == 8'(rpk_pkg::OP_ZEROIZE))
      for (int k = 0; k < rpk_pkg::NumSlots; k++)
      if (job.desc.flags[rpk_pkg::FlagAll] || k == int'(job.desc.slot)) soak_planned[k] = null;
    soak_cost += soak_estimate(job);
  endfunction

  task soak_post_some(int ring, int count);
    for (int i = 0; i < count; i++) soak_post(ring, soak_job(ring));
  endtask

  // PORT WATCH
  // Every cycle, DriveSkew after the edge: the descriptor fetch names the
  // running job, TRNG waits and words are counted for it, and its key
  // stream is handed to the key manager when km_req rises.
  function void soak_note_fetch(logic [39:0] addr);
    for (int ring = 0; ring < 4; ring++) begin
      longint unsigned base = fw_desc_base[ring];
      longint unsigned offset;
      if (64'(addr) < base || 64'(addr) >= base + 64'(64 * fw_ring_entries(ring))) continue;
      offset = 64'(addr) - base;
      soak_current = null;
      soak_wait_run = 0;
      foreach (fw_pending[ring][i])
      if (64'(64 * fw_pending[ring][i].index) == offset)
        void'($cast(soak_current, fw_pending[ring][i]));
      if (soak_current == null)
        fw_fail($sformatf("descriptor read at 0x%010h matches no posted job", addr));
    end
  endfunction

  task soak_watch();
    bit km_before = 0;
    forever begin
      @(posedge clk);
      drive_slot();
      if (!rst_n) begin
        km_before = 0;
        continue;
      end

      if (m_axi_arvalid && m_axi_arready && m_axi_arlen == 8'd3 && m_axi_araddr[5:0] == 0)
        soak_note_fetch(m_axi_araddr);

      // TRNG
      if (trng_ready && soak_current != null && soak_current.timed_out)
        fw_fail($sformatf("%s: trng_ready high after a wait of %0d cycles", soak_current.name,
                          soak_timeout));
      if (trng_ready && soak_current == null) fw_fail("trng_ready high with no job fetched");
      if (trng_ready && trng_valid) begin
        if (soak_current != null) soak_current.trng_taken++;
        soak_wait_run = 0;
      end else if (trng_ready) begin
        soak_wait_run++;
        if (soak_current != null) begin
          if (soak_wait_run > soak_current.wait_longest)
            soak_current.wait_longest = soak_wait_run;
          if (soak_timeout != 0 && soak_wait_run == int'(soak_timeout))
            soak_current.timed_out = 1;
        end
      end else begin
        soak_wait_run = 0;
      end

      // key manager
      if (km_ready && !km_req) fw_fail("km_ready high with km_req low");
      if (km_req && !km_before) begin
        if (soak_current == null || soak_current.key == null)
          fw_fail($sformatf("km_req rose while %s ran", soak_current == null ? "no job" :
                                                         soak_current.name));
        else begin
          soak_current.km_seen  = 1;
          soak_current.km_first = u_km.words_taken.size();
          u_km.load_stream(soak_current.stream, soak_current.last_at);
        end
      end
      if (!km_req && km_before && soak_current != null)
        soak_current.km_taken = u_km.words_taken.size() - soak_current.km_first;
      km_before = km_req;

      // a granted request keeps the block quiet
      if (!qacceptn && (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || km_req || trng_ready))
        fw_fail($sformatf(
                "qacceptn low with arvalid %0d awvalid %0d wvalid %0d km_req %0d trng_ready %0d",
                m_axi_arvalid,
                m_axi_awvalid,
                m_axi_wvalid,
                km_req,
                trng_ready
                ));
    end
  endtask

  // DISTURBANCE
  // TRNG rate changes and starvation windows while the epoch runs
  task soak_trng();
    int pick;
    int length;
    while (soak_busy) begin
      pick   = $urandom_range(0, 9);
      length = $urandom_range(100, 5000);
      if (pick < 5) begin
        u_trng.set_starve(1);
        soak_count["TRNG starvation windows"]++;
      end else if (pick < 7) begin
        u_trng.set_rate($urandom_range(1, 100));
      end else begin
        u_trng.set_rate(100);
      end
      for (int waited = 0; waited < length && soak_busy; waited += 50) wait_cycles(50);
      u_trng.set_starve(0);
    end
    u_trng.set_rate(100);
  endtask

  // Now and then a Q-Channel request, held a while when granted. The
  // first may come at the start of the epoch, while the block is idle and
  // the first doorbells are being written.
  task soak_qch();
    bit accepted;
    bit first = 1;
    while (soak_busy) begin
      if (!first || $urandom_range(0, 2) != 0)
        for (int waited = $urandom_range(500, 6000); waited > 0 && soak_busy; waited -= 50)
          wait_cycles(50);
      if (!soak_busy || !first && $urandom_range(0, 2) != 0) begin
        first = 0;
        continue;
      end
      first = 0;
      u_qch.request(accepted);
      soak_count[accepted ? "Q-Channel accepts" : "Q-Channel denials"]++;
      if (accepted) wait_cycles($urandom_range(20, 1500));
      u_qch.release_request();
    end
  endtask

  // Like stress_abort, with this test's jobs posted while the ring drains
  task soak_abort(int ring, int extra);
    logic [31:0] value;
    longint unsigned start;

    fw_write(fw_ring_reg(ring, FwAbort), 32'h1, stress_access(ring));
    stress_abort_cycle[ring] = cycle_now() - 1;
    stress_aborted[ring] = 1;
    if (extra > 0) begin
      soak_post_some(ring, extra);
      stress_doorbell(ring);
    end

    start = cycle_now();
    forever begin
      fw_read(fw_ring_reg(ring, FwRingStatus), value);
      if (value[0] == 0) break;
      if (cycle_now() - start > TestJobTimeout) begin
        fw_fail($sformatf("ring %0d still ACTIVE long after its abort", ring));
        break;
      end
      wait_cycles(16);
    end
    fw_read(fw_ring_reg(ring, FwCtrl), value);
    fw_check(value[0] == 0, $sformatf(
             "ring %0d: CTRL 0x%0h after abort, expected ENABLE clear", ring, value));
    fw_read(fw_ring_reg(ring, FwCons), value);
    stress_abort_next[ring] = int'(value[9:0]);

    wait_cycles($urandom_range(0, 400));
    fw_read_expect(fw_ring_reg(ring, FwCons), 1, 0, 32'(stress_abort_next[ring]), 32'h3ff,
                   $sformatf("ring %0d CONS while disabled after abort", ring));
    fw_write(fw_ring_reg(ring, FwCtrl), {30'b0, fw_secure[ring], 1'b1}, stress_access(ring));
    stress_enable_cycle[ring] = cycle_now() - 1;
    $display("NOTE secret_stress: ring %0d aborted at cycle %0d, CONS %0d, re-enabled at %0d",
             ring, stress_abort_cycle[ring], stress_abort_next[ring], stress_enable_cycle[ring]);
  endtask

  // REPLAY
  // Jobs never overlap, so the record order is the order in which the jobs
  // were decoded. The specification leaves the order between rings to the
  // scheduler's timing, so the test takes it from the port, checks that it
  // keeps each ring's order and runs the model over it. Every job is then
  // predicted from the slots as the jobs before it in that order left them.
  function void soak_order(output rpk_soak_job order[$]);
    int next[rpk_pkg::NumRings];
    order = {};
    for (int ring = 0; ring < 4; ring++) begin
      next[ring] = 0;
      foreach (fw_pending[ring][i]) begin
        rpk_soak_job job;
        int at;
        void'($cast(job, fw_pending[ring][i]));
        job.fetch_cycle = stress_last_cycle(0, fw_desc_base[ring] + 64'(64 * job.index),
                                            job.fetches);
        job.record_cycle = stress_last_cycle(1, fw_cpl_base[ring] + 64'(16 * job.index),
                                             job.records);
        at = order.size();
        while (at > 0 && order[at-1].record_cycle > job.record_cycle) at--;
        order.insert(at, job);
      end
    end

    foreach (order[i]) begin
      rpk_soak_job job = order[i];
      fw_check(fw_pending[job.ring][next[job.ring]] == job, $sformatf(
               "ring %0d index %0d: record out of ring order", job.ring, job.index));
      next[job.ring]++;
      if (i > 0 && job.fetches != 0)
        fw_check(job.fetch_cycle > order[i-1].record_cycle, $sformatf(
                 "ring %0d index %0d fetched at cycle %0d, before the record AW of ring %0d index %0d at %0d",
                 job.ring,
                 job.index,
                 job.fetch_cycle,
                 order[i-1].ring,
                 order[i-1].index,
                 order[i-1].record_cycle
                 ));
    end
  endfunction

  // A slot job on an unsure slot. Where the two states give different
  // statuses the record picks one, and every slot of the same abort
  // follows. A record with neither (an abort) leaves the slot unsure and
  // takes the full slot's prediction, which opens the job's areas.
  function void soak_predict_unsure(rpk_soak_job job);
    int slot = int'(job.desc.slot);
    rpk_model_pkg::rpk_prediction empty, full;
    rpk_pkg::record_t record = key_record(job);

    fw_predict(job);
    empty = job.predicted;
    soak_fill(slot, soak_alternative[slot]);
    fw_predict(job);
    full = job.predicted;
    soak_fill(slot, null);
    if (empty.status == full.status) begin
      job.predicted = empty;
      return;
    end
    $display("NOTE secret_stress: %s on unsure slot %0d may give %s or %s", job.name, slot,
             rpk_model_pkg::status_name(empty.status), rpk_model_pkg::status_name(full.status));
    if (record.status == full.status) begin
      soak_resolve(soak_group[slot], 1, job.name);
      job.predicted = full;
    end else if (record.status == empty.status) begin
      soak_resolve(soak_group[slot], 0, job.name);
      job.predicted = empty;
    end else begin
      job.predicted = full;
    end
  endfunction

  function void soak_check_key_words(rpk_soak_job job, logic [7:0] status);
    int least = job.stream.size();
    int most = job.stream.size();
    int bad = key_first_bad_word(job.key);
    int mismatch = -1;
    if (status == 8'(rpk_pkg::ST_KEY_FORMAT) && bad >= 0) least = bad + 1;
    if (status == 8'(rpk_pkg::ST_ABORTED)) least = 0;
    if (status != 8'(rpk_pkg::ST_ABORTED))
      fw_check(job.km_seen, $sformatf("%s: km_req never rose", job.name));
    for (int i = 0; i < job.km_taken; i++)
    if (job.km_first + i >= u_km.words_taken.size() || i >= job.stream.size() ||
        u_km.words_taken[job.km_first+i] != job.stream[i]) begin
      mismatch = i;
      break;
    end
    fw_check(job.km_taken >= least && job.km_taken <= most && mismatch < 0, $sformatf(
             "%s: %0d key words taken, expected %0d to %0d, first mismatch at %0d",
             job.name,
             job.km_taken,
             least,
             most,
             mismatch
             ));
  endfunction

  // Slots after a KEY_LOAD or ZEROIZE that passed decode. An abort that
  // left no descriptor read stopped the job before it knew its slot. After
  // the read, an aborted ZEROIZE and a KEY_LOAD aborted before its first
  // word may or may not have reached their slots, as the key tests read
  // the interface note.
  function void soak_apply(rpk_soak_job job, logic [7:0] status, logic [7:0] expected);
    logic [7:0] op = job.desc.opcode;
    int slot = int'(job.desc.slot);
    bit all = op == 8'(rpk_pkg::OP_ZEROIZE) && job.desc.flags[rpk_pkg::FlagAll];

    if (status == 8'(rpk_pkg::ST_ABORTED)) begin
      if (job.fetches == 0) return;
      if (op == 8'(rpk_pkg::OP_KEY_LOAD) && job.km_taken > 0) begin
        soak_settle(slot, null);
        return;
      end
      soak_next_group++;
      for (int k = 0; k < rpk_pkg::NumSlots; k++) if (all || k == slot) soak_unsure(k, soak_next_group);
      soak_count["aborts leaving a slot unsure"]++;
      return;
    end
    if (status != expected) status = expected;
    if (op == 8'(rpk_pkg::OP_KEY_LOAD))
      soak_settle(slot, status == 8'(rpk_pkg::ST_OK) ? job.key : null);
    else
      for (int k = 0; k < rpk_pkg::NumSlots; k++) if (all || k == slot) soak_settle(k, null);
  endfunction

  function void soak_replay(rpk_soak_job job, longint unsigned now);
    rpk_model_pkg::rpk_prediction x;
    rpk_pkg::record_t record;
    logic [7:0] op = job.desc.opcode;
    logic [7:0] decoded;
    logic [7:0] status;
    int words;
    string what;

    if (soak_uses_slot(job.desc) && soak_group[job.desc.slot] != 0) soak_predict_unsure(job);
    else fw_predict(job);
    x = job.predicted;
    decoded = rpk_model_pkg::rpk_model::decode(job.desc, job.secure);
    words = x.trng_words;

    if (op == 8'(rpk_pkg::OP_KEY_LOAD) && decoded == 8'(rpk_pkg::ST_OK)) begin
      if (job.key == null) fw_fail($sformatf("%s passes decode without a key stream", job.name));
      else if (!key_format_good(job.key)) x.status = 8'(rpk_pkg::ST_KEY_FORMAT);
    end

    // a wait of ENTROPY_TIMEOUT cycles ends a job that still needs a word
    if (job.timed_out) begin
      if (words > 0 && x.status inside {8'(rpk_pkg::ST_OK), 8'(rpk_pkg::ST_VERIFY_FAULT)}) begin
        x.status = 8'(rpk_pkg::ST_ENTROPY_TIMEOUT);
        x.products_known = 0;
        x.products1_known = 0;
      end else begin
        fw_fail($sformatf("%s waited %0d cycles for a TRNG word it does not use", job.name,
                          job.wait_longest));
      end
    end
    stress_resolve_abort(job, job.fetch_cycle, job.record_cycle);
    if (x.reads_operands && x.status == 8'(rpk_pkg::ST_OK))
      fw_allow_write(job.desc.addr_out, 64'(job.desc.len_out));

    fw_check((job.fetches == 1 || job.fetches == 0 && x.status == 8'(rpk_pkg::ST_ABORTED)) &&
                 job.records == 1, $sformatf(
             "ring %0d index %0d: %0d descriptor fetches and %0d record writes, expected one each",
             job.ring,
             job.index,
             job.fetches,
             job.records
             ));
    fw_check_job(job, now - job.doorbell_cycle);
    record = key_record(job);
    status = record.status;

    // TRNG words as the interface note lists them
    if (status == x.status) begin
      if (status inside {8'(rpk_pkg::ST_OK), 8'(rpk_pkg::ST_VERIFY_FAULT)})
        fw_check(job.trng_taken == words, $sformatf(
                 "%s: %0d TRNG words taken, expected %0d", job.name, job.trng_taken, words));
      else if (status == 8'(rpk_pkg::ST_ENTROPY_TIMEOUT))
        fw_check(job.trng_taken < words, $sformatf(
                 "%s: ENTROPY_TIMEOUT after %0d of %0d TRNG words", job.name, job.trng_taken, words));
      else if (status == 8'(rpk_pkg::ST_ABORTED))
        fw_check(job.trng_taken <= words, $sformatf(
                 "%s: %0d TRNG words taken, at most %0d", job.name, job.trng_taken, words));
      else
        fw_check(job.trng_taken == 0, $sformatf(
                 "%s: %0d TRNG words taken on %s", job.name, job.trng_taken,
                 rpk_model_pkg::status_name(status)));
    end

    // one product per ladder step on each multiplier
    if (status == 8'(rpk_pkg::ST_OK) && x.ladder_products > 0)
      fw_check(record.products0 >= x.ladder_products && record.products1 >= x.ladder_products,
               $sformatf(
               "%s: products %0d/%0d below the %0d ladder steps",
               job.name,
               record.products0,
               record.products1,
               x.ladder_products
               ));

    if (op == 8'(rpk_pkg::OP_KEY_LOAD) && decoded == 8'(rpk_pkg::ST_OK) && job.key != null)
      soak_check_key_words(job, status);
    else
      fw_check(!job.km_seen, $sformatf("%s: km_req rose for a job that loads no key", job.name));

    if (op inside {8'(rpk_pkg::OP_KEY_LOAD), 8'(rpk_pkg::OP_ZEROIZE)} &&
        decoded == 8'(rpk_pkg::ST_OK))
      soak_apply(job, status, x.status);

    what = rpk_model_pkg::opcode_name(op);
    if (op == 8'(rpk_pkg::OP_MODEXP_SEC))
      what = job.desc.flags[rpk_pkg::FlagSlotExp] ? "MODEXP_SEC slot" : "MODEXP_SEC memory";
    if (soak_uses_slot(job.desc) && job.desc.flags[rpk_pkg::FlagBlind]) what = {what, " BLIND"};
    soak_count[{what, " ", rpk_model_pkg::status_name(status)}]++;
  endfunction

  function bit soak_vault_holds(int slot, rpk_key key);
    bit [63:0] words[$];
    key_stream(key, words);
    if (key_vault_word(slot, 0) != key_header(key)) return 0;
    foreach (words[i]) if (key_vault_word(slot, i + 1) != words[i]) return 0;
    return 1;
  endfunction

  // Every full slot holds its header and stream, and every empty one was
  // swept, by its ZEROIZE, its failed load or the reset sweep. An unsure
  // slot must be one or the other.
  function void soak_check_vault(int epoch);
    for (int k = 0; k < rpk_pkg::NumSlots; k++) begin
      if (soak_group[k] != 0)
        fw_check(key_vault_nonzero(k) == 0 || soak_vault_holds(k, soak_alternative[k]), $sformatf(
                 "secret_stress epoch %0d: unsure slot %0d is neither swept nor key %s",
                 epoch,
                 k,
                 soak_alternative[k].name
                 ));
      else if (soak_slot_key[k] != null)
        key_check_vault(k, soak_slot_key[k], $sformatf("secret_stress epoch %0d", epoch));
      else key_check_swept(k, $sformatf("secret_stress epoch %0d", epoch));
    end
  endfunction

  task soak_check_epoch(int epoch);
    rpk_soak_job order[$];
    logic [3:0] summary_secure = '0;
    logic [3:0] summary_nonsecure = '0;
    longint unsigned now;

    test_wait_idle(TestJobTimeout);
    now = cycle_now();
    soak_order(order);
    foreach (order[i]) soak_replay(order[i], now);
    stress_check_areas(epoch);
    soak_check_vault(epoch);

    for (int ring = 0; ring < 4; ring++) begin
      int records = 0;
      int posted = fw_pending[ring].size();
      fw_read_expect(fw_ring_reg(ring, FwCons), 1, 0, 32'(fw_prod[ring]), 32'h3ff, $sformatf(
                     "secret_stress ring %0d CONS", ring));
      fw_read_expect(fw_ring_reg(ring, FwRingStatus), 1, 0, {29'b0, fw_prod_phase[ring], 2'b00},
                     32'h7, $sformatf("secret_stress ring %0d RING_STATUS", ring));
      fw_read_expect(fw_ring_reg(ring, FwCtrl), 1, 0, {30'b0, fw_secure[ring], 1'b1}, 32'h3,
                     $sformatf("secret_stress ring %0d CTRL", ring));
      foreach (u_mem.aw_log[i])
      if (u_mem.aw_log[i].addr >= fw_cpl_base[ring] &&
          u_mem.aw_log[i].addr < fw_cpl_base[ring] + 64'(16 * fw_ring_entries(
              ring
          )))
        records++;
      fw_check(records == posted, $sformatf(
               "ring %0d: %0d record writes for %0d descriptors", ring, records, posted));
      fw_read_expect(fw_ring_reg(ring, FwIrqStatus), 1, 0, {30'b0, 1'b0, posted != 0}, 32'h3,
                     $sformatf("secret_stress ring %0d IRQ_STATUS", ring));
      if (posted != 0 && stress_irq_enable[ring]) begin
        summary_secure[ring] = 1;
        if (!fw_secure[ring]) summary_nonsecure[ring] = 1;
      end
      fw_pending[ring].delete();
    end

    fw_read_expect(FwRegIrqSummary, 1, 0, {28'b0, summary_secure}, 32'hf,
                   "secret_stress IRQ_SUMMARY secure");
    fw_read_expect(FwRegIrqSummary, 0, 0, {28'b0, summary_nonsecure}, 32'hf,
                   "secret_stress IRQ_SUMMARY non-secure");
    fw_check(irq_w == (summary_secure != 0), $sformatf(
             "secret_stress epoch %0d: irq %0d with IRQ_SUMMARY 0x%0h", epoch, irq_w, summary_secure
             ));
    for (int ring = 0; ring < 4; ring++)
      fw_write(fw_ring_reg(ring, FwIrqStatus), 32'h3, stress_access(ring));
    wait_cycles(2);
    fw_check(irq_w == 0, "secret_stress: irq high after W1C of every ring");

    fw_clear_logs($sformatf("secret_stress epoch %0d", epoch));
    fw_allow_lo = {};
    fw_allow_hi = {};
    fw_check(u_mem.reads_outstanding == 0 && u_mem.writes_outstanding == 0, $sformatf(
             "secret_stress epoch %0d: AXI transactions open while idle", epoch));
  endtask

  // EPOCHS
  // Per epoch: ENTROPY_TIMEOUT, memory timing and key manager rate, then
  // chunks of jobs on random rings with the TRNG and Q-Channel disturbed
  // until every ring has drained
  task soak_settings(int epoch);
    int rate = ($urandom_range(0, 1) == 0) ? 100 : $urandom_range(5, 90);
    case ($urandom_range(0, 3))
      0, 1: soak_timeout = 0;
      2: soak_timeout = $urandom_range(16, 600);
      default: soak_timeout = $urandom_range(600, 2500);
    endcase
    fw_write(FwRegEntropyTimeout, soak_timeout);
    u_km.set_rate(rate);
    stress_memory(epoch);
    $display("NOTE secret_stress epoch %0d: ENTROPY_TIMEOUT %0d, key manager rate %0d", epoch,
             soak_timeout, rate);
  endtask

  task soak_post_epoch(int quota[rpk_pkg::NumRings], int abort_ring);
    bit abort_done = 0;
    logic [31:0] status;
    forever begin
      int candidates[$];
      candidates = {};
      for (int ring = 0; ring < 4; ring++) if (quota[ring] > 0) candidates.push_back(ring);
      if (candidates.size() == 0 && (abort_ring < 0 || abort_done)) break;

      if (candidates.size() != 0) begin
        int ring, chunk;
        ring  = candidates[$urandom_range(0, candidates.size()-1)];
        chunk = $urandom_range(1, quota[ring]);
        if (ring == abort_ring && !abort_done && chunk == quota[ring] && chunk > 1) chunk--;
        soak_post_some(ring, chunk);
        quota[ring] -= chunk;
        stress_doorbell(ring);
        wait_cycles($urandom_range(0, 3000));
      end

      if (abort_ring >= 0 && !abort_done && ($urandom_range(
              0, 2
          ) == 0 || candidates.size() == 0)) begin
        if ($urandom_range(0, 1) == 1 && fw_pending[abort_ring].size() != 0) begin
          longint unsigned start;
          start = cycle_now();
          do begin
            fw_read(FwRegStatus, status);
          end while (!(status[1] && int'(status[3:2]) == abort_ring) &&
                     cycle_now() - start < 40_000);
          wait_cycles($urandom_range(0, 3000));
        end
        soak_abort(abort_ring, quota[abort_ring]);
        quota[abort_ring] = 0;
        abort_done = 1;
      end
    end
  endtask

  task soak_epoch(int epoch, output int posted);
    int quota[rpk_pkg::NumRings];
    int abort_ring = -1;

    for (int ring = 0; ring < 4; ring++) begin
      int room;
      room = fw_ring_entries(ring) - 1;
      quota[ring] = $urandom_range(0, room < 6 ? room : 6);
      stress_cons_start[ring] = fw_prod[ring];
      stress_progress[ring] = 0;
      stress_aborted[ring] = 0;
    end
    if ($urandom_range(0, 99) < 30) begin
      abort_ring = $urandom_range(0, 3);
      if (quota[abort_ring] == 0) quota[abort_ring] = 1;
    end
    soak_current = null;

    soak_busy = 1;
    fork
      begin
        soak_post_epoch(quota, abort_ring);
        posted = 0;
        for (int ring = 0; ring < 4; ring++) posted += fw_pending[ring].size();
        stress_drain(64'(posted + 1) * TestJobTimeout / 4);
        soak_busy = 0;
      end
      soak_trng();
      soak_qch();
    join
    soak_check_epoch(epoch);
  endtask

  // At least two secure rings for the secret traffic and one non-secure
  function void soak_security(output bit secure[rpk_pkg::NumRings]);
    int count;
    do begin
      count = 0;
      for (int ring = 0; ring < 4; ring++) begin
        secure[ring] = $urandom_range(0, 2) != 0;
        count += secure[ring];
      end
    end while (count < 2 || count == 4);
  endfunction

  task test_secret_stress();
    int jobs_done = 0;
    int epoch = 0;
    bit secure[rpk_pkg::NumRings];

    if (tb_timeout < 64'd60_000_000) tb_timeout = 60_000_000;
    test_start();
    sec_read_all();
    soak_pools();
    rpk_model_pkg::rpk_model::slot_empty_all();
    for (int k = 0; k < rpk_pkg::NumSlots; k++) begin
      soak_slot_key[k] = null;
      soak_alternative[k] = null;
      soak_group[k] = 0;
      soak_planned[k] = null;
    end
    soak_security(secure);
    for (int ring = 0; ring < 4; ring++) stress_setup_ring(ring, secure[ring]);
    fw_clear_logs("secret_stress setup");
    fork
      soak_watch();
    join_none

    while (soak_cost < SoakCycleBudget) begin
      int posted;
      epoch++;
      if (epoch > 1 && $urandom_range(0, 3) == 0) begin
        soak_security(secure);
        for (int ring = 0; ring < 4; ring++)
        if (secure[ring] != fw_secure[ring] || $urandom_range(0, 3) == 0)
          stress_setup_ring(ring, secure[ring]);
        fw_clear_logs("secret_stress setup");
      end
      soak_settings(epoch);
      $display("NOTE secret_stress epoch %0d: sizes %0d %0d %0d %0d, secure %0d%0d%0d%0d", epoch,
               fw_log2size[0], fw_log2size[1], fw_log2size[2], fw_log2size[3], fw_secure[0],
               fw_secure[1], fw_secure[2], fw_secure[3]);
      soak_epoch(epoch, posted);
      jobs_done += posted;
    end

    u_mem.set_aw_waits_for_w(0);
    u_mem.set_backpressure(0);
    u_mem.set_latency(1, 16);
    $display("NOTE secret_stress: %0d jobs in %0d epochs, %0d estimated job cycles", jobs_done,
             epoch, soak_cost);
    foreach (soak_count[name]) $display("NOTE secret_stress: %0d %s", soak_count[name], name);

    // the run must have reached the secret paths it is about
    fw_check(soak_count.exists("KEY_LOAD OK") && soak_count.exists("RSA_CRT_PRIV OK") &&
                 soak_count.exists("MODEXP_SEC slot OK") &&
                 soak_count.exists("MODEXP_SEC slot BLIND OK") &&
                 soak_count.exists("RSA_CRT_PRIV BLIND OK"),
             "secret_stress: no successful KEY_LOAD, RSA_CRT_PRIV or MODEXP_SEC slot job of every kind");
    fw_finish("secret_stress");
  endtask

endclass

// DISPATCH
task automatic run_test_secret_stress(input string name, output bit found);
  rpk_tests_secret_stress tests = new();
  found = 1;
  case (name)
    "secret_stress": tests.test_secret_stress();
    default: found = 0;
  endcase
endtask
