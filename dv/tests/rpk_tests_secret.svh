// SECRET PATH CONSTANTS
localparam logic [11:0] SecRegEntropyTimeout = 12'h010;
localparam longint unsigned SecCycleTarget = 750_000;  // RSA-2048 CRT, BLIND and VERIFY
localparam int SecCtRsaShards = 8;
localparam int SecCtSecShards = 4;
localparam int SecCtSecJobs = 200;
localparam int SecCtLatency = 20;
localparam int SecBoundaryTimeout = 16;  // ENTROPY_TIMEOUT of the boundary sweep
localparam int SecBoundarySpan = 4;  // offsets from T - 4 to T + 4

class rpk_tests_secret extends rpk_tests_keys;

  rpk_key sec_keys[$];
  rpk_key sec_bad_keys[$];
  string sec_slot_key[rpk_pkg::NumSlots];  // key name the testbench loaded into each slot
  int sec_next_slot = 0;

  // Last job's figures
  rpk_pkg::record_t sec_record;
  longint unsigned sec_doorbell_to_aw;

  // KEYS
  function void sec_read(string name, ref rpk_key into[$]);
    rpk_key found[$];
    keys_read({name, ".txt"}, found);
    foreach (found[i]) into.push_back(found[i]);
  endfunction

  function void sec_read_all();
    sec_keys = {};
    sec_bad_keys = {};
    sec_read("keys_rsa", sec_keys);
    sec_read("keys_exp", sec_keys);
    sec_read("secret_keys", sec_keys);
    sec_read("keys_bad", sec_bad_keys);
  endfunction

  function bit sec_e_is(rpk_key key, longint unsigned value);
    return key.rsa && rpk_model_pkg::rpk_bn_cmp(fw_hex(key.e), $sformatf("%0x", value)) == 0;
  endfunction

  // Keys of one size and kind from the key files, corner keys left out
  function void sec_select(int bits, bit rsa, int prime, output rpk_key found[$]);
    found = {};
    foreach (sec_keys[i]) begin
      if (sec_keys[i].bits != bits || sec_keys[i].rsa != rsa) continue;
      if (!rsa && prime >= 0 && sec_keys[i].prime != bit'(prime)) continue;
      if (sec_keys[i].name.substr(0, 3) == "crt_") continue;
      found.push_back(sec_keys[i]);
    end
  endfunction

  function rpk_key sec_named(string name);
    foreach (sec_keys[i]) if (sec_keys[i].name == name) return sec_keys[i];
    fw_fail({"no key named ", name, " in the key files"});
    return null;
  endfunction

  function string sec_hex_of(rpk_model_pkg::byte_q_t q);
    return rpk_model_pkg::bytes_to_hex(q);
  endfunction

  // Loads a key and tells the model, reusing a slot that already holds it
  task sec_load(int ring, rpk_key key, output int slot);
    logic [7:0] status;
    logic [31:0] cons;
    foreach (sec_slot_key[i])
    if (sec_slot_key[i] == key.name) begin
      slot = i;
      return;
    end
    slot = sec_next_slot;
    sec_next_slot = (sec_next_slot + 1) % rpk_pkg::NumSlots;
    key_load(ring, slot, key, status);

    // A load that never completes leaves a zero record, which reads as OK
    fw_read(fw_ring_reg(ring, FwCons), cons);
    if (int'(cons[9:0]) != fw_prod[ring]) begin
      fw_fail($sformatf("KEY_LOAD of %s into slot %0d did not complete", key.name, slot));
      finish_test();
    end
    fw_check(status == 8'(rpk_pkg::ST_OK), $sformatf(
             "KEY_LOAD of %s into slot %0d gave %s", key.name, slot, rpk_model_pkg::status_name(
             status)));
    if (status != 8'(rpk_pkg::ST_OK)) begin
      rpk_model_pkg::rpk_model::slot_empty(slot);
      sec_slot_key[slot] = "";
      return;
    end
    if (key.rsa)
      rpk_model_pkg::rpk_model::slot_fill_rsa(
          slot, key.bits, sec_hex_of(key.n), sec_hex_of(key.e), sec_hex_of(key.p),
          sec_hex_of(key.q), sec_hex_of(key.dp), sec_hex_of(key.dq), sec_hex_of(key.qinv));
    else
      rpk_model_pkg::rpk_model::slot_fill_exp(slot, key.bits, key.prime, sec_hex_of(key.n),
                                              sec_hex_of(key.e));
    sec_slot_key[slot] = key.name;
  endtask

  // The modulus is public, and a result of n - 1 repeats all its words but
  // the lowest, so the key scoreboard must not count them
  function void sec_exempt_modulus(rpk_key key);
    bit [63:0] words[$];
    void'(key_words_of(key.n, test_words(key.bits), words));
    foreach (words[i])
    u_key_sb.exempt(words[i], $sformatf("word %0d of the modulus of %s", i, key.name));
  endfunction

  // MESSAGES
  // Message classes: random below n, 0, 1, n - 1, a multiple of p, a
  // multiple of q
  function void sec_message(rpk_key key, string kind, output rpk_model_pkg::byte_q_t m);
    int len = (key.bits + 7) / 8;
    string hex = "";
    rpk_model_pkg::byte_q_t factor;
    rpk_model_pkg::byte_q_t k;

    case (kind)
      "random": begin
        fw_random_below(key.n, len, m);
        return;
      end
      "n_minus_1": begin
        sec_exempt_modulus(key);
        m = key.n;
        for (int i = m.size() - 1; i >= 0; i--) begin
          m[i] = m[i] - 8'h01;
          if (m[i] != 8'hff) break;
        end
        return;
      end
      "zero": hex = "0";
      "one": hex = "1";
      "kp", "kq": begin
        factor = (kind == "kp") ? key.p : key.q;
        fw_random_below((kind == "kp") ? key.q : key.p, factor.size(), k);
        if (rpk_model_pkg::rpk_bn_cmp(sec_hex_of(k), "0") == 0) k[k.size()-1] = 8'h01;
        hex = rpk_model_pkg::rpk_bn_mod_mul(sec_hex_of(k), sec_hex_of(factor), sec_hex_of(key.n));
      end
      default: fw_fail({"unknown message kind ", kind});
    endcase
    if (!rpk_model_pkg::hex_to_bytes(hex, len, m)) fw_fail({"message ", kind, " does not fit"});
  endfunction

  // JOB BUILDING
  // Operand and output at random byte offsets, unless `fixed` asks for one
  // layout for every job. A slot job writes all 8s bytes of its result.
  function rpk_model_pkg::rpk_job sec_slot_job(logic [7:0] opcode, int slot, rpk_key key,
                                               rpk_model_pkg::byte_q_t a, logic [7:0] flags,
                                               string name, bit fixed = 0);
    rpk_model_pkg::rpk_job job = fw_job(opcode, key.bits);
    int s = test_words(key.bits);
    int len_out = 8 * s;
    int offset_a = fixed ? 0 : $urandom_range(0, 15);
    int offset_out = fixed ? 0 : $urandom_range(0, 15);
    rpk_model_pkg::byte_q_t none;
    none = {};
    job.name = name;
    job.desc.slot = 3'(slot);
    job.desc.flags = flags | ((opcode == 8'(rpk_pkg::OP_MODEXP_SEC)) ? 8'h04 : 8'h00);
    fw_place(job, a, none, none, len_out, offset_a, 0, 0, offset_out);
    return job;
  endfunction

  // RUNNING ONE JOB
  // Strobed bytes of this job's W beats inside [addr, addr + len)
  function int sec_bytes_written(longint unsigned addr, int len);
    int count = 0;
    foreach (u_mem.w_log[i])
    for (int lane = 0; lane < 16; lane++) begin
      longint unsigned at = u_mem.w_log[i].addr + 64'(lane);
      if (u_mem.w_log[i].strb[lane] && at >= addr && at < addr + 64'(len)) count++;
    end
    return count;
  endfunction

  function longint unsigned sec_record_aw(int ring, int index);
    longint unsigned addr = fw_cpl_base[ring] + 64'(16 * index);
    foreach (u_mem.aw_log[i]) if (u_mem.aw_log[i].addr == addr) return u_mem.aw_log[i].cycle;
    fw_fail($sformatf("ring %0d index %0d: no record AW in the log", ring, index));
    return 0;
  endfunction

  // Posts one job alone, runs it and adds the secret-path checks to the
  // record checks of fw_run. A status override replaces the model's status
  // for outcomes set by the test (TRNG timeout).
  task sec_run(int ring, rpk_model_pkg::rpk_job job, longint unsigned timeout,
               logic [7:0] status_override = 8'hff);
    rpk_model_pkg::byte_q_t bytes;
    rpk_model_pkg::rpk_prediction x;
    bit done;
    int taken;
    int expected_words;
    int written;
    longint unsigned doorbell;

    fw_clear_logs(job.name);
    u_trng.clear_log();
    fw_post(ring, job);
    x = job.predicted;
    if (status_override != 8'hff) begin
      x.status = status_override;
      x.products_known = 0;
      x.products1_known = 0;
    end
    fw_doorbell(ring);
    doorbell = race_last_write(fw_ring_reg(ring, FwProd));
    fw_wait_ring(ring, timeout, done);
    if (!done) begin
      // Later jobs would only queue behind the stuck one
      fw_pending[ring].delete();
      finish_test();
    end
    fw_check_ring(ring);

    fw_mem_read(fw_cpl_base[ring] + 64'(16 * job.index), 16, bytes);
    sec_record = rpk_model_pkg::record_from_bytes(bytes);
    sec_doorbell_to_aw = sec_record_aw(ring, job.index) - doorbell;

    // Random words as the interface note lists them, none for a rejected job
    taken = u_trng.words_taken.size();
    if (sec_record.status == x.status && status_override == 8'hff) begin
      expected_words = (x.status == 8'(rpk_pkg::ST_OK) ||
                        x.status == 8'(rpk_pkg::ST_VERIFY_FAULT)) ? x.trng_words : 0;
      fw_check(taken == expected_words, $sformatf(
               "%s: %0d TRNG words taken, expected %0d", job.name, taken, expected_words));
    end

    // Both ladder branches run one product per step
    if (sec_record.status == 8'(rpk_pkg::ST_OK) && x.ladder_products > 0)
      fw_check(sec_record.products0 >= x.ladder_products &&
                   sec_record.products1 >= x.ladder_products, $sformatf(
               "%s: products %0d/%0d below the %0d ladder steps",
               job.name,
               sec_record.products0,
               sec_record.products1,
               x.ladder_products
               ));

    // A job that does not end OK issues no write into its output area
    if (x.reads_operands && sec_record.status != 8'(rpk_pkg::ST_OK)) begin
      written = sec_bytes_written(job.desc.addr_out, int'(job.desc.len_out));
      fw_check(written == 0, $sformatf(
               "%s: %0d output bytes written on status %s",
               job.name,
               written,
               rpk_model_pkg::status_name(
                   sec_record.status
               )
               ));
    end
  endtask

  task sec_setup(int watchdog);
    if (tb_timeout < 64'(watchdog)) tb_timeout = 64'(watchdog);
    test_start();
    race_monitor_start();
    sec_read_all();
    rpk_model_pkg::rpk_model::slot_empty_all();
    fw_ring_setup(0, 2, 1);
    fw_ring_setup(1, 2, 0);
  endtask

  // Ring timeout of one job: two blinded ladders of 64(s + 1) steps at the
  // product time of the unit note, plus loads, sweeps and the check
  function longint unsigned sec_job_budget(int bits);
    int s = test_words(bits);
    int period = (s > 11) ? s : 11;
    longint unsigned product = 64'(22 + (s - 1) * period + s);
    return 64'(64 * (s + 1)) * product * 2 + 200_000;
  endfunction

  // RSA_CRT_PRIV
  task test_rsa_crt_priv();
    int bits = test_bits(2048);
    int s = test_words(bits);
    rpk_key keys[$];
    rpk_key key;
    logic [7:0] combos[$];
    string kinds[$] = '{"random", "zero", "one", "n_minus_1", "kp", "kq"};
    int per_combo;
    int count = 0;
    int slot;
    longint unsigned budget;
    rpk_model_pkg::byte_q_t m;

    budget = sec_job_budget(bits / 2) * 2;
    sec_setup(60_000_000);
    sec_python_check(bits);
    sec_select(bits, 1, -1, keys);
    if (keys.size() == 0) begin
      fw_fail($sformatf("no RSA key of %0d bits in the key files", bits));
      fw_finish("rsa_crt_priv");
      return;
    end

    // Flag combinations, split in two runs by seed at 4,096 bits
    combos = '{8'h00, 8'h01, 8'h02, 8'h03};
    if (bits >= 4096) combos = (tb_seed % 2 == 0) ? '{8'h00, 8'h03} : '{8'h01, 8'h02};
    per_combo = (bits <= 1024) ? kinds.size() : (bits <= 2048) ? 2 : 1;

    foreach (combos[c]) begin
      for (int j = 0; j < per_combo; j++) begin
        rpk_model_pkg::rpk_job job;
        string kind = (per_combo == kinds.size()) ? kinds[j] :
            (j == 0 && per_combo > 1) ? string'("random") : kinds[(tb_seed + c + j) % kinds.size()];
        // The key shifts with the combination, so a message kind meets
        // several keys and VERIFY meets e = 3 and e = 65537 where both exist
        key = keys[(count + c + tb_seed) % keys.size()];
        count++;
        sec_load(0, key, slot);
        sec_message(key, kind, m);
        job = sec_slot_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), slot, key, m, combos[c], $sformatf(
                           "crt_%s_%s_flags%0d", key.name, kind, combos[c]));
        sec_run(0, job, budget);
      end
    end

    // m at least n
    key = keys[tb_seed % keys.size()];
    sec_load(0, key, slot);
    sec_run(0, sec_slot_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), slot, key, key.n, 8'h03,
                            "crt_m_equals_n"), budget);
    m = {};
    for (int i = 0; i < 8 * s; i++) m.push_back(8'hff);
    sec_run(0, sec_slot_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), slot, key, m, 8'h01,
                            "crt_m_all_ones"), budget);

    sec_wrong_key(bits, budget);
    sec_corner_keys(bits, budget);
    fw_finish("rsa_crt_priv");
  endtask

  // A key whose dp is wrong: VERIFY must catch it and write nothing, and
  // without VERIFY the wrong result is written. With BLIND alone the result
  // depends on the blinding factor, so the model cannot give it.
  task sec_wrong_key(int bits, longint unsigned budget);
    rpk_model_pkg::byte_q_t m;
    int slot;
    logic [7:0] flags[4] = '{8'h02, 8'h03, 8'h00, 8'h01};
    foreach (sec_bad_keys[i]) begin
      rpk_key key = sec_bad_keys[i];
      string expect_hex;
      if (!key.rsa || key.bits != bits || key.name.substr(0, 5) != "bad_dp") continue;
      fw_check(sec_dp_wrong(key), {key.name, ": dp agrees with d"});
      sec_load(0, key, slot);
      foreach (flags[f]) begin
        rpk_model_pkg::rpk_job job;
        // A message that is 0 mod p hides a wrong dp
        do sec_message(key, "random", m);
        while (rpk_model_pkg::rpk_bn_cmp(
            rpk_model_pkg::rpk_bn_mod(sec_hex_of(m), sec_hex_of(key.p)), "1") <= 0);
        job = sec_slot_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), slot, key, m, flags[f], $sformatf(
                           "wrong_dp_%s_flags%0d", key.name, flags[f]));
        job.output_unpredicted = flags[f] == 8'h01;
        sec_run(0, job, budget);
        expect_hex = rpk_model_pkg::rpk_bn_mod_exp(sec_hex_of(m), sec_hex_of(key.d), sec_hex_of(
                                                   key.n));
        if (flags[f][1])
          fw_check(job.predicted.status == 8'(rpk_pkg::ST_VERIFY_FAULT), $sformatf(
                   "%s: model predicts %s for a wrong dp", job.name, rpk_model_pkg::status_name(
                   job.predicted.status)));
        else if (flags[f][0]) sec_check_blinded_wrong(job, key, expect_hex);
        else
          fw_check(rpk_model_pkg::rpk_bn_cmp(job.predicted.result_hex, expect_hex) != 0, {
                   job.name, ": model result equals m^d mod n for a wrong dp"});
      end
    end
  endtask

  // BLIND without VERIFY on a wrong dp. The record must say OK and the
  // whole output must be written. The q half has the right exponent, and
  // r^(e dq) r^-1 is 1 mod q, so the result must agree with m^d mod n
  // modulo q and differ from it as a whole.
  function void sec_check_blinded_wrong(rpk_model_pkg::rpk_job job, rpk_key key,
                                        string expect_hex);
    rpk_model_pkg::byte_q_t out;
    string out_hex;
    string q_hex = sec_hex_of(key.q);
    int len = int'(job.desc.len_out);
    int written = sec_bytes_written(job.desc.addr_out, len);

    fw_check(sec_record.status == 8'(rpk_pkg::ST_OK), $sformatf(
             "%s: status %s, expected OK", job.name, rpk_model_pkg::status_name(sec_record.status)));
    fw_check(written == len, $sformatf(
             "%s: %0d of the %0d output bytes written", job.name, written, len));
    fw_mem_read(job.desc.addr_out, len, out);
    out_hex = sec_hex_of(out);
    fw_check(rpk_model_pkg::rpk_bn_cmp(out_hex, sec_hex_of(key.n)) < 0, {
             job.name, ": result ", out_hex, " not below n"});
    fw_check(rpk_model_pkg::rpk_bn_cmp(out_hex, expect_hex) != 0, {
             job.name, ": result equals m^d mod n for a wrong dp"});
    fw_check(rpk_model_pkg::rpk_bn_cmp(rpk_model_pkg::rpk_bn_mod(out_hex, q_hex),
                                       rpk_model_pkg::rpk_bn_mod(expect_hex, q_hex)) == 0, {
             job.name, ": result ", out_hex, " differs from m^d mod n modulo q"});
  endfunction

  function bit sec_dp_wrong(rpk_key key);
    return rpk_model_pkg::rpk_bn_cmp(
        rpk_model_pkg::rpk_bn_mod_exp("2", sec_hex_of(key.dp), sec_hex_of(key.p)),
        rpk_model_pkg::rpk_bn_mod_exp("2", sec_hex_of(key.d), sec_hex_of(key.p))) != 0;
  endfunction

  // Ladder exponents 1 and 0 on both halves: e = d = dp = dq = 1 under
  // every flag combination, and dp = dq = 0 without BLIND or VERIFY. The
  // interface note gives 0^0 = 1 only for MODEXP_SEC, so BLIND on a zero
  // half exponent is not run.
  task sec_corner_keys(int bits, longint unsigned budget);
    rpk_model_pkg::byte_q_t m;
    int slot;
    rpk_key key;
    if (bits != 1024) return;
    key = sec_named("crt_exp_1_1024");
    if (key == null) return;
    sec_load(0, key, slot);
    for (int f = 0; f < 4; f++) begin
      sec_message(key, (f % 2 == 0) ? string'("random") : string'("zero"), m);
      sec_run(0, sec_slot_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), slot, key, m, 8'(f), $sformatf(
                              "crt_exp_1_flags%0d", f)), budget);
    end
    key = sec_named("crt_exp_0_1024");
    if (key == null) return;
    sec_load(0, key, slot);
    foreach (m[i]) m[i] = 8'h00;
    sec_run(0, sec_slot_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), slot, key, m, 8'h00, "crt_exp_0_m0"),
            budget);
    sec_message(key, "kp", m);
    sec_run(0, sec_slot_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), slot, key, m, 8'h00, "crt_exp_0_kp"),
            budget);
  endtask

  // The model's CRT prediction against Python pow for the corner messages of
  // secret_crt.txt. These run on the model only.
  function void sec_python_check(int bits);
    int fd;
    string line;
    int checked = 0;
    fd = $fopen(test_case_path("secret_crt"), "r");
    if (fd == 0) begin
      fw_fail("secret_crt case file cannot be opened");
      return;
    end
    while ($fgets(line, fd) > 0) begin
      string name, tag, a_hex, out_hex;
      rpk_key key;
      rpk_model_pkg::rpk_desc d;
      rpk_model_pkg::rpk_prediction x;
      rpk_model_pkg::byte_q_t a, none;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "crt key=%s m=%s a=%s out=%s", name, tag, a_hex, out_hex) != 4) begin
        fw_fail({"secret_crt: unparsed line ", line});
        continue;
      end
      key = null;
      foreach (sec_keys[i]) if (sec_keys[i].name == name) key = sec_keys[i];
      if (key == null) begin
        fw_fail({"secret_crt: unknown key ", name});
        continue;
      end
      if (key.bits != bits) continue;
      rpk_model_pkg::rpk_model::slot_fill_rsa(
          7, key.bits, sec_hex_of(key.n), sec_hex_of(key.e), sec_hex_of(key.p), sec_hex_of(key.q),
          sec_hex_of(key.dp), sec_hex_of(key.dq), sec_hex_of(key.qinv));
      d = new();
      d.opcode = 8'(rpk_pkg::OP_RSA_CRT_PRIV);
      d.slot = 3'd7;
      d.bits = 13'(bits);
      d.len_a = 16'(a_hex.len() / 2);
      d.len_out = 16'(8 * ((bits + 63) / 64));
      d.addr_a = FwDataArea;
      d.addr_out = FwDataArea + 64'h1000;
      void'(rpk_model_pkg::hex_string_bytes(a_hex, a));
      none = {};
      x = rpk_model_pkg::rpk_model::predict(d, 1, a, none, none);
      fw_check(x.status == 8'(rpk_pkg::ST_OK) &&
                   rpk_model_pkg::rpk_bn_cmp(x.result_hex, out_hex) == 0, $sformatf(
               "model CRT of %s m=%s gives %s, Python pow %s", name, tag, x.result_hex, out_hex));
      checked++;
    end
    $fclose(fd);
    // Runs before any load, so slot 7 goes back to empty
    rpk_model_pkg::rpk_model::slot_empty(7);
    $display("NOTE rsa_crt_priv: %0d model results checked against Python pow", checked);
  endfunction

  // MODEXP_SEC
  task test_modexp_sec();
    int bits = test_bits(128);
    int s = test_words(bits);
    rpk_model_pkg::rpk_case cases[$];
    rpk_model_pkg::rpk_job job;
    rpk_key keys[$];
    rpk_model_pkg::byte_q_t base;
    longint unsigned budget = sec_job_budget(bits) + 64'(4096 * 4200);
    int matched = 0;
    int slot;

    sec_setup(60_000_000);

    // Exponent in memory, on the non-secure ring
    test_load_cases("secret_modexp", cases);
    foreach (cases[i]) begin
      if (cases[i].bits != bits) continue;
      matched++;
      job = fw_job_from_case(cases[i], $urandom_range(0, 15));
      sec_run(1, job, budget);
    end
    fw_check(matched > 0, $sformatf("no MODEXP_SEC case at %0d bits", bits));

    // BLIND needs a slot
    fw_random_modulus(bits, base);
    job = fw_job(8'(rpk_pkg::OP_MODEXP_SEC), bits, 17);
    fw_place(job, '{8'h05}, '{8'h01, 8'h00, 8'h01}, base, 8 * s);
    job.desc.flags = 8'h01;
    job.name = "sec_blind_without_slot";
    sec_run(1, job, budget);

    // Exponent from an EXP slot. A slot ladder has 64s steps, so above
    // s = 16 one key runs, and above 2,048 bits none (see modexp_sec_blind).
    sec_select(bits, 0, -1, keys);
    if (bits > 2048) keys = {};
    if (s > 16 && keys.size() > 1) keys = '{keys[tb_seed % keys.size()]};
    foreach (keys[k]) begin
      string kinds[$] = '{"random", "zero", "one", "n_minus_1"};
      if (s > 16) kinds = '{"random"};
      sec_load(0, keys[k], slot);
      foreach (kinds[i]) begin
        sec_message(keys[k], kinds[i], base);
        sec_run(0, sec_slot_job(8'(rpk_pkg::OP_MODEXP_SEC), slot, keys[k], base, 8'h00,
                                $sformatf("sec_slot_%s_%s", keys[k].name, kinds[i])), budget);
      end
      sec_run(0, sec_slot_job(8'(rpk_pkg::OP_MODEXP_SEC), slot, keys[k], keys[k].n, 8'h00,
                              $sformatf("sec_slot_%s_base_n", keys[k].name)), budget);
      // BLIND on a slot not marked prime
      if (!keys[k].prime)
        sec_run(0, sec_slot_job(8'(rpk_pkg::OP_MODEXP_SEC), slot, keys[k], '{8'h02}, 8'h01,
                                $sformatf("sec_slot_%s_blind_not_prime", keys[k].name)), budget);
    end
    fw_finish("modexp_sec");
  endtask

  // BLIND on prime EXP slots: bases random, 0, 1 and N - 1 against random,
  // zero and one exponents up to s = 16, one random job on one key above
  task test_modexp_sec_blind();
    int bits = test_bits(512);
    rpk_key keys[$];
    string kinds[$] = '{"random", "zero", "one", "n_minus_1"};
    rpk_model_pkg::byte_q_t base;
    longint unsigned budget = sec_job_budget(bits);
    int slot;

    sec_setup(60_000_000);
    sec_select(bits, 0, 1, keys);
    fw_check(keys.size() > 0, $sformatf("no prime EXP key of %0d bits in the key files", bits));
    if (test_words(bits) > 16) begin
      kinds = '{"random"};
      if (keys.size() > 1) keys = '{keys[tb_seed % keys.size()]};
    end
    foreach (keys[k]) begin
      sec_load(0, keys[k], slot);
      foreach (kinds[i]) begin
        sec_message(keys[k], kinds[i], base);
        sec_run(0, sec_slot_job(8'(rpk_pkg::OP_MODEXP_SEC), slot, keys[k], base, 8'h01,
                                $sformatf("sec_blind_%s_%s", keys[k].name, kinds[i])), budget);
      end
    end
    fw_finish("modexp_sec_blind");
  endtask

  // TRNG
  bit sec_job_done;

  // Waits until trng_ready has been high for `cycles` cycles in a row, or
  // until the job has ended
  task sec_wait_starved(int cycles, output bit seen);
    int run = 0;
    seen = 0;
    while (!sec_job_done) begin
      @(posedge clk);
      run = trng_ready ? run + 1 : 0;
      if (run >= cycles) begin
        seen = 1;
        return;
      end
    end
  endtask

  task sec_wait_words(int count);
    while (u_trng.words_taken.size() < count && !sec_job_done) @(posedge clk);
  endtask

  task test_trng();
    rpk_key rsa_keys[$];
    rpk_key rsa;
    rpk_key prime;
    rpk_model_pkg::byte_q_t m;
    rpk_model_pkg::rpk_job job;
    bit seen;
    int rsa_slot;
    int prime_slot;
    longint unsigned budget = sec_job_budget(1024) * 4;

    sec_setup(40_000_000);

    // ENTROPY_TIMEOUT register
    fw_read_expect(SecRegEntropyTimeout, 1, 0, 32'h0, '1, "ENTROPY_TIMEOUT after reset");
    fw_write(SecRegEntropyTimeout, 32'h1234_5678);
    fw_read_expect(SecRegEntropyTimeout, 0, 0, 32'h1234_5678, '1, "ENTROPY_TIMEOUT non-secure read");
    fw_write_expect(SecRegEntropyTimeout, 32'h1, 0, 1, "ENTROPY_TIMEOUT non-secure write");
    fw_read_expect(SecRegEntropyTimeout, 1, 0, 32'h1234_5678, '1,
                   "ENTROPY_TIMEOUT after a refused write");
    fw_write(SecRegEntropyTimeout, 32'h0);

    sec_select(1024, 1, -1, rsa_keys);
    fw_check(rsa_keys.size() > 0, "no RSA-1024 key in the key files");
    prime = sec_named("prime_512_random");
    if (rsa_keys.size() == 0 || prime == null) begin
      fw_finish("trng");
      return;
    end
    rsa = rsa_keys[0];
    sec_load(0, rsa, rsa_slot);
    sec_load(0, prime, prime_slot);

    // Words per job
    sec_message(rsa, "random", m);
    sec_run(0, sec_slot_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), rsa_slot, rsa, m, 8'h03,
                            "words_rsa_blind"), budget);
    sec_run(0, sec_slot_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), rsa_slot, rsa, m, 8'h02,
                            "words_rsa_plain"), budget);
    sec_message(prime, "random", m);
    sec_run(0, sec_slot_job(8'(rpk_pkg::OP_MODEXP_SEC), prime_slot, prime, m, 8'h01,
                            "words_sec_blind"), budget);
    sec_run(0, sec_slot_job(8'(rpk_pkg::OP_MODEXP_SEC), prime_slot, prime, m, 8'h00,
                            "words_sec_plain"), budget);

    // Starvation in mid-fill that ends, with no timeout and with one that is
    // longer than the starvation
    for (int variant = 0; variant < 2; variant++) begin
      fw_write(SecRegEntropyTimeout, variant == 0 ? 32'h0 : 32'd20_000);
      sec_message(rsa, "random", m);
      job = sec_slot_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), rsa_slot, rsa, m, 8'h03, $sformatf(
                         "starve_rsa_%s", variant == 0 ? string'("no_timeout") : string'("timeout_20000")));
      sec_job_done = 0;
      fork
        begin
          sec_run(0, job, budget);
          sec_job_done = 1;
        end
        begin
          sec_wait_words(5);
          u_trng.set_starve(1);
          sec_wait_starved(3_000, seen);
          fw_check(seen, {job.name, ": trng_ready not held for 3,000 cycles while starved"});
          u_trng.set_starve(0);
        end
      join
    end

    // Timeout reached. The RSA job takes the word the model still holds and
    // times out on the next, which leaves the model with none for MODEXP_SEC.
    fw_write(SecRegEntropyTimeout, 32'd500);
    u_trng.set_starve(1);
    sec_message(rsa, "random", m);
    sec_run(0, sec_slot_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), rsa_slot, rsa, m, 8'h03,
                            "timeout_rsa"), budget, 8'(rpk_pkg::ST_ENTROPY_TIMEOUT));
    fw_check(sec_record.cycles >= 500, $sformatf(
             "timeout_rsa: record cycles %0d below the 500-cycle timeout", sec_record.cycles));
    sec_message(prime, "random", m);
    sec_run(0, sec_slot_job(8'(rpk_pkg::OP_MODEXP_SEC), prime_slot, prime, m, 8'h01,
                            "timeout_sec"), budget, 8'(rpk_pkg::ST_ENTROPY_TIMEOUT));
    fw_check(u_trng.words_taken.size() == 0, $sformatf(
             "timeout_sec: %0d TRNG words taken from a starved source", u_trng.words_taken.size()));

    // The source is still starved and holds no word, so this wait for the
    // single MODEXP_SEC word starves until the source resumes
    fw_write(SecRegEntropyTimeout, 32'h0);
    job = sec_slot_job(8'(rpk_pkg::OP_MODEXP_SEC), prime_slot, prime, m, 8'h01, "starve_sec");
    sec_job_done = 0;
    fork
      begin
        sec_run(0, job, budget);
        sec_job_done = 1;
      end
      begin
        sec_wait_starved(3_000, seen);
        fw_check(seen, {job.name, ": trng_ready not held for 3,000 cycles while starved"});
        u_trng.set_starve(0);
      end
    join

    // Recovery, then a slow source
    sec_run(0, sec_slot_job(8'(rpk_pkg::OP_MODEXP_SEC), prime_slot, prime, m, 8'h01,
                            "after_timeout_sec"), budget);
    u_trng.set_rate(3);
    sec_message(rsa, "random", m);
    sec_run(0, sec_slot_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), rsa_slot, rsa, m, 8'h03,
                            "slow_source_rsa"), budget);
    u_trng.set_rate(100);

    sec_trng_boundary(budget);
    fw_finish("trng");
  endtask

  // TIMEOUT BOUNDARY
  // TRNG port of the last boundary job, as cycles (0 for none)
  longint unsigned sec_ready_rise;
  longint unsigned sec_valid_first;
  longint unsigned sec_handshake;
  int sec_ready_cycles;

  // Offers the word `offset` cycles after trng_ready rises and follows the
  // port every cycle. A wait that has lasted `timeout` cycles without a word
  // has timed out, so trng_ready must stay low from then on. When the wait
  // ends without a word the job's prediction becomes ENTROPY_TIMEOUT, and a
  // word taken keeps the prediction of the model.
  task sec_watch_trng(rpk_model_pkg::rpk_job job, int timeout, int offset);
    int waited = 0;
    bit gave_up = 0;
    sec_ready_rise = 0;
    sec_valid_first = 0;
    sec_handshake = 0;
    sec_ready_cycles = 0;
    while (!sec_job_done) begin
      @(posedge clk);
      if (trng_valid && sec_valid_first == 0) sec_valid_first = cycle_now();

      if (!trng_ready) begin
        if (waited > 0 && sec_handshake == 0 && !gave_up) begin
          gave_up = 1;
          fw_check(waited >= timeout - 1, $sformatf(
                   "%s: trng_ready fell in cycle %0d after a wait of %0d cycles, ENTROPY_TIMEOUT %0d",
                   job.name,
                   cycle_now(),
                   waited,
                   timeout
                   ));
          job.predicted.status = 8'(rpk_pkg::ST_ENTROPY_TIMEOUT);
          job.predicted.products_known = 0;
          job.predicted.products1_known = 0;
        end
        continue;
      end

      sec_ready_cycles++;
      if (sec_ready_rise == 0) begin
        sec_ready_rise = cycle_now();
        u_trng.offer_at(sec_ready_rise + 64'(offset));
      end
      if (sec_handshake != 0) continue;
      if (waited >= timeout || gave_up)
        fw_fail($sformatf(
                "%s: trng_ready high in cycle %0d after a wait of %0d cycles without a word, ENTROPY_TIMEOUT %0d",
                job.name,
                cycle_now(),
                waited,
                timeout
                ));
      if (trng_valid) sec_handshake = cycle_now();
      else waited++;
    end
  endtask

  // A word offered on each cycle around the end of one wait, one
  // MODEXP_SEC job with BLIND per offset
  task sec_trng_boundary(longint unsigned budget);
    rpk_key key = sec_named("prime128");
    rpk_model_pkg::byte_q_t m;
    rpk_model_pkg::rpk_job job;
    int slot;
    if (key == null) return;
    sec_load(0, key, slot);

    // No word may wait on the port when a sweep job starts
    u_trng.set_starve(1);
    sec_trng_drain(slot, key, budget, "boundary_drain_start");
    fw_write(SecRegEntropyTimeout, 32'(SecBoundaryTimeout));

    for (int offset = SecBoundaryTimeout - SecBoundarySpan;
         offset <= SecBoundaryTimeout + SecBoundarySpan; offset++) begin
      sec_message(key, "random", m);
      job = sec_slot_job(8'(rpk_pkg::OP_MODEXP_SEC), slot, key, m, 8'h01, $sformatf(
                         "boundary_offset_%0d", offset));
      sec_job_done = 0;
      fork
        begin
          sec_run(0, job, budget);
          sec_job_done = 1;
        end
        sec_watch_trng(job, SecBoundaryTimeout, offset);
      join

      fw_check(sec_ready_rise != 0, {job.name, ": trng_ready never rose"});
      fw_check(sec_ready_rise == 0 || sec_valid_first == sec_ready_rise + 64'(offset), $sformatf(
               "%s: word first offered in cycle %0d, trng_ready rose in cycle %0d",
               job.name,
               sec_valid_first,
               sec_ready_rise
               ));
      fw_check(sec_handshake == 0 || sec_record.status != 8'(rpk_pkg::ST_ENTROPY_TIMEOUT),
               $sformatf(
               "%s: word taken in cycle %0d, %0d cycles after trng_ready rose, and the job ended with ENTROPY_TIMEOUT",
               job.name,
               sec_handshake,
               sec_handshake - sec_ready_rise
               ));
      $display("NOTE trng boundary: offset %0d, trng_ready high %0d cycles, word %s, status %s",
               offset, sec_ready_cycles,
               sec_handshake == 0 ? string'("not taken") :
               $sformatf("taken %0d cycles after the rise", sec_handshake - sec_ready_rise),
               rpk_model_pkg::status_name(sec_record.status));
      sec_trng_drain(slot, key, budget, $sformatf("boundary_drain_%0d", offset));
    end
    fw_write(SecRegEntropyTimeout, 32'h0);
    u_trng.set_starve(0);
  endtask

  // A word left on the port is taken by the next BLIND job
  task sec_trng_drain(int slot, rpk_key key, longint unsigned budget, string name);
    rpk_model_pkg::byte_q_t m;
    if (!u_trng.valid) return;
    sec_message(key, "random", m);
    sec_run(0, sec_slot_job(8'(rpk_pkg::OP_MODEXP_SEC), slot, key, m, 8'h01, name), budget);
    fw_check(!u_trng.valid, {name, ": the word on the port was not taken"});
  endtask

  // EXP SLOTS ABOVE 2,048 BITS
  // One job without BLIND on the key of secret_slot.txt of this size
  task test_modexp_sec_slot();
    int bits = test_bits(3072);
    longint unsigned budget = sec_job_budget(bits);
    int fd;
    int slot;
    int matched = 0;
    string line;

    sec_setup(60_000_000);
    fd = $fopen(test_case_path("secret_slot"), "r");
    if (fd == 0) begin
      fw_fail("secret_slot case file cannot be opened");
      fw_finish("modexp_sec_slot");
      return;
    end
    while ($fgets(line, fd) > 0) begin
      string name, a_hex, out_hex;
      rpk_key key;
      rpk_model_pkg::byte_q_t a;
      rpk_model_pkg::rpk_job job;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "slot key=%s a=%s out=%s", name, a_hex, out_hex) != 3) begin
        fw_fail({"secret_slot: unparsed line ", line});
        continue;
      end
      key = sec_named(name);
      if (key == null || key.bits != bits) continue;
      matched++;
      void'(rpk_model_pkg::hex_string_bytes(a_hex, a));
      sec_load(0, key, slot);
      job = sec_slot_job(8'(rpk_pkg::OP_MODEXP_SEC), slot, key, a, 8'h00, {"sec_slot_", name});
      sec_run(0, job, budget);
      fw_check(job.predicted.status == 8'(rpk_pkg::ST_OK) &&
                   rpk_model_pkg::rpk_bn_cmp(job.predicted.result_hex, out_hex) == 0, $sformatf(
               "%s: model gives %s, Python pow %s", job.name, job.predicted.result_hex, out_hex));
    end
    $fclose(fd);
    fw_check(matched > 0, $sformatf("no secret_slot case at %0d bits", bits));
    fw_finish("modexp_sec_slot");
  endtask

  // RSA-2048 CYCLE TARGET
  task test_rsa2048_cycles();
    rpk_key keys[$];
    rpk_key key;
    bit ok;
    rpk_model_pkg::byte_q_t m;
    int slot;

    sec_setup(4_000_000);
    sec_select(2048, 1, -1, keys);
    key = null;
    foreach (keys[i]) if (key == null && sec_e_is(keys[i], 65537)) key = keys[i];
    if (key == null) begin
      fw_fail("no RSA-2048 key with e = 65537 in the key files");
      fw_finish("rsa2048_cycles");
      return;
    end
    u_mem.set_fixed_latency(100);
    sec_load(0, key, slot);
    sec_message(key, "random", m);
    sec_run(0, sec_slot_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), slot, key, m, 8'h03, "rsa2048_cycles"),
            3_000_000);
    ok = sec_record.status == 8'(rpk_pkg::ST_OK);
    $display("RSA2048_CYCLES doorbell_to_record=%0d record=%0d target=%0d %s", sec_doorbell_to_aw,
             sec_record.cycles, SecCycleTarget,
             !ok ? {"not measured, status ", rpk_model_pkg::status_name(sec_record.status)} :
             sec_doorbell_to_aw <= SecCycleTarget ? string'("met") : string'("MISSED"));
    fw_check(ok, "rsa2048_cycles: the job did not complete OK");
    fw_check(sec_doorbell_to_aw <= SecCycleTarget, $sformatf(
             "RSA-2048 CRT took %0d cycles from doorbell to record, target %0d",
             sec_doorbell_to_aw,
             SecCycleTarget
             ));
    fw_finish("rsa2048_cycles");
  endtask

  // CONSTANT TIME
  // Every job of a shard must give the figures of its first job. The shards
  // are compared with each other from their CONSTANT_TIME lines.
  function void sec_ct_compare(string name, int index, longint unsigned figures[4],
                               ref longint unsigned first[4], ref int differ);
    if (index == 0) begin
      first = figures;
      return;
    end
    tb_check_count++;
    if (figures != first) begin
      differ++;
      tb_error($sformatf(
               "%s: cycles %0d p0 %0d p1 %0d doorbell %0d, first job %0d %0d %0d %0d",
               name,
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
  endfunction

  task test_constant_time();
    int bits = test_bits(1024);
    bit rsa = bits == 1024;
    int shard = rsa ? tb_seed % SecCtRsaShards : tb_seed % SecCtSecShards;
    rpk_key keys[$];
    rpk_key key;
    rpk_model_pkg::byte_q_t m;
    rpk_model_pkg::rpk_job job;
    longint unsigned figures[4];
    longint unsigned first[4];
    int differ = 0;
    int jobs = 0;
    int slot;
    int first_key;
    int last_key;
    longint unsigned budget = sec_job_budget(rsa ? 512 : bits) * 2;

    sec_setup(40_000_000);
    u_mem.set_fixed_latency(SecCtLatency);
    if (rsa) begin
      sec_read("keys_ct1024", keys);
      fw_check(keys.size() == 200, $sformatf("keys_ct1024 holds %0d keys, expected 200", keys.size()
               ));
      first_key = shard * (200 / SecCtRsaShards);
      last_key  = first_key + 200 / SecCtRsaShards;
    end else begin
      first_key = shard * (SecCtSecJobs / SecCtSecShards);
      last_key  = first_key + SecCtSecJobs / SecCtSecShards;
      for (int i = 0; i < last_key; i++) begin
        key = new();
        key.name = $sformatf("ct_exp_%0d_%0d", bits, i);
        key.rsa = 0;
        key.bits = bits;
        key.prime = 0;
        fw_random_modulus(bits, key.n);
        key.e = {};
        for (int b = 0; b < 8 * test_words(bits); b++) key.e.push_back(8'($urandom));
        keys.push_back(key);
      end
    end

    for (int i = first_key; i < last_key && i < keys.size(); i++) begin
      key = keys[i];
      sec_load(0, key, slot);
      sec_message(key, "random", m);
      // Byte offsets change the number of AXI beats, so the layout is fixed
      job = sec_slot_job(rsa ? 8'(rpk_pkg::OP_RSA_CRT_PRIV) : 8'(rpk_pkg::OP_MODEXP_SEC), slot,
                         key, m, rsa ? 8'h03 : 8'h00, $sformatf("ct_%s", key.name), 1);
      sec_run(0, job, budget);
      if (sec_record.status != 8'(rpk_pkg::ST_OK)) continue;
      figures = '{64'(sec_record.cycles), 64'(sec_record.products0), 64'(sec_record.products1),
                  sec_doorbell_to_aw};
      sec_ct_compare(job.name, jobs, figures, first, differ);
      jobs++;
    end
    fw_check(jobs == last_key - first_key, $sformatf(
             "constant_time: %0d of %0d jobs completed OK", jobs, last_key - first_key));
    // One line per shard in a fixed format, which run_tests.sh and
    // run_cycles.sh compare across the shards of a run
    $display("CONSTANT_TIME op=%s bits=%0d shard=%0d jobs=%0d cycles=%0d p0=%0d p1=%0d doorbell=%0d result=%s",
             rsa ? string'("RSA_CRT_PRIV") : string'("MODEXP_SEC"), bits, shard, jobs, first[0], first[1], first[2],
             first[3], jobs < 2 ? string'("unmeasured") : differ == 0 ? string'("equal") :
             string'("differ"));
    fw_finish("constant_time");
  endtask

  // DECODE CHECKS ON LOADED SLOTS
  // The slot matches the opcode and bits, so the size and address rows of
  // the decode table are the first that can fail
  task sec_decode_run(rpk_model_pkg::rpk_job job, rpk_pkg::status_e expected,
                      longint unsigned budget);
    sec_run(0, job, budget);
    fw_check(job.predicted.status == 8'(expected), $sformatf(
             "%s: model predicts %s, the decode table gives %s",
             job.name,
             rpk_model_pkg::status_name(job.predicted.status),
             rpk_model_pkg::status_name(8'(expected))
             ));
    if (expected != rpk_pkg::ST_OK) sec_check_decode_traffic(job);
  endtask

  // A decode reject reads its descriptor and writes its record, and nothing else
  function void sec_check_decode_traffic(rpk_model_pkg::rpk_job job);
    longint unsigned descriptor = fw_desc_base[job.ring] + 64'(64 * job.index);
    longint unsigned record = fw_cpl_base[job.ring] + 64'(16 * job.index);
    int reads = 0;
    int writes = 0;
    foreach (u_mem.ar_log[i]) if (u_mem.ar_log[i].addr != descriptor) reads++;
    foreach (u_mem.aw_log[i]) if (u_mem.aw_log[i].addr != record) writes++;
    fw_check(reads == 0 && writes == 0, $sformatf(
             "%s: %0d reads and %0d writes besides the descriptor and the record", job.name,
             reads, writes));
  endfunction

  task test_slot_decode();
    rpk_key rsa, exp_key, prime, rsa_large;
    rpk_model_pkg::byte_q_t m, padded;
    rpk_model_pkg::rpk_job job;
    int rsa_slot, exp_slot, prime_slot, large_slot;
    longint unsigned budget = sec_job_budget(576) * 2;
    longint unsigned large_budget = sec_job_budget(1024) * 2;
    logic [7:0] op_sec = 8'(rpk_pkg::OP_MODEXP_SEC);
    logic [7:0] op_rsa = 8'(rpk_pkg::OP_RSA_CRT_PRIV);
    int exp_short_len[$] = '{13, 15, 16};
    int rsa_short_len[$] = '{65, 71, 72};

    sec_setup(20_000_000);
    rsa = sec_named("rsa576_0");
    exp_key = sec_named("exp128_0");
    prime = sec_named("prime128");
    rsa_large = sec_named("rsa2048_0");
    if (rsa == null || exp_key == null || prime == null || rsa_large == null) begin
      fw_finish("slot_decode");
      return;
    end
    sec_load(0, rsa, rsa_slot);
    sec_load(0, exp_key, exp_slot);
    sec_load(0, prime, prime_slot);
    sec_load(0, rsa_large, large_slot);

    // EXP slot: ebits must be 0
    sec_message(exp_key, "random", m);
    job = sec_slot_job(op_sec, exp_slot, exp_key, m, 8'h00, "slot_exp_ebits_64", 1);
    job.desc.ebits = 64;
    sec_decode_run(job, rpk_pkg::ST_BAD_SIZE, budget);
    job = sec_slot_job(op_sec, exp_slot, exp_key, m, 8'h00, "slot_exp_ebits_1", 1);
    job.desc.ebits = 1;
    sec_decode_run(job, rpk_pkg::ST_BAD_SIZE, budget);
    sec_message(prime, "random", m);
    job = sec_slot_job(op_sec, prime_slot, prime, m, 8'h01, "slot_exp_blind_ebits_128", 1);
    job.desc.ebits = 128;
    sec_decode_run(job, rpk_pkg::ST_BAD_SIZE, budget);
    sec_message(exp_key, "random", m);
    job = sec_slot_job(op_sec, exp_slot, exp_key, m, 8'h00, "slot_exp_ebits_and_bits", 1);
    job.desc.ebits = 64;
    job.desc.bits = 13'd200;
    sec_decode_run(job, rpk_pkg::ST_SLOT_MISMATCH, budget);

    // EXP slot: lengths and addresses of A and the output
    job = sec_slot_job(op_sec, exp_slot, exp_key, m, 8'h00, "slot_exp_len_out_short", 1);
    job.desc.len_out = 16'd15;
    sec_decode_run(job, rpk_pkg::ST_BAD_SIZE, budget);
    job = sec_slot_job(op_sec, exp_slot, exp_key, m, 8'h00, "slot_exp_len_out_long", 1);
    job.desc.len_out = 16'd17;
    sec_decode_run(job, rpk_pkg::ST_BAD_SIZE, budget);
    padded = m;
    padded.push_front(8'h00);
    job = sec_slot_job(op_sec, exp_slot, exp_key, padded, 8'h00, "slot_exp_len_a_long", 1);
    sec_decode_run(job, rpk_pkg::ST_BAD_SIZE, budget);
    job = sec_slot_job(op_sec, exp_slot, exp_key, m, 8'h00, "slot_exp_addr_out_bit40", 1);
    job.desc.addr_out = job.desc.addr_out | 64'h0000_0100_0000_0000;
    sec_decode_run(job, rpk_pkg::ST_BAD_ADDRESS, budget);
    job = sec_slot_job(op_sec, exp_slot, exp_key, m, 8'h00, "slot_exp_unused_b_n", 1);
    job.desc.len_b = 16'h1000;
    job.desc.addr_b = 64'hffff_ffff_ffff_f000;
    job.desc.len_n = 16'h0000;
    job.desc.addr_n = 64'h8000_0000_0000_0000;
    sec_decode_run(job, rpk_pkg::ST_OK, budget);

    // RSA slot: lengths and addresses of A and the output
    sec_message(rsa, "random", m);
    job = sec_slot_job(op_rsa, rsa_slot, rsa, m, 8'h02, "slot_rsa_len_out_short", 1);
    job.desc.len_out = 16'd71;
    sec_decode_run(job, rpk_pkg::ST_BAD_SIZE, budget);
    job = sec_slot_job(op_rsa, rsa_slot, rsa, m, 8'h02, "slot_rsa_len_out_long", 1);
    job.desc.len_out = 16'd73;
    sec_decode_run(job, rpk_pkg::ST_BAD_SIZE, budget);
    padded = m;
    padded.push_front(8'h00);
    job = sec_slot_job(op_rsa, rsa_slot, rsa, padded, 8'h02, "slot_rsa_len_a_long", 1);
    sec_decode_run(job, rpk_pkg::ST_BAD_SIZE, budget);
    job = sec_slot_job(op_rsa, rsa_slot, rsa, m, 8'h02, "slot_rsa_size_before_address", 1);
    job.desc.len_out = 16'd73;
    job.desc.addr_out = 64'h8000_0000_0000_0000;
    sec_decode_run(job, rpk_pkg::ST_BAD_SIZE, budget);
    job = sec_slot_job(op_rsa, rsa_slot, rsa, m, 8'h02, "slot_rsa_addr_a_last_byte", 1);
    job.desc.addr_a = 64'h0000_00ff_ffff_ffd8;
    sec_decode_run(job, rpk_pkg::ST_BAD_ADDRESS, budget);
    job = sec_slot_job(op_rsa, rsa_slot, rsa, m, 8'h02, "slot_rsa_addr_out_bit63", 1);
    job.desc.addr_out = job.desc.addr_out | 64'h8000_0000_0000_0000;
    sec_decode_run(job, rpk_pkg::ST_BAD_ADDRESS, budget);
    job = sec_slot_job(op_rsa, rsa_slot, rsa, m, 8'h02, "slot_rsa_empty_a_bit45", 1);
    job.desc.len_a = 16'd0;
    job.desc.addr_a = 64'h0000_2000_0000_0000;
    sec_decode_run(job, rpk_pkg::ST_BAD_ADDRESS, budget);
    job = sec_slot_job(op_rsa, rsa_slot, rsa, m, 8'h02, "slot_rsa_unused_b_n", 1);
    job.desc.len_a = 16'd0;
    job.desc.len_b = 16'hffff;
    job.desc.addr_b = 64'h0000_0100_0000_0000;
    job.desc.len_n = 16'h1000;
    job.desc.addr_n = 64'hffff_ffff_ffff_ffff;
    sec_decode_run(job, rpk_pkg::ST_OK, budget);

    // A slot keeps no bit length, so with bits below the slot's modulus
    // length only len_out = 8s is accepted, and the whole result is written
    sec_message(exp_key, "random", m);
    foreach (exp_short_len[i]) begin
      job = sec_slot_job(op_sec, exp_slot, exp_key, m, 8'h00, $sformatf(
                         "slot_exp_bits_100_len_out_%0d", exp_short_len[i]), 1);
      job.desc.bits = 13'd100;
      job.desc.len_out = 16'(exp_short_len[i]);
      sec_decode_run(job, exp_short_len[i] == 16 ? rpk_pkg::ST_OK : rpk_pkg::ST_BAD_SIZE, budget);
    end
    sec_message(rsa, "random", m);
    foreach (rsa_short_len[i]) begin
      job = sec_slot_job(op_rsa, rsa_slot, rsa, m, 8'h00, $sformatf(
                         "slot_rsa_bits_520_len_out_%0d", rsa_short_len[i]), 1);
      job.desc.bits = 13'd520;
      job.desc.len_out = 16'(rsa_short_len[i]);
      sec_decode_run(job, rsa_short_len[i] == 72 ? rpk_pkg::ST_OK : rpk_pkg::ST_BAD_SIZE, budget);
    end

    // RSA-2048 on bits = 1985, which gives s = 32 and ceil(bits/8) = 249
    sec_message(rsa_large, "random", m);
    job = sec_slot_job(op_rsa, large_slot, rsa_large, m, 8'h00, "slot_rsa2048_bits_1985_len_out_249",
                       1);
    job.desc.bits = 13'd1985;
    job.desc.len_out = 16'd249;
    sec_decode_run(job, rpk_pkg::ST_BAD_SIZE, large_budget);
    job = sec_slot_job(op_rsa, large_slot, rsa_large, m, 8'h00, "slot_rsa2048_bits_1985_len_out_256",
                       1);
    job.desc.bits = 13'd1985;
    sec_decode_run(job, rpk_pkg::ST_OK, large_budget);
    fw_finish("slot_decode");
  endtask

  // BLINDING FACTORS OF ZERO
  // Every TRNG word is 0 while this runs. The model draws its next word
  // from splitmix64, whose output is 0 when the state after the step is 0.
  bit sec_zero_words = 0;

  task sec_force_zero_words();
    while (sec_zero_words) begin
      drive_slot();
      u_trng.data = '0;
      u_trng.rng_state = 64'h61c8_8646_80b5_83eb;
      @(posedge clk);
    end
  endtask

  function void sec_check_zero_words(string name);
    int nonzero = 0;
    foreach (u_trng.words_taken[i]) if (u_trng.words_taken[i] != '0) nonzero++;
    fw_check(u_trng.words_taken.size() > 0 && nonzero == 0, $sformatf(
             "%s: %0d TRNG words taken, %0d of them nonzero", name, u_trng.words_taken.size(),
             nonzero));
  endfunction

  // Runs one job with every TRNG word 0 and checks that the work monitor
  // saw the job write the working half, so its watch was live
  task sec_zero_word_run(rpk_model_pkg::rpk_job job, longint unsigned budget,
                         logic [7:0] status_override = 8'hff);
`ifdef RPK_GLS
    // The netlist keeps no bank names, so the watch cannot run
    sec_run(0, job, budget, status_override);
    fw_fail({job.name, ": the work monitor is not built at gate level"});
`else
    int writes_before = u_work.writes_seen;
    int leaks_before = u_work.leaks;
    sec_run(0, job, budget, status_override);
    sec_check_zero_words(job.name);
    fw_check(u_work.writes_seen > writes_before, $sformatf(
             "%s: no working-half write seen", job.name));
    $display("NOTE: %s: %0d working-half writes, %0d of them a watched exponent word",
             job.name, u_work.writes_seen - writes_before, u_work.leaks - leaks_before);
`endif
  endtask

  task test_blind_zero_words();
    rpk_key rsa, prime;
    rpk_model_pkg::byte_q_t m;
    rpk_model_pkg::rpk_job job;
    int rsa_slot, prime_slot;
    longint unsigned budget = sec_job_budget(576) * 2;

    sec_setup(20_000_000);
    rsa = sec_named("rsa576_0");
    prime = sec_named("prime128");
    if (rsa == null || prime == null) begin
      fw_finish("blind_zero_words");
      return;
    end
    sec_load(0, rsa, rsa_slot);
    sec_load(0, prime, prime_slot);

    // Every nonzero word of x, dp and dq, whatever its bit count
    key_watch_exponents(rsa, 1);
    key_watch_exponents(prime, 1);

    sec_zero_words = 1;
    fork
      sec_force_zero_words();
    join_none
    wait_cycles(4);

    // r = 0 has no inverse mod n, while r_p and r_q are 2^63
    for (int f = 0; f < 2; f++) begin
      logic [7:0] flags = (f == 0) ? 8'h01 : 8'h03;
      sec_message(rsa, "random", m);
      job = sec_slot_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), rsa_slot, rsa, m, flags, $sformatf(
                         "zero_words_rsa_flags%0d", flags));
      sec_zero_word_run(job, budget, 8'(rpk_pkg::ST_NOT_INVERTIBLE));
    end

    // r = 2^63, and x + 2^63 (N - 1) gives the same result as x on a prime N
    sec_message(prime, "random", m);
    job = sec_slot_job(8'(rpk_pkg::OP_MODEXP_SEC), prime_slot, prime, m, 8'h01,
                       "zero_word_sec_blind");
    sec_zero_word_run(job, budget);

    sec_zero_words = 0;
    wait_cycles(4);
    sec_message(rsa, "random", m);
    sec_run(0, sec_slot_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), rsa_slot, rsa, m, 8'h03,
                            "after_zero_words_rsa"), budget);
    fw_finish("blind_zero_words");
  endtask

  // TRNG WAITS
  task test_trng_wait();
    rpk_key rsa, prime;
    rpk_model_pkg::byte_q_t m;
    rpk_model_pkg::rpk_job job;
    int rsa_slot, prime_slot;
    bit seen;
    longint unsigned budget = sec_job_budget(576) * 2;

    sec_setup(20_000_000);
    rsa = sec_named("rsa576_0");
    prime = sec_named("prime128");
    if (rsa == null || prime == null) begin
      fw_finish("trng_wait");
      return;
    end
    sec_load(0, rsa, rsa_slot);
    sec_load(0, prime, prime_slot);
    u_trng.set_starve(1);
    sec_trng_drain(prime_slot, prime, budget, "wait_drain_start");

    // A timeout written during a wait does not reach the running job
    fw_write(SecRegEntropyTimeout, 32'h0);
    sec_message(prime, "random", m);
    job = sec_slot_job(8'(rpk_pkg::OP_MODEXP_SEC), prime_slot, prime, m, 8'h01,
                       "timeout_set_in_wait");
    sec_job_done = 0;
    fork
      begin
        sec_run(0, job, budget);
        sec_job_done = 1;
      end
      begin
        sec_wait_starved(4, seen);
        fw_write(SecRegEntropyTimeout, 32'd20);
        sec_wait_starved(300, seen);
        fw_check(seen, {job.name, ": the wait ended within 300 cycles of ENTROPY_TIMEOUT = 20"});
        u_trng.set_starve(0);
      end
    join
    u_trng.set_starve(1);
    sec_trng_drain(prime_slot, prime, budget, "wait_drain_1");

    // A timeout cleared during a wait still ends the running job
    fw_write(SecRegEntropyTimeout, 32'd200);
    job = sec_slot_job(8'(rpk_pkg::OP_MODEXP_SEC), prime_slot, prime, m, 8'h01,
                       "timeout_cleared_in_wait");
    sec_job_done = 0;
    fork
      begin
        sec_run(0, job, budget, 8'(rpk_pkg::ST_ENTROPY_TIMEOUT));
        sec_job_done = 1;
      end
      begin
        sec_wait_starved(4, seen);
        fw_write(SecRegEntropyTimeout, 32'h0);
        // A job that kept waiting gets its word, so it ends and the test fails
        sec_wait_starved(2_000, seen);
        if (seen) u_trng.set_starve(0);
      end
    join
    fw_check(u_trng.words_taken.size() == 0, $sformatf(
             "%s: %0d TRNG words taken", job.name, u_trng.words_taken.size()));
    u_trng.set_starve(1);
    sec_trng_drain(prime_slot, prime, budget, "wait_drain_2");

    // An abort ends a wait
    fw_write(SecRegEntropyTimeout, 32'h0);
    for (int kind = 0; kind < 2; kind++) begin
      if (kind == 0) begin
        sec_message(prime, "random", m);
        job = sec_slot_job(8'(rpk_pkg::OP_MODEXP_SEC), prime_slot, prime, m, 8'h01,
                           "abort_in_wait_sec");
      end else begin
        sec_message(rsa, "random", m);
        job = sec_slot_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), rsa_slot, rsa, m, 8'h03,
                           "abort_in_wait_rsa");
      end
      sec_job_done = 0;
      fork
        begin
          sec_run(0, job, budget, 8'(rpk_pkg::ST_ABORTED));
          sec_job_done = 1;
        end
        begin
          sec_wait_starved(100, seen);
          fw_check(seen, {job.name, ": trng_ready not held for 100 cycles while starved"});
          fw_write(fw_ring_reg(0, FwAbort), 32'h1);
        end
      join
      fw_check(!trng_ready, {job.name, ": trng_ready high after the ABORTED record"});
      fw_check(u_trng.words_taken.size() == 0, $sformatf(
               "%s: %0d TRNG words taken", job.name, u_trng.words_taken.size()));
      fw_read_expect(fw_ring_reg(0, FwCtrl), 1, 0, 32'h2, 32'h3, {job.name, ": CTRL after the abort"});
      fw_ring_enable(0, 1);
    end

    u_trng.set_starve(0);
    sec_message(rsa, "random", m);
    sec_run(0, sec_slot_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), rsa_slot, rsa, m, 8'h03,
                            "after_waits_rsa"), budget);
    fw_finish("trng_wait");
  endtask

endclass

// DISPATCH
task automatic run_test_secret(input string name, output bit found);
  rpk_tests_secret tests = new();
  found = 1;
  case (name)
    "rsa_crt_priv": tests.test_rsa_crt_priv();
    "modexp_sec": tests.test_modexp_sec();
    "modexp_sec_blind": tests.test_modexp_sec_blind();
    "modexp_sec_slot": tests.test_modexp_sec_slot();
    "trng": tests.test_trng();
    "rsa2048_cycles": tests.test_rsa2048_cycles();
    "constant_time": tests.test_constant_time();
    "slot_decode": tests.test_slot_decode();
    "blind_zero_words": tests.test_blind_zero_words();
    "trng_wait": tests.test_trng_wait();
    default: found = 0;
  endcase
endtask
