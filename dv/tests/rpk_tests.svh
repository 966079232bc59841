// SHARED TEST STEPS
localparam longint unsigned TestJobTimeout = 4_000_000;
localparam longint unsigned TestSweepTimeout = 5_000;

class rpk_tests extends rpk_fw;

  rpk_model_pkg::rpk_job test_rejects[$];
  rpk_pkg::status_e test_reject_status[$];
  rpk_pkg::status_e test_reject_status_nonsecure[$];

  function string test_case_path(string name);
    string dir;
    if (!$value$plusargs("CASES=%s", dir)) dir = "dv/tests/cases";
    return {dir, "/", name, ".txt"};
  endfunction

  // Reads a case file. A missing file or a bad line is a failure.
  function void test_load_cases(string name, output rpk_model_pkg::rpk_case cases[$]);
    int fd;
    int line_number = 0;
    string line;
    string reason;
    rpk_model_pkg::rpk_case c;
    cases = {};
    fd = $fopen(test_case_path(name), "r");
    if (fd == 0) begin
      fw_fail($sformatf("case file %s cannot be opened", test_case_path(name)));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
      if (!rpk_model_pkg::parse_case_line(line, c, reason)) begin
        fw_fail($sformatf("%s line %0d: %s", name, line_number, reason));
        continue;
      end
      cases.push_back(c);
    end
    $fclose(fd);
    if (cases.size() == 0) fw_fail($sformatf("case file %s holds no case", name));
  endfunction

  task test_wait_idle(longint unsigned timeout);
    logic [31:0] status;
    longint unsigned start = cycle_now();
    forever begin
      fw_read(FwRegStatus, status);
      if (status[1:0] == 2'b00) return;
      if (cycle_now() - start > timeout) begin
        fw_fail($sformatf("STATUS 0x%0h: engine not idle within %0d cycles", status, timeout));
        return;
      end
      wait_cycles(4);
    end
  endtask

  // Identity, capabilities and the end of the reset sweep
  task test_start();
    fw_read_expect(FwRegId, 1, 0, 32'h5250_4b01, '1, "ID");
    fw_read_expect(FwRegCaps, 1, 0, {11'b0, 13'd4096, 4'd8, 4'd4}, 32'h001f_ffff, "CAPS");
    test_wait_idle(TestSweepTimeout);
  endtask

  function int test_bits(int fallback);
    return (tb_bits > 0) ? tb_bits : fallback;
  endfunction

  function int test_words(int bits);
    return (bits + 63) / 64;
  endfunction

  // Runs a list of jobs on one ring in batches that fit the ring
  task test_run_jobs(int ring, ref rpk_model_pkg::rpk_job jobs[$], input longint unsigned timeout);
    int batch = fw_ring_entries(ring) - 1;
    while (jobs.size() != 0) begin
      for (int i = 0; i < batch && jobs.size() != 0; i++) fw_post(ring, jobs.pop_front());
      fw_run(ring, timeout);
    end
  endtask

  function rpk_model_pkg::rpk_job test_random_job(logic [7:0] opcode, int bits, int ebits,
                                                  bit full_length);
    rpk_model_pkg::byte_q_t n, a, b;
    rpk_model_pkg::rpk_job job;
    int s = test_words(bits);
    int len = full_length ? 8 * s : (bits + 7) / 8;
    int elen = (ebits + 7) / 8;
    fw_random_modulus(bits, n);
    fw_random_below(n, len, a);
    if (opcode == 8'(rpk_pkg::OP_MODEXP_PUB) || opcode == 8'(rpk_pkg::OP_MODEXP_SEC)) begin
      b = {};
      for (int i = 0; i < elen; i++) b.push_back(8'($urandom));
    end else if (opcode == 8'(rpk_pkg::OP_MODMUL)) begin
      fw_random_below(n, len, b);
    end else begin
      b = {};
    end
    job = fw_job(opcode, bits, ebits);
    job.name = $sformatf("random_%s_%0d", rpk_model_pkg::opcode_name(opcode), bits);
    fw_place(job, a, b, n, full_length ? 8 * s : (bits + 7) / 8, $urandom_range(0, 15),
             $urandom_range(0, 15), $urandom_range(0, 15), $urandom_range(0, 15));
    return job;
  endfunction

  // DOC EXAMPLE
  task test_doc_example();
    rpk_model_pkg::rpk_case cases[$];
    rpk_model_pkg::rpk_job jobs[$];
    rpk_model_pkg::rpk_prediction x;
    rpk_model_pkg::byte_q_t m, e, n;

    test_start();

    // The model alone must give the published answer
    m = '{8'h7f};
    e = '{8'h04, 8'hbd};
    n = '{8'h05, 8'hed};
    begin
      rpk_model_pkg::rpk_desc d = new();
      d.opcode = 8'(rpk_pkg::OP_MODEXP_PUB);
      d.bits = 13'd11;
      d.ebits = 13'd11;
      d.len_a = 1;
      d.len_b = 2;
      d.len_n = 2;
      d.len_out = 2;
      d.addr_a = FwDataArea;
      d.addr_b = FwDataArea + 64'h100;
      d.addr_n = FwDataArea + 64'h200;
      d.addr_out = FwDataArea + 64'h300;
      x = rpk_model_pkg::rpk_model::predict(d, 1, m, e, n);
      fw_check(
          x.status == 8'(rpk_pkg::ST_OK) && x.out.size() == 2 && x.out[0] == 8'h04 &&
               x.out[1] == 8'h18,
          $sformatf("model gives %s for 127^1213 mod 1517, expected 1048", x.result_hex));
    end

    test_load_cases("doc_example", cases);
    fw_ring_setup(0, 2, 1);
    foreach (cases[i]) jobs.push_back(fw_job_from_case(cases[i]));
    test_run_jobs(0, jobs, TestJobTimeout);
    fw_check_attrs(0, "doc_example");
    fw_finish("doc_example");
  endtask

  // SIZED ARITHMETIC
  // Case-file jobs of this size, then random jobs against the model
  task test_sized(logic [7:0] opcode, string case_name);
    rpk_model_pkg::rpk_case cases[$];
    rpk_model_pkg::rpk_job jobs[$];
    int bits = test_bits(190);
    int s = test_words(bits);
    int matched = 0;
    int randoms;
    int ebits;

    test_start();
    test_load_cases(case_name, cases);
    foreach (cases[i]) begin
      if (cases[i].bits != bits) continue;
      jobs.push_back(fw_job_from_case(cases[i], $urandom_range(0, 15)));
      matched++;
    end
    $display("NOTE %s: %0d case-file jobs at %0d bits", case_name, matched, bits);

    // Random jobs, fewer for the slow sizes
    randoms = (s <= 5) ? 16 : (s <= 32) ? 4 : 2;
    for (int i = 0; i < randoms; i++) begin
      ebits = (s <= 5) ? $urandom_range(1, 256) : $urandom_range(1, 64);
      jobs.push_back(test_random_job(opcode, bits, ebits, i % 2 == 1));
    end

    fw_ring_setup(1, 4, 0);
    test_run_jobs(1, jobs, TestJobTimeout * 4);
    fw_check_attrs(1, case_name);
    fw_finish(case_name);
  endtask

  // CORNER CASES AND DECODE REJECTS
  function rpk_model_pkg::rpk_job test_reject_base(logic [7:0] opcode);
    bit memory_exp = opcode == 8'(rpk_pkg::OP_MODEXP_PUB) || opcode == 8'(rpk_pkg::OP_MODEXP_SEC);
    rpk_model_pkg::rpk_job job = fw_job(opcode, 128, memory_exp ? 17 : 0);
    job.desc.len_a = 16;
    job.desc.len_b = memory_exp ? 3 : 16;
    job.desc.len_n = 16;
    job.desc.len_out = 16;
    job.desc.addr_a = 64'h00_3000_0000;
    job.desc.addr_b = 64'h00_3000_0100;
    job.desc.addr_n = 64'h00_3000_0200;
    job.desc.addr_out = 64'h00_3000_0300;
    return job;
  endfunction

  // Adds a reject candidate to test_rejects with the status the decode
  // table gives on a secure and on a non-secure ring, and returns it for
  // changes
  function rpk_model_pkg::rpk_job test_reject(string name, logic [7:0] opcode,
                                              rpk_pkg::status_e secure_status,
                                              rpk_pkg::status_e nonsecure_status);
    rpk_model_pkg::rpk_job job = test_reject_base(opcode);
    job.name = name;
    test_rejects.push_back(job);
    test_reject_status.push_back(secure_status);
    test_reject_status_nonsecure.push_back(nonsecure_status);
    return job;
  endfunction

  // Descriptors that decode must reject, for a secure (1) or non-secure ring.
  // The model must give each the status listed with it.
  function void test_reject_jobs(bit secure, output rpk_model_pkg::rpk_job jobs[$]);
    rpk_model_pkg::rpk_job j;
    logic [7:0] mm = 8'(rpk_pkg::OP_MODMUL);
    logic [7:0] pub = 8'(rpk_pkg::OP_MODEXP_PUB);
    logic [7:0] sec = 8'(rpk_pkg::OP_MODEXP_SEC);
    logic [7:0] crt = 8'(rpk_pkg::OP_RSA_CRT_PRIV);
    logic [7:0] inv = 8'(rpk_pkg::OP_MODINV);
    logic [7:0] load = 8'(rpk_pkg::OP_KEY_LOAD);
    logic [7:0] zero = 8'(rpk_pkg::OP_ZEROIZE);
    rpk_pkg::status_e bad_opcode = rpk_pkg::ST_BAD_OPCODE;
    rpk_pkg::status_e bad_flags = rpk_pkg::ST_BAD_FLAGS;
    rpk_pkg::status_e privilege = rpk_pkg::ST_PRIVILEGE;
    rpk_pkg::status_e slot_empty = rpk_pkg::ST_SLOT_EMPTY;
    rpk_pkg::status_e bad_size = rpk_pkg::ST_BAD_SIZE;
    rpk_pkg::status_e bad_address = rpk_pkg::ST_BAD_ADDRESS;
    test_rejects = {};
    test_reject_status = {};
    test_reject_status_nonsecure = {};

    // opcode and flags
    void'(test_reject("opcode_00", 8'h00, bad_opcode, bad_opcode));
    void'(test_reject("opcode_08", 8'h08, bad_opcode, bad_opcode));
    j = test_reject("opcode_ff_flags", 8'hff, bad_opcode, bad_opcode);
    j.desc.flags = 8'hc0;
    j = test_reject("flags_6", mm, bad_flags, bad_flags);
    j.desc.flags = 8'h40;
    j = test_reject("flags_7_bits_0", pub, bad_flags, bad_flags);
    j.desc.flags = 8'h80;
    j.desc.bits = 0;
    j = test_reject("key_load_flags_7", load, bad_flags, bad_flags);
    j.desc.flags = 8'h80;
    j = test_reject("zeroize_all_flags_6", zero, bad_flags, bad_flags);
    j.desc.flags = 8'h48;
    j = test_reject("modexp_sec_blind", sec, bad_flags, bad_flags);
    j.desc.flags = 8'h01;
    j = test_reject("modexp_sec_blind_verify_bits_0", sec, bad_flags, bad_flags);
    j.desc.flags = 8'h03;
    j.desc.bits = 0;

    // privilege, then empty slots, since no key is loaded
    j = test_reject("rsa_crt", crt, slot_empty, privilege);
    j.desc.slot = 3;
    j.desc.flags = 8'h03;
    j = test_reject("rsa_crt_bits_0", crt, slot_empty, privilege);
    j.desc.slot = 0;
    j.desc.bits = 0;
    j = test_reject("rsa_crt_addr_a_bit63", crt, slot_empty, privilege);
    j.desc.slot = 6;
    j.desc.addr_a = 64'h8000_0000_0000_0000;
    j = test_reject("modexp_sec_slot", sec, slot_empty, privilege);
    j.desc.flags = 8'h04;
    j.desc.slot = 7;
    j = test_reject("modexp_sec_slot_blind", sec, slot_empty, privilege);
    j.desc.flags = 8'h05;
    j.desc.slot = 1;
    j = test_reject("modexp_sec_slot_ebits", sec, slot_empty, privilege);
    j.desc.flags = 8'h04;
    j.desc.slot = 2;
    j.desc.ebits = 17;
    j.desc.addr_out = 64'h0001_0000_0000_0000;

    // key loads and zeroization. A KEY_LOAD or ZEROIZE that passes decode
    // runs on a secure ring, so those are posted on non-secure rings only.
    if (!secure) begin
      void'(test_reject("key_load", load, rpk_pkg::ST_OK, privilege));
      j = test_reject("key_load_exp", load, rpk_pkg::ST_OK, privilege);
      j.desc.flags = 8'h30;
      void'(test_reject("zeroize", zero, rpk_pkg::ST_OK, privilege));
      j = test_reject("zeroize_all", zero, rpk_pkg::ST_OK, privilege);
      j.desc.flags = 8'h08;
    end
    j = test_reject("key_load_bits_0", load, bad_size, privilege);
    j.desc.bits = 0;
    j = test_reject("key_load_bits_64", load, bad_size, privilege);
    j.desc.bits = 64;
    j = test_reject("key_load_bits_127", load, bad_size, privilege);
    j.desc.bits = 127;
    j = test_reject("key_load_bits_4097", load, bad_size, privilege);
    j.desc.bits = 4097;
    j = test_reject("key_load_exp_bits_1", load, bad_size, privilege);
    j.desc.flags = 8'h10;
    j.desc.bits = 1;
    j = test_reject("key_load_exp_bits_4097", load, bad_size, privilege);
    j.desc.flags = 8'h30;
    j.desc.bits = 4097;

    // sizes
    j = test_reject("bits_0", mm, bad_size, bad_size);
    j.desc.bits = 0;
    j = test_reject("bits_1", mm, bad_size, bad_size);
    j.desc.bits = 1;
    j = test_reject("bits_4097", mm, bad_size, bad_size);
    j.desc.bits = 4097;
    j = test_reject("bits_8191", mm, bad_size, bad_size);
    j.desc.bits = 8191;
    j = test_reject("ebits_0", pub, bad_size, bad_size);
    j.desc.ebits = 0;
    j = test_reject("ebits_4097", pub, bad_size, bad_size);
    j.desc.ebits = 4097;
    j = test_reject("exp_len_over_ebits", pub, bad_size, bad_size);
    j.desc.len_b = 9;
    j = test_reject("modexp_sec_ebits_0", sec, bad_size, bad_size);
    j.desc.ebits = 0;
    j = test_reject("modexp_sec_ebits_4097", sec, bad_size, bad_size);
    j.desc.ebits = 4097;
    j = test_reject("modexp_sec_exp_len_over_ebits", sec, bad_size, bad_size);
    j.desc.len_b = 9;
    j = test_reject("modexp_sec_len_n_0", sec, bad_size, bad_size);
    j.desc.len_n = 0;
    j = test_reject("len_a_17", mm, bad_size, bad_size);
    j.desc.len_a = 17;
    j = test_reject("len_b_17", mm, bad_size, bad_size);
    j.desc.len_b = 17;
    j = test_reject("inv_len_a", inv, bad_size, bad_size);
    j.desc.len_a = 16'hffff;
    j = test_reject("len_n_0", mm, bad_size, bad_size);
    j.desc.len_n = 0;
    j = test_reject("len_n_17", mm, bad_size, bad_size);
    j.desc.len_n = 17;
    j = test_reject("len_out_15", mm, bad_size, bad_size);
    j.desc.len_out = 15;
    j = test_reject("len_out_17", mm, bad_size, bad_size);
    j.desc.len_out = 17;
    j = test_reject("len_out_under_bits", mm, bad_size, bad_size);
    j.desc.bits = 100;
    j.desc.len_out = 12;

    // addresses
    j = test_reject("addr_a_bit40", mm, bad_address, bad_address);
    j.desc.addr_a = 64'h0000_0100_0000_0000;
    j = test_reject("addr_b_bit63", mm, bad_address, bad_address);
    j.desc.addr_b = 64'h8000_0000_0000_0000;
    j = test_reject("addr_b_last_byte", pub, bad_address, bad_address);
    j.desc.addr_b = 64'h0000_00ff_ffff_fffe;
    j = test_reject("addr_n_last_byte", mm, bad_address, bad_address);
    j.desc.addr_n = 64'h0000_00ff_ffff_fff8;
    j = test_reject("addr_out_bit50", inv, bad_address, bad_address);
    j.desc.addr_out = 64'h0004_0000_0000_0000;
    j = test_reject("addr_out_last_byte", mm, bad_address, bad_address);
    j.desc.addr_out = 64'h0000_00ff_ffff_fff1;
    j = test_reject("modexp_sec_addr_b_bit40", sec, bad_address, bad_address);
    j.desc.addr_b = 64'h0000_0100_0000_0000;
    j = test_reject("modexp_sec_addr_n_last_byte", sec, bad_address, bad_address);
    j.desc.addr_n = 64'h0000_00ff_ffff_fff8;

    // size is checked before address
    j = test_reject("size_before_address", mm, bad_size, bad_size);
    j.desc.len_out = 8;
    j.desc.addr_a = 64'hffff_ffff_ffff_0000;

    foreach (test_rejects[i]) begin
      logic [7:0] listed;
      logic [7:0] model;
      test_rejects[i].secure = secure;
      listed = 8'(secure ? test_reject_status[i] : test_reject_status_nonsecure[i]);
      model = rpk_model_pkg::rpk_model::decode(test_rejects[i].desc, secure);
      fw_check(model == listed && listed != 8'(rpk_pkg::ST_OK), $sformatf(
               "reject %s (secure %0d): model decode gives %s, the decode table %s",
               test_rejects[i].name,
               secure,
               rpk_model_pkg::status_name(
                   model
               ),
               rpk_model_pkg::status_name(
                   listed
               )
               ));
    end
    jobs = test_rejects;
  endfunction

  // Descriptors that look odd but must run: unused fields and the top of the
  // address space
  function void test_accept_jobs(output rpk_model_pkg::rpk_job jobs[$]);
    rpk_model_pkg::rpk_job j;
    rpk_model_pkg::byte_q_t n, a, b;
    rpk_model_pkg::byte_q_t none;
    jobs = {};
    none = {};

    fw_random_modulus(128, n);
    fw_random_below(n, 16, a);
    fw_random_below(n, 16, b);

    j = fw_job(8'(rpk_pkg::OP_MODMUL), 128);
    fw_place(j, a, b, n, 16, 1, 2, 3, 4);
    j.desc.slot = 5;
    j.desc.ebits = 13'h1fff;
    j.desc.reserved_word0 = '1;
    j.desc.word6 = 64'hdead_beef_0bad_f00d;
    j.desc.word7 = '1;
    j.name = "reserved_fields_ignored";
    jobs.push_back(j);

    // The decode table rejects only flags[7:6], so defined flags pass here
    j = fw_job(8'(rpk_pkg::OP_MODEXP_PUB), 128, 17);
    fw_place(j, a, '{8'h01, 8'h00, 8'h01}, n, 16, 6, 7, 8, 9);
    j.desc.flags = 8'h3f;
    j.name = "defined_flags_ignored";
    jobs.push_back(j);

    j = fw_job(8'(rpk_pkg::OP_MODINV), 128);
    fw_place(j, a, b, n, 16, 7, 0, 9, 11);
    j.desc.len_b = 16'hffff;
    j.desc.addr_b = '1;
    j.name = "inv_unused_b";
    jobs.push_back(j);

    // Operand whose last byte is the last byte of the 40-bit space
    j = fw_job(8'(rpk_pkg::OP_MODMUL), 128);
    fw_place(j, a, b, n, 16, 0, 5, 0, 0);
    j.desc.addr_a = 64'h0000_00ff_ffff_fff0;
    fw_mem_write(j.desc.addr_a, a);
    j.name = "operand_at_top_of_space";
    jobs.push_back(j);

    // Flags that MODEXP_SEC does not use are ignored
    j = fw_job(8'(rpk_pkg::OP_MODEXP_SEC), 128, 70);
    fw_place(j, a, '{8'hc3, 8'h01, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h01}, n, 16, 3, 5,
             7, 9);
    j.desc.flags = 8'h3a;
    j.name = "modexp_sec_unused_flags";
    jobs.push_back(j);

    j = fw_job(8'(rpk_pkg::OP_MODEXP_SEC), 128, 9);
    fw_place(j, none, none, n, 16, 0, 0, 1, 2);
    j.name = "modexp_sec_zero_pow_zero";
    jobs.push_back(j);

    // ZEROIZE checks no descriptor field
    j = fw_job(8'(rpk_pkg::OP_ZEROIZE), 8191, 8191);
    j.desc.flags = 8'h37;
    j.desc.slot = 5;
    j.desc.len_a = '1;
    j.desc.len_b = '1;
    j.desc.len_n = '1;
    j.desc.len_out = '1;
    j.desc.addr_a = '1;
    j.desc.addr_b = 64'h8000_0000_0000_0000;
    j.desc.addr_n = 64'h0000_0100_0000_0000;
    j.desc.addr_out = 64'h0000_00ff_ffff_ffff;
    j.desc.reserved_word0 = '1;
    j.name = "zeroize_fields_ignored";
    jobs.push_back(j);

    j = fw_job(8'(rpk_pkg::OP_ZEROIZE), 0);
    j.desc.flags = 8'h08;
    j.name = "zeroize_all";
    jobs.push_back(j);
  endfunction

  task test_corner();
    rpk_model_pkg::rpk_case cases[$];
    rpk_model_pkg::rpk_job jobs[$];
    rpk_model_pkg::rpk_job rejects[$];
    int count;

    test_start();

    // Case-file corners, each at a random alignment
    test_load_cases("corner", cases);
    fw_ring_setup(0, 6, 1);
    foreach (cases[i]) jobs.push_back(fw_job_from_case(cases[i], $urandom_range(0, 15)));
    test_accept_jobs(rejects);
    foreach (rejects[i]) jobs.push_back(rejects[i]);
    test_run_jobs(0, jobs, TestJobTimeout);

    // MODEXP_SEC with the exponent in memory needs no privilege
    test_wait_idle(TestJobTimeout);
    fw_ring_setup(1, 3, 0);
    fw_clear_logs("corner");
    for (int i = 0; i < 3; i++) begin
      rpk_model_pkg::rpk_job job;
      job = test_random_job(8'(rpk_pkg::OP_MODEXP_SEC), 64 * (i + 1) - 3, 40 * i + 1, i == 1);
      job.name = $sformatf("modexp_sec_nonsecure_%0d", i);
      fw_post(1, job);
    end
    fw_run(1, TestJobTimeout);
    fw_check_attrs(1, "non-secure MODEXP_SEC");

    // Decode rejects read only their descriptor and write only their record
    for (int secure = 1; secure >= 0; secure--) begin
      int ring = secure ? 2 : 3;
      fw_ring_setup(ring, 6, secure[0]);
      test_wait_idle(TestJobTimeout);
      fw_clear_logs("corner");
      test_reject_jobs(secure[0], rejects);
      count = rejects.size();
      $display("NOTE corner: %0d decode rejects on ring %0d (secure %0d)", count, ring, secure);
      foreach (rejects[i]) fw_post(ring, rejects[i]);
      fw_run(ring, TestJobTimeout);

      begin
        int stray_reads = 0;
        int stray_writes = 0;
        foreach (u_mem.ar_log[i]) begin
          longint unsigned offset = u_mem.ar_log[i].addr - fw_desc_base[ring];
          if (u_mem.ar_log[i].addr < fw_desc_base[ring] || offset >= 64'(64 * count) ||
              offset % 64 != 0 || u_mem.ar_log[i].len != 3)
            stray_reads++;
        end
        foreach (u_mem.aw_log[i]) begin
          longint unsigned offset = u_mem.aw_log[i].addr - fw_cpl_base[ring];
          if (u_mem.aw_log[i].addr < fw_cpl_base[ring] || offset >= 64'(16 * count) ||
              u_mem.aw_log[i].len != 0)
            stray_writes++;
        end
        fw_check(u_mem.ar_log.size() == count && stray_reads == 0, $sformatf(
                 "decode rejects (secure %0d): %0d reads for %0d descriptors, %0d not a descriptor fetch",
                 secure,
                 u_mem.ar_log.size(),
                 count,
                 stray_reads
                 ));
        fw_check(u_mem.aw_log.size() == count && stray_writes == 0, $sformatf(
                 "decode rejects (secure %0d): %0d writes for %0d records, %0d not a record",
                 secure,
                 u_mem.aw_log.size(),
                 count,
                 stray_writes
                 ));
        fw_check_attrs(!secure[0], "decode rejects");
      end
    end
    fw_finish("corner");
  endtask

  // DMA
  function rpk_model_pkg::rpk_job test_dma_job(int bits, int len_a, int len_b, int len_n,
                                               int len_out, int offset, int straddle = 0);
    rpk_model_pkg::byte_q_t n, a, b, n_padded;
    rpk_model_pkg::rpk_job job;
    fw_random_modulus(bits, n);
    fw_random_below(n, len_a, a);
    fw_random_below(n, len_b, b);
    n_padded = n;
    while (n_padded.size() < len_n) n_padded.push_front(8'h00);
    job = fw_job(8'(rpk_pkg::OP_MODMUL), bits);
    job.desc.len_a = 16'(len_a);
    job.desc.len_b = 16'(len_b);
    job.desc.len_n = 16'(len_n);
    job.desc.len_out = 16'(len_out);
    job.desc.addr_a = fw_alloc(len_a, offset, straddle > 0 ? (straddle % len_a) + 1 : 0);
    job.desc.addr_b = fw_alloc(len_b, (offset + 5) % 16, straddle > 0 ? (straddle % len_b) + 1 : 0);
    job.desc.addr_n = fw_alloc(len_n, (offset + 9) % 16, straddle > 0 ? (straddle % len_n) + 1 : 0);
    job.desc.addr_out =
        fw_alloc(len_out, (offset + 3) % 16, straddle > 0 ? (straddle % len_out) + 1 : 0);
    fw_mem_write(job.desc.addr_a, a);
    fw_mem_write(job.desc.addr_b, b);
    fw_mem_write(job.desc.addr_n, n_padded);
    job.name =
        $sformatf("dma_%0d_%0d_%0d_%0d_%0d_off%0d", bits, len_a, len_b, len_n, len_out, offset);
    return job;
  endfunction

  // One job that hits a bus error on the given area
  task test_dma_error(int ring, string area, logic [1:0] resp);
    rpk_model_pkg::rpk_job job = test_dma_job(200, 25, 25, 25, 32, 3);
    longint unsigned lo, hi;
    bit on_write = (area == "store");
    logic [31:0] value;

    case (area)
      "fetch": begin
        lo = fw_desc_base[ring] + 64'(64 * fw_prod[ring]);
        hi = lo + 63;
      end
      "load": begin
        lo = job.desc.addr_n;
        hi = lo + 64'(job.desc.len_n) - 1;
      end
      default: begin
        lo = job.desc.addr_out + 64'h10;
        hi = lo;
      end
    endcase
    job.name = {"bus_error_", area};
    job.bus_error = 1;
    job.bus_write = on_write;
    job.bus_resp = resp;
    fw_check_writes("dma before error");
    u_mem.add_error(lo, hi, resp, !on_write, on_write);
    fw_post(ring, job);
    fw_run(ring, TestJobTimeout);
    u_mem.clear_errors();

    // A job error is an ordinary DONE completion
    fw_read(fw_ring_reg(ring, FwIrqStatus), value);
    fw_check(value[1:0] == 2'b01, $sformatf(
             "IRQ_STATUS 0x%0h after a %s error, expected DONE only", value, area));
    fw_write(fw_ring_reg(ring, FwIrqStatus), 32'h1);
  endtask

  task test_dma();
    rpk_model_pkg::rpk_job jobs[$];
    int lengths[$] = '{1, 2, 15, 16, 17, 31, 33, 100, 255, 256, 257, 384, 511, 512};
    int ring = 0;
    logic [31:0] value;
    bit seen;

    test_start();
    fw_ring_setup(ring, 5, 1);

    // Every byte offset of operands and output
    for (int offset = 0; offset < 16; offset++) begin
      int len_n = 25 + offset % 8;
      jobs.push_back(test_dma_job(200, 25, 25 - offset % 3, len_n, len_n, offset));
    end
    test_run_jobs(ring, jobs, TestJobTimeout);

    // Operand lengths from 1 to 512 bytes against a 4,096-bit modulus
    foreach (lengths[i])
      jobs.push_back(test_dma_job(4096, lengths[i], lengths[lengths.size()-1-i], 512, 512, i % 16));

    // Output lengths at the ends of their ranges
    jobs.push_back(test_dma_job(5, 1, 1, 1, 1, 7));
    jobs.push_back(test_dma_job(5, 1, 1, 8, 8, 9));
    jobs.push_back(test_dma_job(65, 9, 3, 9, 9, 15));
    jobs.push_back(test_dma_job(65, 16, 16, 16, 16, 1));
    jobs.push_back(test_dma_job(129, 17, 17, 17, 24, 14));
    jobs.push_back(test_dma_job(1000, 125, 125, 125, 128, 6));
    test_run_jobs(ring, jobs, TestJobTimeout);

    // 4 KiB crossings
    for (int i = 0; i < 4; i++) begin
      int len_n = 128 + 88 * i;
      jobs.push_back(test_dma_job(1000 + 700 * i, 100 + 60 * i, 120, len_n, len_n, i, 7 + 13 * i));
    end
    jobs.push_back(test_dma_job(4096, 512, 512, 512, 512, 0, 256));
    test_run_jobs(ring, jobs, TestJobTimeout);

    // Random latency and backpressure, then AW that waits for its first W
    u_mem.set_latency(1, 40);
    u_mem.set_backpressure(40);
    for (int i = 0; i < 6; i++) begin
      int len_n = 8 + 38 * i;
      int offset = $urandom_range(0, 15);
      int straddle = (i % 2 == 1) ? 5 : 0;
      jobs.push_back(test_dma_job(
                     64 + 300 * i, 8 + 37 * i, 5 + 30 * i, len_n, len_n, offset, straddle));
    end
    test_run_jobs(ring, jobs, TestJobTimeout);
    u_mem.set_aw_waits_for_w(1);
    for (int i = 0; i < 4; i++) begin
      int len_n = 113 + 125 * i;
      int offset = $urandom_range(0, 15);
      jobs.push_back(test_dma_job(900 + 1000 * i, 113 + 120 * i, 100, len_n, len_n, offset));
    end
    test_run_jobs(ring, jobs, TestJobTimeout);
    u_mem.set_aw_waits_for_w(0);
    u_mem.set_backpressure(0);
    u_mem.set_latency(1, 16);
    fw_check_attrs(0, "dma");

    // Bus errors on each phase of a job
    fw_write(fw_ring_reg(ring, FwIrqStatus), 32'h3);
    test_dma_error(ring, "fetch", rpk_pkg::RespSlverr);
    test_dma_error(ring, "fetch", rpk_pkg::RespDecerr);
    test_dma_error(ring, "load", rpk_pkg::RespSlverr);
    test_dma_error(ring, "load", rpk_pkg::RespDecerr);
    test_dma_error(ring, "store", rpk_pkg::RespSlverr);
    test_dma_error(ring, "store", rpk_pkg::RespDecerr);

    // Record write error: ERROR interrupt, ring halted, CONS still advances
    begin
      rpk_model_pkg::rpk_job job = test_dma_job(200, 25, 25, 25, 32, 5);
      rpk_model_pkg::rpk_job next = test_dma_job(200, 25, 25, 25, 32, 6);
      longint unsigned record = fw_cpl_base[ring] + 64'(16 * fw_prod[ring]);
      longint unsigned next_desc;
      int index = fw_prod[ring];
      job.name = "record_write_error";
      fw_clear_logs("dma");
      u_mem.add_error(record, record + 15, rpk_pkg::RespSlverr, 0, 1);
      fw_post(ring, job);
      next_desc = fw_desc_base[ring] + 64'(64 * fw_prod[ring]);
      fw_post(ring, next);
      fw_doorbell(ring);
      fw_wait_irq(TestJobTimeout, seen);
      wait_cycles(200);
      u_mem.clear_errors();

      fw_read(fw_ring_reg(ring, FwIrqStatus), value);
      fw_check(value[1] == 1, $sformatf(
               "IRQ_STATUS 0x%0h after a record write error, expected ERROR", value));
      fw_read(fw_ring_reg(ring, FwRingStatus), value);
      fw_check(value[1] == 1, $sformatf(
               "RING_STATUS 0x%0h after a record write error, expected HALTED", value));
      fw_read(fw_ring_reg(ring, FwCtrl), value);
      fw_check(value[0] == 0, $sformatf(
               "CTRL 0x%0h after a record write error, expected ENABLE clear", value));
      fw_read(fw_ring_reg(ring, FwCons), value);
      fw_check(int'(value[9:0]) == (index + 1) % fw_ring_entries(ring), $sformatf(
               "CONS %0d after a record write error, expected %0d", value[9:0], index + 1));
      fw_check(fw_reads_in(next_desc, 64) == 0, "halted ring fetched its next descriptor");
      fw_check(irq_w == 1, "irq low with ERROR set and enabled");

      // W1C clears ERROR, and setting ENABLE clears HALTED and resumes
      fw_write(fw_ring_reg(ring, FwIrqStatus), 32'h3);
      fw_read(fw_ring_reg(ring, FwIrqStatus), value);
      fw_check(value[1:0] == 2'b00, $sformatf("IRQ_STATUS 0x%0h after W1C", value));
      wait_cycles(2);
      fw_check(irq_w == 0, "irq high after every status bit was cleared");
      void'(fw_pending[ring].pop_front());
      fw_ring_enable(ring, 1);
      fw_read(fw_ring_reg(ring, FwRingStatus), value);
      fw_check(value[1] == 0, $sformatf(
               "RING_STATUS 0x%0h after ENABLE, expected HALTED clear", value));
      fw_run(ring, TestJobTimeout);
    end

    test_wait_idle(TestJobTimeout);
    fw_check(u_mem.reads_outstanding == 0 && u_mem.writes_outstanding == 0,
             "AXI transactions left open at the end of the dma test");
    fw_finish("dma");
  endtask

  // ABORT
  // Writes ABORT and returns the cycle in which its access phase ended
  task test_abort_ring(int ring, output longint unsigned when);
    fw_write(fw_ring_reg(ring, FwAbort), 32'h1);
    when = cycle_now();
  endtask

  // After an abort: one record at the job's index, ring disabled, nothing at
  // the next index, the next descriptor never fetched
  task test_abort_after(int ring, rpk_model_pkg::rpk_job job, longint unsigned next_desc,
                        int next_index, string where);
    logic [31:0] value;
    rpk_model_pkg::byte_q_t bytes;
    longint unsigned start = cycle_now();
    int records;

    // CONS moves past the aborted job only
    forever begin
      fw_read(fw_ring_reg(ring, FwCons), value);
      if (int'(value[9:0]) == (job.index + 1) % fw_ring_entries(ring)) break;
      if (cycle_now() - start > TestJobTimeout) begin
        fw_fail($sformatf("%s: CONS stuck at %0d", where, value[9:0]));
        break;
      end
      wait_cycles(8);
    end
    test_wait_idle(TestJobTimeout);
    wait_cycles(100);

    fw_check_job(job, cycle_now() - job.doorbell_cycle);
    fw_read(fw_ring_reg(ring, FwCtrl), value);
    fw_check(value[0] == 0, $sformatf("%s: CTRL 0x%0h, expected ENABLE clear", where, value));
    fw_read(fw_ring_reg(ring, FwCons), value);
    fw_check(int'(value[9:0]) == (job.index + 1) % fw_ring_entries(ring), $sformatf(
             "%s: CONS %0d, expected %0d", where, value[9:0], job.index + 1));
    fw_mem_read(fw_cpl_base[ring] + 64'(16 * next_index), 16, bytes);
    fw_check(bytes.sum() with (int'(item)) == 0, $sformatf(
             "%s: a record was written at the next index", where));
    fw_check(fw_reads_in(next_desc, 64) == 0, $sformatf("%s: the next descriptor was fetched", where
             ));
    records = 0;
    foreach (u_mem.aw_log[i])
      if (u_mem.aw_log[i].addr >= fw_cpl_base[ring] && u_mem.aw_log[i].addr < fw_cpl_base[ring] + 64'h4000)
        records++;
    fw_check(records == 1, $sformatf("%s: %0d record writes, expected exactly 1", where, records));
    fw_check(u_mem.reads_outstanding == 0 && u_mem.writes_outstanding == 0, $sformatf(
             "%s: %0d reads and %0d writes still open",
             where,
             u_mem.reads_outstanding,
             u_mem.writes_outstanding
             ));
  endtask

  // Rebuilds the ring after an abort so each scenario starts at index 0
  task test_abort_scenario_start(int ring, output rpk_model_pkg::rpk_job job,
                                 output longint unsigned next_desc, input int bits);
    rpk_model_pkg::rpk_job next;
    fw_ring_setup(ring, 3, 1);
    fw_clear_logs("abort");
    job = test_dma_job(
        bits,
        8 * test_words(
            bits
        ),
        8 * test_words(
            bits
        ),
        8 * test_words(
            bits
        ),
        8 * test_words(
            bits
        ),
        5
    );
    job.may_abort = 1;
    fw_post(ring, job);
    next = test_dma_job(64, 8, 8, 8, 8, 0);
    next_desc = fw_desc_base[ring] + 64'(64 * fw_prod[ring]);
    fw_post(ring, next);
    void'(fw_pending[ring].pop_back());
    fw_pending[ring].delete();
    fw_write(fw_ring_reg(ring, FwProd), 32'(fw_prod[ring]));
    job.doorbell_cycle = cycle_now();
  endtask

  task test_abort();
    int ring = 1;
    rpk_model_pkg::rpk_job job;
    longint unsigned next_desc, when, start, commit_offset;
    int max_reads;
    int reads_target;
    logic [31:0] value;
    bit done;

    test_start();

    // Abort of an idle ring: ENABLE clears, no record, no AXI traffic
    fw_ring_setup(ring, 3, 1);
    fw_clear_logs("abort");
    test_abort_ring(ring, when);
    wait_cycles(300);
    fw_read(fw_ring_reg(ring, FwCtrl), value);
    fw_check(value[0] == 0, $sformatf("idle abort: CTRL 0x%0h, expected ENABLE clear", value));
    fw_read(fw_ring_reg(ring, FwCons), value);
    fw_check(value[9:0] == 0, $sformatf("idle abort: CONS %0d", value[9:0]));
    fw_read(fw_ring_reg(ring, FwIrqStatus), value);
    fw_check(value[1:0] == 0, $sformatf("idle abort: IRQ_STATUS 0x%0h", value));
    fw_check(u_mem.ar_log.size() == 0 && u_mem.aw_log.size() == 0 && u_mem.w_log.size() == 0,
             "idle abort: AXI traffic seen");

    // A first run without abort finds how many reads the DMA keeps in flight
    u_mem.set_fixed_latency(400);
    test_abort_scenario_start(ring, job, next_desc, 4096);
    job.may_abort = 0;
    fw_pending[ring].push_back(job);
    fw_wait_ring(ring, TestJobTimeout, done);
    if (done) fw_check_ring(ring);
    reads_target = (u_mem.max_reads_outstanding < 8) ? int'(u_mem.max_reads_outstanding) : 8;
    $display("NOTE abort: at most %0d reads in flight on a 4,096-bit MODMUL at 400-cycle latency",
             u_mem.max_reads_outstanding);
    if (reads_target < 8)
      $display(
          "COVER MISS abort with eight reads in flight: the DMA reached only %0d", reads_target
      );

    // Abort during the operand load at that many reads in flight
    test_wait_idle(TestJobTimeout);
    test_abort_scenario_start(ring, job, next_desc, 4096);
    job.may_abort = 0;
    job.predicted.status = 8'(rpk_pkg::ST_ABORTED);
    job.predicted.products_known = 0;
    job.predicted.products1_known = 0;
    start = cycle_now();
    while (int'(u_mem.reads_outstanding) < reads_target && cycle_now() - start < 20_000)
      wait_cycles(1);
    max_reads = u_mem.reads_outstanding;
    test_abort_ring(ring, when);

    // A doorbell written while the aborted job drains is recorded
    fw_write(fw_ring_reg(ring, FwProd), 32'h3);
    fw_read_expect(fw_ring_reg(ring, FwProd), 1, 0, 32'h3, 32'h3ff, "PROD written during an abort");
    $display("NOTE abort: %0d reads in flight at the abort", max_reads);
    fw_check(max_reads >= 1 && max_reads >= reads_target, $sformatf(
             "abort during load: %0d reads in flight, wanted %0d", max_reads, reads_target));
    test_abort_after(ring, job, next_desc, 1, "abort with reads in flight");
    begin
      int late = 0;
      foreach (u_mem.ar_log[i]) if (u_mem.ar_log[i].cycle > when + 1) late++;
      fw_check(late == 0, $sformatf(
               "abort with reads in flight: %0d reads issued after the abort", late));
    end
    u_mem.set_latency(1, 16);

    // Remaining descriptors, up to that doorbell, run once the ring is
    // enabled again
    fw_clear_logs("abort");
    fw_prod[ring] = 1;
    fw_post(ring, test_dma_job(64, 8, 8, 8, 8, 2));
    fw_post(ring, test_dma_job(128, 16, 16, 16, 16, 11));
    fw_ring_enable(ring, 1);
    fw_run(ring, TestJobTimeout);

    // Abort during a 4,096-bit store with write backpressure and AW after W
    u_mem.set_backpressure(50);
    u_mem.set_aw_waits_for_w(1);
    test_abort_scenario_start(ring, job, next_desc, 4096);
    job.may_abort = 0;
    job.output_undefined = 1;
    job.predicted.status = 8'(rpk_pkg::ST_ABORTED);
    job.predicted.products_known = 0;
    job.predicted.products1_known = 0;
    start = cycle_now();
    forever begin
      int beats = 0;
      foreach (u_mem.w_log[i])
      if (u_mem.w_log[i].addr + 16 > job.desc.addr_out && u_mem.w_log[i].addr < job.desc.addr_out + 512)
        beats++;
      if (beats >= 3) break;
      if (cycle_now() - start > TestJobTimeout) begin
        fw_fail("abort during store: the store never started");
        break;
      end
      wait_cycles(1);
    end
    test_abort_ring(ring, when);
    test_abort_after(ring, job, next_desc, 1, "abort during store");
    u_mem.set_aw_waits_for_w(0);
    u_mem.set_backpressure(0);

    // Abort swept across the record's AW. A reference run gives the commit
    // point, and a fixed-latency memory keeps every run on its schedule.
    u_mem.set_fixed_latency(3);
    test_abort_scenario_start(ring, job, next_desc, 190);
    job.may_abort = 0;
    fw_pending[ring].push_back(job);
    fw_wait_ring(ring, TestJobTimeout, done);
    commit_offset = 0;
    foreach (u_mem.aw_log[i])
      if (u_mem.aw_log[i].addr == fw_cpl_base[ring])
        commit_offset = u_mem.aw_log[i].cycle - job.doorbell_cycle;
    fw_check_ring(ring);
    fw_check(commit_offset != 0, "abort sweep: reference run wrote no record");
    $display("NOTE abort sweep: record AW %0d cycles after the doorbell", commit_offset);

    for (int delta = -8; delta <= 4; delta++) begin
      longint unsigned target;
      longint unsigned record_aw = 0;
      logic [7:0] status;
      test_wait_idle(TestJobTimeout);
      test_abort_scenario_start(ring, job, next_desc, 190);
      target = job.doorbell_cycle + commit_offset + 64'(delta);
      // The ABORT write's access phase ends two cycles after it starts
      while (cycle_now() + 2 < target) wait_cycles(1);
      test_abort_ring(ring, when);
      test_abort_after(ring, job, next_desc, 1, $sformatf("abort sweep %0d", delta));
      foreach (u_mem.aw_log[i])
      if (u_mem.aw_log[i].addr == fw_cpl_base[ring]) record_aw = u_mem.aw_log[i].cycle;
      begin
        rpk_model_pkg::byte_q_t bytes;
        fw_mem_read(fw_cpl_base[ring], 16, bytes);
        status = bytes[0];
      end
      $display("NOTE abort sweep %0d: abort at %0d, record AW at %0d, status %s", delta,
               longint'(when) - longint'(job.doorbell_cycle),
               longint'(record_aw) - longint'(job.doorbell_cycle), rpk_model_pkg::status_name(
               status));
      // One cycle either side of the commit point is left to the rounding of `when`
      if (when + 1 < job.doorbell_cycle + commit_offset)
        fw_check(status == 8'(rpk_pkg::ST_ABORTED), $sformatf(
                 "abort sweep %0d: abort before the commit point gave %s",
                 delta,
                 rpk_model_pkg::status_name(
                     status
                 )
                 ));
      else if (when > job.doorbell_cycle + commit_offset + 1)
        fw_check(status == 8'(rpk_pkg::ST_OK), $sformatf(
                 "abort sweep %0d: abort after the commit point gave %s",
                 delta,
                 rpk_model_pkg::status_name(
                     status
                 )
                 ));
    end
    u_mem.set_latency(1, 16);
    fw_finish("abort");
  endtask

  // RINGS
  function rpk_model_pkg::rpk_job test_small_job(int bits = 64);
    return test_dma_job(bits, (bits + 7) / 8, (bits + 7) / 8, (bits + 7) / 8, (bits + 7) / 8,
                        $urandom_range(0, 15));
  endfunction

  task test_rings();
    logic [31:0] value;
    bit slverr;
    bit done;
    rpk_model_pkg::rpk_job job;
    int order[$];
    int expected_order[$];

    test_start();

    // Register reset values and access errors
    for (int ring = 0; ring < 4; ring++) begin
      fw_read_expect(fw_ring_reg(ring, FwSize), 1, 0, 32'h2, 32'hf, "SIZE reset value");
      fw_read_expect(fw_ring_reg(ring, FwRingStatus), 1, 0, 32'h4, 32'h7,
                     "RING_STATUS reset value");
      fw_read_expect(fw_ring_reg(ring, FwCtrl), 1, 0, 32'h0, 32'h3, "CTRL reset value");
    end
    fw_read_expect(12'h014, 1, 1, 0, '1, "unmapped global offset");
    fw_read_expect(12'h0fc, 1, 1, 0, '1, "unmapped global offset");

    // ENTROPY_TIMEOUT: every access reads it, only a secure access writes it
    fw_read_expect(FwRegEntropyTimeout, 1, 0, 32'h0, '1, "ENTROPY_TIMEOUT reset value");
    fw_read_expect(FwRegEntropyTimeout, 0, 0, 32'h0, '1, "ENTROPY_TIMEOUT non-secure read");
    fw_write_expect(FwRegEntropyTimeout, 32'h0000_0400, 0, 1, "ENTROPY_TIMEOUT non-secure write");
    fw_read_expect(FwRegEntropyTimeout, 1, 0, 32'h0, '1,
                   "ENTROPY_TIMEOUT after a non-secure write");
    fw_write_expect(FwRegEntropyTimeout, 32'hdead_beef, 1, 0, "ENTROPY_TIMEOUT secure write");
    fw_read_expect(FwRegEntropyTimeout, 1, 0, 32'hdead_beef, '1, "ENTROPY_TIMEOUT secure read back");
    fw_read_expect(FwRegEntropyTimeout, 0, 0, 32'hdead_beef, '1,
                   "ENTROPY_TIMEOUT non-secure read back");
    fw_write_expect(FwRegEntropyTimeout, 32'h2152_4110, 0, 1,
                    "ENTROPY_TIMEOUT non-secure write over a value");
    apb_write_strb(FwRegEntropyTimeout, 32'h0000_0001, 4'b0001, 1, slverr);
    fw_check(slverr, "partial-strobe write of ENTROPY_TIMEOUT completed without PSLVERR");
    fw_read_expect(FwRegEntropyTimeout, 1, 0, 32'hdead_beef, '1,
                   "ENTROPY_TIMEOUT after rejected writes");
    fw_read_expect(12'h012, 1, 1, 0, '1, "unaligned read of ENTROPY_TIMEOUT");
    fw_write_expect(FwRegEntropyTimeout, 32'hffff_ffff, 1, 0, "ENTROPY_TIMEOUT all ones");
    fw_read_expect(FwRegEntropyTimeout, 1, 0, 32'hffff_ffff, '1, "ENTROPY_TIMEOUT all ones");
    fw_write_expect(FwRegEntropyTimeout, 32'h0, 1, 0, "ENTROPY_TIMEOUT back to 0");
    fw_read_expect(FwRegEntropyTimeout, 0, 0, 32'h0, '1, "ENTROPY_TIMEOUT back to 0");
    fw_read_expect(fw_ring_reg(0, 12'h30), 1, 1, 0, '1, "unmapped ring offset");
    fw_read_expect(12'h200, 1, 1, 0, '1, "offset above the rings");
    fw_write_expect(FwRegId, 32'h1, 1, 1, "write to ID");
    fw_write_expect(fw_ring_reg(0, FwCons), 32'h1, 1, 1, "write to CONS");
    fw_write_expect(fw_ring_reg(0, FwRingStatus), 32'h1, 1, 1, "write to RING_STATUS");
    fw_write(fw_ring_reg(0, FwIrqEnable), 32'h1);
    apb_write_strb(fw_ring_reg(0, FwIrqEnable), 32'h2, 4'b0011, 1, slverr);
    fw_check(slverr, "partial-strobe write completed without PSLVERR");
    fw_read_expect(fw_ring_reg(0, FwIrqEnable), 1, 0, 32'h1, 32'h3,
                   "IRQ_ENABLE after a partial-strobe write");
    fw_write_expect(fw_ring_reg(0, FwSize), 32'h1, 1, 1, "SIZE 1");
    fw_write_expect(fw_ring_reg(0, FwSize), 32'hb, 1, 1, "SIZE 11");
    fw_read_expect(fw_ring_reg(0, FwSize), 1, 0, 32'h2, 32'hf, "SIZE after rejected writes");

    // Wrap and phase on a four-entry ring, four passes of three jobs. The
    // last record of each pass is found by its phase, as firmware would.
    fw_ring_setup(0, 2, 1);
    for (int pass = 0; pass < 4; pass++) begin
      bit seen;
      for (int i = 0; i < 3; i++) begin
        job = test_small_job();
        fw_post(0, job);
      end
      fw_doorbell(0);
      fw_wait_record(0, job.index, job.phase, TestJobTimeout, seen);
      fw_wait_ring(0, TestJobTimeout, done);
      if (done) fw_check_ring(0);
      fw_read(fw_ring_reg(0, FwRingStatus), value);
      fw_check(value[2] == fw_prod_phase[0], $sformatf(
               "RING_STATUS phase %0d, expected %0d", value[2], fw_prod_phase[0]));
    end

    // Doorbell at or beyond the ring size
    fw_write_expect(fw_ring_reg(0, FwProd), 32'h4, 1, 1, "PROD equal to the entry count");
    fw_write_expect(fw_ring_reg(0, FwProd), 32'h3ff, 1, 1, "PROD 1023 on a four-entry ring");
    fw_read_expect(fw_ring_reg(0, FwProd), 1, 0, 32'(fw_prod[0]), 32'h3ff,
                   "PROD after rejected doorbells");

    // Locked fields while enabled
    fw_write_expect(fw_ring_reg(0, FwDescBaseLo), 32'h40, 1, 1, "DESC_BASE_LO while enabled");
    fw_write_expect(fw_ring_reg(0, FwDescBaseHi), 32'h1, 1, 1, "DESC_BASE_HI while enabled");
    fw_write_expect(fw_ring_reg(0, FwCplBaseLo), 32'h10, 1, 1, "CPL_BASE_LO while enabled");
    fw_write_expect(fw_ring_reg(0, FwCplBaseHi), 32'h1, 1, 1, "CPL_BASE_HI while enabled");
    fw_write_expect(fw_ring_reg(0, FwSize), 32'h3, 1, 1, "SIZE while enabled");
    fw_write_expect(fw_ring_reg(0, FwCtrl), 32'h1, 1, 1, "CTRL clearing SECURE while enabled");
    fw_read_expect(fw_ring_reg(0, FwDescBaseLo), 1, 0, FwDescArea[31:0], '1,
                   "DESC_BASE_LO after a locked write");
    fw_read_expect(fw_ring_reg(0, FwCplBaseLo), 1, 0, FwCplArea[31:0], '1,
                   "CPL_BASE_LO after a locked write");
    fw_read_expect(fw_ring_reg(0, FwCtrl), 1, 0, 32'h3, 32'h3, "CTRL after a locked write");
    fw_write_expect(fw_ring_reg(0, FwCtrl), 32'h3, 1, 0, "CTRL keeping SECURE while enabled");

    // SIZE write while disabled restarts the indices and the phase
    fw_ring_enable(0, 0);
    fw_write_expect(fw_ring_reg(0, FwSize), 32'h3, 1, 0, "SIZE while disabled");
    fw_read_expect(fw_ring_reg(0, FwProd), 1, 0, 0, 32'h3ff, "PROD after a SIZE write");
    fw_read_expect(fw_ring_reg(0, FwCons), 1, 0, 0, 32'h3ff, "CONS after a SIZE write");
    fw_read_expect(fw_ring_reg(0, FwRingStatus), 1, 0, 32'h4, 32'h4, "phase after a SIZE write");

    // Privilege: ring 2 secure, ring 1 non-secure
    fw_ring_setup(1, 3, 0);
    fw_ring_setup(2, 3, 1);
    fw_read_expect(fw_ring_reg(2, FwDescBaseLo), 0, 1, 0, '1, "non-secure read of a secure ring");
    fw_read_expect(fw_ring_reg(2, FwCons), 0, 1, 0, '1, "non-secure read of a secure ring's CONS");
    fw_write_expect(fw_ring_reg(2, FwProd), 32'h1, 0, 1, "non-secure doorbell on a secure ring");
    fw_write_expect(fw_ring_reg(2, FwCtrl), 32'h0, 0, 1, "non-secure CTRL write on a secure ring");
    fw_write_expect(fw_ring_reg(2, FwAbort), 32'h1, 0, 1, "non-secure abort of a secure ring");
    fw_read_expect(fw_ring_reg(2, FwProd), 1, 0, 0, 32'h3ff,
                   "secure ring PROD after non-secure writes");
    fw_read_expect(fw_ring_reg(2, FwCtrl), 1, 0, 32'h3, 32'h3,
                   "secure ring CTRL after non-secure writes");
    fw_ring_enable(1, 0);
    fw_write_expect(fw_ring_reg(1, FwCtrl), 32'h2, 0, 1, "non-secure write setting SECURE");
    fw_read_expect(fw_ring_reg(1, FwCtrl), 1, 0, 32'h0, 32'h3,
                   "CTRL after a non-secure SECURE write");
    fw_write_expect(fw_ring_reg(1, FwCtrl), 32'h1, 0, 0, "non-secure enable of a non-secure ring");
    fw_read_expect(fw_ring_reg(1, FwCons), 0, 0, 0, 32'h3ff,
                   "non-secure read of a non-secure ring");

    // Non-secure IRQ_SUMMARY hides the secure rings
    fw_write(fw_ring_reg(0, FwIrqStatus), 32'h3);
    fw_post(2, test_small_job());
    fw_run(2, TestJobTimeout);
    fw_post(1, test_small_job());
    fw_run(1, TestJobTimeout);
    fw_read_expect(FwRegIrqSummary, 1, 0, 32'h6, 32'hf, "IRQ_SUMMARY secure");
    fw_read_expect(FwRegIrqSummary, 0, 0, 32'h2, 32'hf, "IRQ_SUMMARY non-secure");
    fw_check(irq_w == 1, "irq low with DONE set and enabled");
    fw_write(fw_ring_reg(1, FwIrqStatus), 32'h1);
    fw_write(fw_ring_reg(2, FwIrqStatus), 32'h1);
    fw_read_expect(FwRegIrqSummary, 1, 0, 32'h0, 32'hf, "IRQ_SUMMARY after W1C");
    wait_cycles(2);
    fw_check(irq_w == 0, "irq high after W1C of every ring");

    // IRQ_ENABLE masks the pin but not the status
    fw_write(fw_ring_reg(1, FwIrqEnable), 32'h0);
    fw_post(1, test_small_job());
    fw_run(1, TestJobTimeout);
    fw_read_expect(fw_ring_reg(1, FwIrqStatus), 1, 0, 32'h1, 32'h3,
                   "IRQ_STATUS with the interrupt disabled");
    wait_cycles(2);
    fw_check(irq_w == 0, "irq high for a disabled interrupt");
    fw_write(fw_ring_reg(1, FwIrqStatus), 32'h1);

    // Four busy rings complete in round-robin order with their own AxPROT
    test_wait_idle(TestJobTimeout);
    for (int ring = 0; ring < 4; ring++) begin
      fw_ring_setup(ring, 3, ring % 2 == 0);
      fw_ring_enable(ring, 0);
      for (int i = 0; i < 3; i++) fw_post(ring, test_small_job(ring == 0 ? 600 : 64));
    end
    fw_clear_logs("rings");
    for (int ring = 0; ring < 4; ring++) fw_doorbell(ring);
    for (int ring = 0; ring < 4; ring++) fw_ring_enable(ring, 1);
    for (int ring = 0; ring < 4; ring++) begin
      fw_wait_ring(ring, TestJobTimeout, done);
      if (done) fw_check_ring(ring);
    end
    begin
      int fetch_ring = -1;
      int bad_prot = 0;
      order = {};
      // Requests are logged in order, and a descriptor fetch names the ring
      for (int k = 0; k < u_mem.ar_log.size(); k++) begin
        for (int ring = 0; ring < 4; ring++) begin
          longint unsigned offset = u_mem.ar_log[k].addr - fw_desc_base[ring];
          if (u_mem.ar_log[k].addr >= fw_desc_base[ring] && offset < 64'h1_0000) begin
            order.push_back(ring);
            fetch_ring = ring;
          end
        end
        if (fetch_ring >= 0 && u_mem.ar_log[k].prot != (fw_secure[fetch_ring] ? 0 : 2)) bad_prot++;
      end
      expected_order = '{0, 1, 2, 3, 0, 1, 2, 3, 0, 1, 2, 3};
      fw_check(fw_same_order(order, expected_order), $sformatf(
               "ring service order %p, expected %p", order, expected_order));
      foreach (u_mem.aw_log[k]) begin
        for (int ring = 0; ring < 4; ring++) begin
          longint unsigned offset = u_mem.aw_log[k].addr - fw_cpl_base[ring];
          if (u_mem.aw_log[k].addr >= fw_cpl_base[ring] && offset < 64'h4000 &&
              u_mem.aw_log[k].prot != (fw_secure[ring] ? 0 : 2))
            bad_prot++;
        end
      end
      fw_check(bad_prot == 0, $sformatf(
               "%0d requests with the wrong AxPROT across four rings", bad_prot));
    end

    // A 1,024-entry ring above 4 GiB wraps its 10-bit index. Decode rejects
    // keep the 1,400 jobs short.
    test_wait_idle(TestJobTimeout);
    fw_ring_setup_at(3, 64'h00c0_0000_0040, 64'h00c1_0000_0010, 10, 1);
    fw_read_expect(fw_ring_reg(3, FwDescBaseLo), 1, 0, 32'h40, '1, "DESC_BASE_LO above 4 GiB");
    fw_read_expect(fw_ring_reg(3, FwDescBaseHi), 1, 0, 32'hc0, 32'hff, "DESC_BASE_HI");
    fw_read_expect(fw_ring_reg(3, FwCplBaseLo), 1, 0, 32'h10, '1, "CPL_BASE_LO above 4 GiB");
    fw_read_expect(fw_ring_reg(3, FwCplBaseHi), 1, 0, 32'hc1, 32'hff, "CPL_BASE_HI");
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < 700; i++) begin
        job = test_reject_base(8'h00);
        job.name = "wrap_1024";
        fw_post(3, job);
      end
      fw_run(3, TestJobTimeout);
    end
    fw_read_expect(fw_ring_reg(3, FwRingStatus), 1, 0, 32'h0, 32'h4, "phase after the 1,024 wrap");

    // Low base bits read as zero
    fw_ring_enable(3, 0);
    fw_write(fw_ring_reg(3, FwDescBaseLo), 32'h0000_107f);
    fw_write(fw_ring_reg(3, FwCplBaseLo), 32'h0000_201f);
    fw_read_expect(fw_ring_reg(3, FwDescBaseLo), 1, 0, 32'h0000_1040, '1, "DESC_BASE_LO bits 5:0");
    fw_read_expect(fw_ring_reg(3, FwCplBaseLo), 1, 0, 32'h0000_2010, '1, "CPL_BASE_LO bits 3:0");

    // Disabling a secure ring during its job: the job completes with its own
    // security and completion address, and nothing more is fetched
    test_wait_idle(TestJobTimeout);
    fw_ring_setup(0, 3, 1);
    fw_clear_logs("rings");
    job = test_random_job(8'(rpk_pkg::OP_MODEXP_PUB), 512, 64, 1);
    fw_post(0, job);
    fw_post(0, test_small_job());
    fw_doorbell(0);
    do begin
      wait_cycles(1);
    end while (u_mem.ar_log.size() < 2);
    fw_write_expect(fw_ring_reg(0, FwCtrl), 32'h2, 1, 0, "CTRL clearing ENABLE during a job");
    fw_read_expect(fw_ring_reg(0, FwRingStatus), 1, 0, 32'h1, 32'h1,
                   "RING_STATUS ACTIVE after disable");
    fw_write_expect(fw_ring_reg(0, FwCplBaseLo), 32'h0010_0000, 1, 1, "CPL_BASE_LO while ACTIVE");
    fw_write_expect(fw_ring_reg(0, FwCtrl), 32'h0, 1, 1, "CTRL clearing SECURE while ACTIVE");
    begin
      longint unsigned start = cycle_now();
      forever begin
        fw_read(fw_ring_reg(0, FwCons), value);
        if (value[9:0] == 1 || cycle_now() - start > TestJobTimeout) break;
        wait_cycles(8);
      end
      fw_check(value[9:0] == 1, $sformatf("disabled ring: CONS %0d, expected 1", value[9:0]));
    end
    fw_check_job(fw_pending[0].pop_front(), cycle_now() - job.doorbell_cycle);
    fw_pending[0].delete();
    wait_cycles(200);
    fw_read_expect(fw_ring_reg(0, FwCons), 1, 0, 32'h1, 32'h3ff,
                   "disabled ring CONS after its job");
    fw_read_expect(fw_ring_reg(0, FwRingStatus), 1, 0, 32'h0, 32'h1,
                   "RING_STATUS ACTIVE after the record");
    fw_check(fw_reads_in(fw_desc_base[0] + 64, 64) == 0,
             "disabled ring fetched its next descriptor");
    fw_check_attrs(0, "disabled ring");
    fw_write_expect(fw_ring_reg(0, FwCtrl), 32'h0, 1, 0, "CTRL clearing SECURE once idle");
    fw_finish("rings");
  endtask

  // RESET
  // Checks the ports and registers in the first cycles after a reset
  task test_reset_check(string where);
    logic [31:0] value;
    bit slverr;
    bit axi_quiet;

    // First cycle after reset: APB works, no AXI valid, key and TRNG ports idle
    axi_quiet = !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid;
    fw_check(axi_quiet, $sformatf("%s: AXI valid in the first cycle after reset", where));
    fw_check(km_req == 0, $sformatf("%s: km_req high in the first cycle after reset", where));
    fw_check(!km_ready && !trng_ready, $sformatf(
             "%s: km_ready or trng_ready high in the first cycle after reset", where));
    fw_check(!pready, $sformatf("%s: pready high with no APB transfer after reset", where));
    apb_read(FwRegId, 1, value, slverr);
    fw_check(!slverr && value == 32'h5250_4b01, $sformatf(
             "%s: ID read 0x%08h right after reset", where, value));
    fw_read_expect(FwRegStatus, 1, 0, 32'h1, 32'h3, {where, ": STATUS SWEEP right after reset"});
    for (int ring = 0; ring < 4; ring++) begin
      fw_read_expect(fw_ring_reg(ring, FwCtrl), 1, 0, 32'h0, 32'h3, {where, ": CTRL after reset"});
      fw_read_expect(fw_ring_reg(ring, FwProd), 1, 0, 32'h0, 32'h3ff, {where, ": PROD after reset"
                     });
      fw_read_expect(fw_ring_reg(ring, FwCons), 1, 0, 32'h0, 32'h3ff, {where, ": CONS after reset"
                     });
      fw_read_expect(fw_ring_reg(ring, FwSize), 1, 0, 32'h2, 32'hf, {where, ": SIZE after reset"});
      fw_read_expect(fw_ring_reg(ring, FwDescBaseLo), 1, 0, 32'h0, '1, {
                     where, ": DESC_BASE_LO after reset"});
      fw_read_expect(fw_ring_reg(ring, FwRingStatus), 1, 0, 32'h4, 32'h7, {
                     where, ": RING_STATUS after reset"});
    end
    fw_read_expect(FwRegEntropyTimeout, 1, 0, 32'h0, '1, {where, ": ENTROPY_TIMEOUT after reset"});
    fw_check(u_mem.ar_log.size() == 0 && u_mem.aw_log.size() == 0, $sformatf(
             "%s: AXI request after reset", where));
  endtask

  // Resets the block, watches the manager valids while rst_n is low and
  // checks the ports from the first cycle after reset
  task test_reset_under(int cycles, bit with_memory, string where);
    int valid_cycles = 0;
    string seen = "";
    fork
      begin
        repeat (cycles + 2) begin
          @(posedge clk);
          if (!rst_n && (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid)) begin
            if (valid_cycles == 0)
              seen = $sformatf(
                  "arvalid %0d awvalid %0d wvalid %0d at cycle %0d",
                  m_axi_arvalid,
                  m_axi_awvalid,
                  m_axi_wvalid,
                  cycle_now()
              );
            valid_cycles++;
          end
        end
      end
    join_none
    dut_reset(cycles, with_memory);
    u_mem.clear_logs();
    test_reset_check(where);
    wait fork;
    fw_check(valid_cycles == 0, $sformatf(
             "%s: AXI valid high in %0d cycles with rst_n low (%s)", where, valid_cycles, seen));
  endtask

  // A job right after reset waits for the sweep, then runs normally
  task test_reset_job(string where);
    rpk_model_pkg::rpk_job job;
    logic [31:0] value;
    longint unsigned sweep_seen = 0;
    longint unsigned start = cycle_now();

    fw_ring_setup(0, 3, 1);
    job = test_small_job(300);
    fw_post(0, job);
    fw_doorbell(0);
    forever begin
      fw_read(FwRegStatus, value);
      if (!value[0]) break;
      sweep_seen = cycle_now();
      if (cycle_now() - start > TestSweepTimeout) break;
    end
    fw_check(!value[0], $sformatf(
             "%s: sweep still running after %0d cycles", where, TestSweepTimeout));
    if (sweep_seen > 0)
      foreach (u_mem.ar_log[i])
        fw_check(u_mem.ar_log[i].cycle + 1 >= sweep_seen, $sformatf(
                 "%s: descriptor fetched at cycle %0d while STATUS.SWEEP read 1 at %0d",
                 where,
                 u_mem.ar_log[i].cycle,
                 sweep_seen
                 ));
    begin
      bit done;
      fw_wait_ring(0, TestJobTimeout, done);
      if (done) fw_check_ring(0);
    end
  endtask

  task test_reset();
    rpk_model_pkg::rpk_job job;
    longint unsigned start;

    test_start();

    // Reset with reads in flight, memory port reset too. Each scenario sets
    // ENTROPY_TIMEOUT first so that the reset has a value to clear.
    fw_write(FwRegEntropyTimeout, 32'h0001_0000);
    u_mem.set_fixed_latency(100);
    fw_ring_setup(0, 3, 1);
    job = test_dma_job(4096, 512, 512, 512, 512, 3);
    fw_post(0, job);
    fw_doorbell(0);
    start = cycle_now();
    while (u_mem.reads_outstanding < 2 && cycle_now() - start < 5000) wait_cycles(1);
    fw_check(u_mem.reads_outstanding >= 2, "reset: no reads in flight to reset under");
    $display("NOTE reset: %0d reads in flight at the reset", u_mem.reads_outstanding);
    fw_clear_logs("reset");
    test_reset_under(4, 1, "reset during reads");
    u_mem.set_latency(1, 16);
    test_reset_job("reset during reads");

    // Reset with a write burst half sent
    test_wait_idle(TestJobTimeout);
    fw_write(FwRegEntropyTimeout, 32'h8000_0001);
    u_mem.set_backpressure(60);
    u_mem.set_aw_waits_for_w(1);
    fw_ring_setup(0, 3, 1);
    job = test_dma_job(4096, 512, 512, 512, 512, 9);
    fw_post(0, job);
    fw_doorbell(0);
    start = cycle_now();
    forever begin
      int beats = 0;
      foreach (u_mem.w_log[i])
      if (u_mem.w_log[i].addr + 16 > job.desc.addr_out && u_mem.w_log[i].addr < job.desc.addr_out + 512)
        beats++;
      if (beats >= 2 && u_mem.writes_outstanding > 0) break;
      if (cycle_now() - start > TestJobTimeout) break;
      wait_cycles(1);
    end
    fw_check(u_mem.writes_outstanding > 0, "reset: no write burst open to reset under");
    $display("NOTE reset: %0d write bursts open, %0d W beats logged at the reset",
             u_mem.writes_outstanding, u_mem.w_log.size());
    fw_clear_logs("reset");
    test_reset_under(2, 1, "reset during a store");
    u_mem.set_aw_waits_for_w(0);
    u_mem.set_backpressure(0);
    test_reset_job("reset during a store");

    // Reset of an idle block, memory port left running
    test_wait_idle(TestJobTimeout);
    fw_write(FwRegEntropyTimeout, 32'hffff_ffff);
    fw_clear_logs("reset");
    test_reset_under(1, 0, "reset when idle");
    test_reset_job("reset when idle");
    fw_finish("reset");
  endtask

  // SIGNED-DIGIT DENSITY
  // Random 2,048-bit exponents against a one-word prime modulus, so no job
  // takes the plain-binary rerun
  task test_naf_density(int jobs_total);
    int exp_bits = 2048;
    rpk_model_pkg::byte_q_t n, a, e;
    rpk_model_pkg::rpk_job jobs[$];
    rpk_model_pkg::rpk_job done_jobs[$];
    longint unsigned products_sum = 0;
    longint unsigned weight_sum = 0;
    int reruns = 0;
    real mean;

    // About 50,000 cycles per job at s = 1, so the full set of 500 needs
    // more than the default watchdog allows
    if (tb_timeout < 64'(jobs_total) * 120_000) tb_timeout = 64'(jobs_total) * 120_000;

    test_start();
    n = '{8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hc5};  // 2^64 - 59, prime
    for (int i = 0; i < jobs_total; i++) begin
      rpk_model_pkg::rpk_job job;
      fw_random_below(n, 8, a);
      if (a.sum() with (int'(item)) == 0) a[7] = 8'h01;
      e = {};
      for (int k = 0; k < exp_bits / 8; k++) e.push_back(8'($urandom));
      e[0] |= 8'h80;
      job = fw_job(8'(rpk_pkg::OP_MODEXP_PUB), 64, exp_bits);
      fw_place(job, a, e, n, 8);
      job.name = $sformatf("naf_%0d", i);
      jobs.push_back(job);
    end

    fw_ring_setup(0, 10, 1);
    done_jobs = jobs;
    test_run_jobs(0, jobs, 64'(jobs_total) * 110_000);

    foreach (done_jobs[i]) begin
      rpk_model_pkg::byte_q_t bytes;
      rpk_pkg::record_t record;
      if (done_jobs[i].predicted == null) continue;
      fw_mem_read(fw_cpl_base[0] + 64'(16 * done_jobs[i].index), 16, bytes);
      record = rpk_model_pkg::record_from_bytes(bytes);
      products_sum += record.products1;
      weight_sum += 64'(done_jobs[i].predicted.naf_weight);
      reruns += done_jobs[i].predicted.rerun;
    end
    fw_check(reruns == 0, $sformatf("%0d jobs predicted a rerun against a prime modulus", reruns));
    mean = real'(products_sum) / real'(jobs_total) / real'(exp_bits);
    $display(
        "NAF density: mean products1/m = %0.4f over %0d jobs (model NAF weight %0.4f), target <= 0.36",
        mean, jobs_total, real'(weight_sum) / real'(jobs_total) / real'(exp_bits));
    fw_check(
        products_sum == weight_sum, $sformatf(
        "products1 sum %0d differs from the model's NAF weight sum %0d", products_sum, weight_sum));
    fw_check(mean <= 0.36, $sformatf("mean products1/m %0.4f above 0.36", mean));
    fw_finish($sformatf("naf_density %0d jobs", jobs_total));
  endtask

  // SECRET JOBS ENDED BY A BUS ERROR
  // A public MODMUL first leaves its operands in the unit buffers, and the
  // MODEXP_SEC that follows must clear them before its record even though a
  // load or store error ends it. The clear monitor checks the buffers.
  task test_secret_bus_error();
    string areas[4] = '{"a", "b", "n", "out"};
    int sizes[2] = '{71, 600};

    test_start();
    fw_ring_setup(0, 3, 1);
    foreach (sizes[i]) begin
      foreach (areas[k]) begin
        rpk_model_pkg::rpk_job job;
        longint unsigned addr;
        bit on_write = k == 3;

        fw_post(0, test_random_job(8'(rpk_pkg::OP_MODMUL), sizes[i], 0, 0));
        job = test_random_job(8'(rpk_pkg::OP_MODEXP_SEC), sizes[i], 64, 0);
        job.name = $sformatf("modexp_sec_%0d_error_%s", sizes[i], areas[k]);
        case (k)
          0: addr = job.desc.addr_a;
          1: addr = job.desc.addr_b;
          2: addr = job.desc.addr_n;
          default: addr = job.desc.addr_out + 64'h2;
        endcase
        job.bus_error = 1;
        job.bus_write = on_write;
        job.bus_resp = rpk_pkg::RespSlverr;
        u_mem.add_error(addr, addr, rpk_pkg::RespSlverr, !on_write, on_write);
        fw_post(0, job);
        fw_run(0, TestJobTimeout);
        u_mem.clear_errors();
      end
    end
    fw_check_attrs(0, "secret_bus_error");
    fw_finish("secret_bus_error");
  endtask

  // RANDOM STRESS
  bit stress_strict_abort;  // no AW or AR backpressure, so a handshake is its request
  bit stress_irq_enable[rpk_pkg::NumRings];
  int stress_cons_start[rpk_pkg::NumRings];
  int stress_progress[rpk_pkg::NumRings];
  bit stress_aborted[rpk_pkg::NumRings];
  longint unsigned stress_abort_cycle[rpk_pkg::NumRings];
  int stress_abort_next[rpk_pkg::NumRings];  // CONS once the aborted ring went idle
  longint unsigned stress_enable_cycle[rpk_pkg::NumRings];
  int stress_count_aborted = 0;
  int stress_count_load_errors = 0;
  int stress_count_store_errors = 0;
  int stress_count_status[string];

  // Moduli weighted toward small sizes to keep the run short
  function int stress_bits();
    int pick = $urandom_range(0, 99);
    if (pick < 45) return $urandom_range(2, 128);
    if (pick < 75) return $urandom_range(129, 512);
    if (pick < 92) return $urandom_range(513, 1536);
    return $urandom_range(1537, 4096);
  endfunction

  // Operand below N, or one of the edge values 0, 1, N-1 and N
  function void stress_operand(rpk_model_pkg::byte_q_t n, int bits,
                               output rpk_model_pkg::byte_q_t q);
    int natural = (bits + 7) / 8;
    int s = test_words(bits);
    int pick = $urandom_range(0, 99);
    int len;
    q = {};
    if (pick < 4) return;
    if (pick < 7) begin
      q = n;
      return;
    end
    if (pick < 10) begin
      q = n;
      q[q.size()-1] = q[q.size()-1] & 8'hfe;
      return;
    end
    if (pick < 12) begin
      len = $urandom_range(1, 8 * s);
      for (int i = 0; i < len; i++) q.push_back(8'h00);
      q[len-1] = 8'h01;
      return;
    end
    if (pick < 70) len = natural;
    else if (pick < 85) len = $urandom_range(1, natural);
    else len = $urandom_range(natural, 8 * s);
    fw_random_below(n, len, q);
  endfunction

  function longint unsigned stress_alloc(int len);
    int offset = $urandom_range(0, 15);
    if (len > 1 && $urandom_range(0, 9) == 0) return fw_alloc(len, 0, $urandom_range(1, len - 1));
    return fw_alloc(len, offset);
  endfunction

  function rpk_model_pkg::rpk_job stress_job(int ring);
    rpk_model_pkg::byte_q_t n, a, b, n_padded;
    rpk_model_pkg::rpk_job job;
    rpk_model_pkg::rpk_job rejects[$];
    logic [7:0] opcode;
    int bits, s, natural, len_n, len_out, ebits, pick;

    // decode rejects from the corner list
    if ($urandom_range(0, 99) < 8) begin
      test_reject_jobs(fw_secure[ring], rejects);
      job = rejects[$urandom_range(0, rejects.size()-1)];
      job.name = {"stress_", job.name};
      return job;
    end

    bits = stress_bits();
    s = test_words(bits);
    natural = (bits + 7) / 8;
    pick = $urandom_range(0, 99);
    if (bits > 1536 || pick < 35) opcode = 8'(rpk_pkg::OP_MODMUL);
    else if (pick < 60) opcode = 8'(rpk_pkg::OP_MODEXP_PUB);
    else if (pick < 72) opcode = 8'(rpk_pkg::OP_MODEXP_SEC);
    else if (pick < 94) opcode = 8'(rpk_pkg::OP_MODINV);
    else opcode = 8'(rpk_pkg::OP_ZEROIZE);

    // ZEROIZE reads and writes nothing, so its lengths stay 0 and an abort
    // opens no output area
    if (opcode == 8'(rpk_pkg::OP_ZEROIZE)) begin
      job = fw_job(opcode, bits);
      job.desc.slot = 3'($urandom_range(0, 7));
      job.desc.flags = $urandom_range(0, 1) ? 8'h08 : 8'h00;
      if ($urandom_range(0, 9) == 0) job.desc.flags = 8'($urandom_range(0, 63));
      job.name = job.desc.flags[rpk_pkg::FlagAll] ? "stress_ZEROIZE_ALL" : "stress_ZEROIZE";
      return job;
    end

    // modulus, now and then even or of the wrong length
    fw_random_modulus(bits, n);
    pick = $urandom_range(0, 99);
    if (pick < 3) n[n.size()-1] = n[n.size()-1] & 8'hfe;
    else if (pick < 6) n[0] = n[0] & ~8'(1 << ((bits - 1) % 8));
    len_n = ($urandom_range(0, 2) == 0) ? $urandom_range(natural, 8 * s) : natural;
    n_padded = n;
    while (n_padded.size() < len_n) n_padded.push_front(8'h00);

    stress_operand(n, bits, a);
    b = {};
    ebits = 0;
    if (opcode == 8'(rpk_pkg::OP_MODMUL)) begin
      stress_operand(n, bits, b);
    end else if (opcode == 8'(rpk_pkg::OP_MODEXP_PUB) || opcode == 8'(rpk_pkg::OP_MODEXP_SEC)) begin
      int len_b;
      if ($urandom_range(0, 9) == 0) ebits = $urandom_range(1, 3);
      else if (bits <= 128) ebits = $urandom_range(1, 256);
      else if (bits <= 512) ebits = $urandom_range(1, 128);
      else ebits = $urandom_range(1, 32);
      len_b = ($urandom_range(0, 3) == 0) ?
          $urandom_range(0, 8 * test_words(ebits)) : (ebits + 7) / 8;
      for (int i = 0; i < len_b; i++) b.push_back(8'($urandom));
      if ($urandom_range(0, 49) == 0) foreach (b[i]) b[i] = 8'h00;
    end else if ($urandom_range(0, 3) == 0) begin
      for (int i = 0; i < 8; i++) b.push_back(8'($urandom));
    end
    len_out = $urandom_range(natural, 8 * s);

    job = fw_job(opcode, bits, ebits);
    job.name = $sformatf("stress_%s_%0d", rpk_model_pkg::opcode_name(opcode), bits);
    if ($urandom_range(0, 9) == 0) job.desc.flags = 8'($urandom_range(0, 63));
    job.desc.len_a = 16'(a.size());
    job.desc.len_b = 16'(b.size());
    job.desc.len_n = 16'(len_n);
    job.desc.len_out = 16'(len_out);
    job.desc.addr_a = stress_alloc(a.size());
    job.desc.addr_b = stress_alloc(b.size());
    job.desc.addr_n = stress_alloc(len_n);
    job.desc.addr_out = stress_alloc(len_out);
    fw_mem_write(job.desc.addr_a, a);
    fw_mem_write(job.desc.addr_b, b);
    fw_mem_write(job.desc.addr_n, n_padded);
    return job;
  endfunction

  // One byte of an operand or of the output returns SLVERR or DECERR
  function void stress_inject(rpk_model_pkg::rpk_job job);
    longint unsigned addr[$];
    longint unsigned len[$];
    longint unsigned lo;
    int pick = $urandom_range(0, 99);
    int k;
    logic [1:0] resp = $urandom_range(0, 1) == 1 ? rpk_pkg::RespSlverr : rpk_pkg::RespDecerr;

    if (!job.predicted.reads_operands) return;
    if (pick < 5) begin
      if (job.desc.len_a != 0) begin
        addr.push_back(job.desc.addr_a);
        len.push_back(64'(job.desc.len_a));
      end
      if (job.desc.opcode != 8'(rpk_pkg::OP_MODINV) && job.desc.len_b != 0) begin
        addr.push_back(job.desc.addr_b);
        len.push_back(64'(job.desc.len_b));
      end
      addr.push_back(job.desc.addr_n);
      len.push_back(64'(job.desc.len_n));
      k  = $urandom_range(0, addr.size() - 1);
      lo = addr[k] + 64'($urandom_range(0, int'(len[k]) - 1));
      u_mem.add_error(lo, lo, resp, 1, 0);
      job.bus_write = 0;
      stress_count_load_errors++;
    end else if (pick < 10 && job.predicted.status == 8'(rpk_pkg::ST_OK)) begin
      lo = job.desc.addr_out + 64'($urandom_range(0, int'(job.desc.len_out) - 1));
      u_mem.add_error(lo, lo, resp, 0, 1);
      job.bus_write = 1;
      stress_count_store_errors++;
    end else begin
      return;
    end
    job.bus_error = 1;
    job.bus_resp = resp;
    job.name = {job.name, job.bus_write ? "_store_error" : "_load_error"};
  endfunction

  // Non-secure rings take either kind of access
  function bit stress_access(int ring);
    return fw_secure[ring] ? 1'b1 : 1'($urandom_range(0, 1));
  endfunction

  task stress_post(int ring, int count);
    for (int i = 0; i < count; i++) begin
      rpk_model_pkg::rpk_job job;
      job = stress_job(ring);
      job.secure = fw_secure[ring];
      fw_predict(job);
      stress_inject(job);
      fw_post(ring, job);
    end
  endtask

  task stress_doorbell(int ring);
    longint unsigned now = cycle_now();
    foreach (fw_pending[ring][i])
      if (fw_pending[ring][i].doorbell_cycle == 0) fw_pending[ring][i].doorbell_cycle = now;
    fw_write(fw_ring_reg(ring, FwProd), 32'(fw_prod[ring]), stress_access(ring));
  endtask

  task stress_setup_ring(int ring, bit secure);
    stress_irq_enable[ring] = 1'($urandom_range(0, 1));
    fw_ring_setup(ring, $urandom_range(2, 5), secure, stress_irq_enable[ring]);
  endtask

  function void stress_memory(int epoch);
    int mode = $urandom_range(0, 4);
    bit aw_waits = 1'($urandom_range(0, 1));
    int backpressure = 0;
    case (mode)
      0: u_mem.set_fixed_latency($urandom_range(1, 24));
      1: u_mem.set_latency(1, 16);
      2: begin
        u_mem.set_latency(1, 60);
        backpressure = $urandom_range(10, 50);
      end
      3: begin
        u_mem.set_latency(20, 120);
        backpressure = $urandom_range(0, 30);
      end
      default: begin
        u_mem.set_latency(1, 8);
        backpressure = $urandom_range(30, 60);
      end
    endcase
    if (mode != 0) u_mem.set_backpressure(backpressure);
    u_mem.set_aw_waits_for_w(aw_waits);
    stress_strict_abort = backpressure == 0 && !aw_waits;
    $display("NOTE stress epoch %0d: memory mode %0d, backpressure %0d, AW waits for W %0d", epoch,
             mode, backpressure, aw_waits);
  endfunction

  // Abort, an optional doorbell while it drains, then re-enable
  task stress_abort(int ring, int extra);
    logic [31:0] value;
    longint unsigned start;

    fw_write(fw_ring_reg(ring, FwAbort), 32'h1, stress_access(ring));
    stress_abort_cycle[ring] = cycle_now() - 1;
    stress_aborted[ring] = 1;
    if (extra > 0) begin
      stress_post(ring, extra);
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

    // A disabled ring must not move
    wait_cycles($urandom_range(0, 400));
    fw_read_expect(fw_ring_reg(ring, FwCons), 1, 0, 32'(stress_abort_next[ring]), 32'h3ff,
                   $sformatf("ring %0d CONS while disabled after abort", ring));
    fw_read_expect(fw_ring_reg(ring, FwProd), 1, 0, 32'(fw_prod[ring]), 32'h3ff, $sformatf(
                   "ring %0d PROD after abort", ring));
    fw_write(fw_ring_reg(ring, FwCtrl), {30'b0, fw_secure[ring], 1'b1}, stress_access(ring));
    stress_enable_cycle[ring] = cycle_now() - 1;
    $display("NOTE stress: ring %0d aborted at cycle %0d, CONS %0d, re-enabled at %0d", ring,
             stress_abort_cycle[ring], stress_abort_next[ring], stress_enable_cycle[ring]);
  endtask

  // Polls every CONS until each ring reaches its producer index. CONS must
  // only move forward and never pass the jobs posted in this epoch.
  task stress_drain(longint unsigned timeout);
    longint unsigned start = cycle_now();
    logic [31:0] value;
    bit all_done;
    forever begin
      all_done = 1;
      for (int ring = 0; ring < 4; ring++) begin
        int progress;
        fw_read(fw_ring_reg(ring, FwCons), value);
        progress = (int'(value[9:0]) - stress_cons_start[ring] + fw_ring_entries(ring)) %
            fw_ring_entries(ring);
        if (progress < stress_progress[ring] || progress > fw_pending[ring].size())
          fw_fail($sformatf(
                  "ring %0d: CONS %0d went from %0d to %0d completions of %0d posted",
                  ring,
                  value[9:0],
                  stress_progress[ring],
                  progress,
                  fw_pending[ring].size()
                  ));
        stress_progress[ring] = progress;
        if (int'(value[9:0]) != fw_prod[ring]) all_done = 0;
      end
      if (all_done) return;
      if (cycle_now() - start > timeout) begin
        fw_fail($sformatf("stress: rings not drained within %0d cycles", timeout));
        return;
      end
      wait_cycles(64);
    end
  endtask

  function longint unsigned stress_last_cycle(bit on_write, longint unsigned addr,
                                              output int count);
    longint unsigned cycle = 0;
    count = 0;
    if (on_write) begin
      foreach (u_mem.aw_log[i])
      if (u_mem.aw_log[i].addr == addr) begin
        cycle = u_mem.aw_log[i].cycle;
        count++;
      end
    end else begin
      foreach (u_mem.ar_log[i])
      if (u_mem.ar_log[i].addr == addr && u_mem.ar_log[i].len == 3) begin
        cycle = u_mem.ar_log[i].cycle;
        count++;
      end
    end
    return cycle;
  endfunction

  // The record of the job an abort hit decides which outcome it must carry
  function void stress_resolve_abort(rpk_model_pkg::rpk_job job, longint unsigned fetch_cycle,
                                     longint unsigned record_cycle);
    rpk_model_pkg::byte_q_t bytes;
    rpk_pkg::record_t record;
    int ring = job.ring;
    longint unsigned abort_cycle = stress_abort_cycle[ring];
    int candidate = (stress_abort_next[ring] - 1 + fw_ring_entries(ring)) % fw_ring_entries(ring);

    if (!stress_aborted[ring]) return;
    if (job.index == stress_abort_next[ring] && fetch_cycle != 0 &&
        fetch_cycle < stress_enable_cycle[ring])
      fw_fail($sformatf(
              "ring %0d index %0d fetched at cycle %0d while the ring was disabled (re-enabled at %0d)",
              ring,
              job.index,
              fetch_cycle,
              stress_enable_cycle[ring]
              ));
    if (job.index != candidate) return;

    fw_mem_read(fw_cpl_base[ring] + 64'(16 * job.index), 16, bytes);
    record = rpk_model_pkg::record_from_bytes(bytes);
    if (record.status == 8'(rpk_pkg::ST_ABORTED)) begin
      fw_check(record_cycle > abort_cycle, $sformatf(
               "ring %0d index %0d: ABORTED although its record AW at cycle %0d came before the abort at %0d",
               ring,
               job.index,
               record_cycle,
               abort_cycle
               ));
      job.predicted.status = 8'(rpk_pkg::ST_ABORTED);
      job.predicted.products_known = 0;
      job.predicted.products1_known = 0;
      job.bus_error = 0;
      job.output_undefined = 1;
      fw_allow_write(job.desc.addr_out, 64'(job.desc.len_out));
      stress_count_aborted++;
    end else if (stress_strict_abort && fetch_cycle != 0 && fetch_cycle < abort_cycle &&
                 record_cycle > abort_cycle + 1) begin
      fw_fail($sformatf(
              "ring %0d index %0d: status %s, but the abort at cycle %0d came between its fetch at %0d and its record AW at %0d",
              ring,
              job.index,
              rpk_model_pkg::status_name(
                  record.status
              ),
              abort_cycle,
              fetch_cycle,
              record_cycle
              ));
    end
  endfunction

  // Every AR and AW lies in an area of its own ring and carries its AxPROT
  function void stress_check_areas(int epoch);
    longint unsigned lo[$];
    longint unsigned hi[$];
    int prot[$];
    bit on_write[$];
    int outside = 0;
    int bad_prot = 0;

    for (int ring = 0; ring < 4; ring++) begin
      int p = fw_secure[ring] ? 0 : 2;
      lo.push_back(fw_desc_base[ring]);
      hi.push_back(fw_desc_base[ring] + 64'(64 * fw_ring_entries(ring)) - 1);
      prot.push_back(p);
      on_write.push_back(0);
      lo.push_back(fw_cpl_base[ring]);
      hi.push_back(fw_cpl_base[ring] + 64'(16 * fw_ring_entries(ring)) - 1);
      prot.push_back(p);
      on_write.push_back(1);
      foreach (fw_pending[ring][i]) begin
        rpk_model_pkg::rpk_job job;
        longint unsigned addr[4];
        int len[4];
        job = fw_pending[ring][i];
        if (!job.predicted.reads_operands) continue;
        addr = '{job.desc.addr_a, job.desc.addr_b, job.desc.addr_n, job.desc.addr_out};
        len = '{
            int'(job.desc.len_a),
            int'(job.desc.len_b),
            int'(job.desc.len_n),
            int'(job.desc.len_out)
        };
        if (job.desc.opcode == 8'(rpk_pkg::OP_MODINV)) len[1] = 0;
        for (int k = 0; k < 4; k++) begin
          if (len[k] == 0) continue;
          lo.push_back(addr[k] & ~64'hf);
          hi.push_back((addr[k] + 64'(len[k]) - 1) | 64'hf);
          prot.push_back(p);
          on_write.push_back(k == 3);
        end
      end
    end

    for (int write = 0; write < 2; write++) begin
      int count;
      count = (write != 0) ? u_mem.aw_log.size() : u_mem.ar_log.size();
      for (int i = 0; i < count; i++) begin
        rpk_tb_pkg::axi_addr_rec_t request;
        longint unsigned first, last;
        int found;
        request = (write != 0) ? u_mem.aw_log[i] : u_mem.ar_log[i];
        first = request.addr;
        last = (first & ~64'hf) + 64'(16 * (int'(request.len) + 1)) - 1;
        found = -1;
        foreach (lo[k])
        if (on_write[k] == write[0] && first >= lo[k] && last <= hi[k]) begin
          found = k;
          break;
        end
        if (found < 0) begin
          if (outside < 4)
            $display(
                "ERROR: stress epoch %0d: %s of 0x%010h, %0d beats, outside every area (cycle %0d)",
                epoch,
                (write != 0) ? "AW" : "AR",
                first,
                request.len + 1,
                request.cycle
            );
          outside++;
        end else if (request.prot != prot[found]) begin
          bad_prot++;
        end
      end
    end
    fw_check(outside == 0, $sformatf(
             "stress epoch %0d: %0d requests outside the job areas", epoch, outside));
    fw_check(bad_prot == 0, $sformatf(
             "stress epoch %0d: %0d requests with another ring's AxPROT", epoch, bad_prot));
  endfunction

  task stress_check_epoch(int epoch);
    logic [3:0] summary_secure = '0;
    logic [3:0] summary_nonsecure = '0;
    longint unsigned now;

    test_wait_idle(TestJobTimeout);
    stress_check_areas(epoch);
    now = cycle_now();

    for (int ring = 0; ring < 4; ring++) begin
      int records;
      int posted;
      records = 0;
      posted  = fw_pending[ring].size();
      fw_read_expect(fw_ring_reg(ring, FwCons), 1, 0, 32'(fw_prod[ring]), 32'h3ff, $sformatf(
                     "stress ring %0d CONS", ring));
      fw_read_expect(fw_ring_reg(ring, FwRingStatus), 1, 0, {29'b0, fw_prod_phase[ring], 2'b00},
                     32'h7, $sformatf("stress ring %0d RING_STATUS", ring));
      fw_read_expect(fw_ring_reg(ring, FwCtrl), 1, 0, {30'b0, fw_secure[ring], 1'b1}, 32'h3,
                     $sformatf("stress ring %0d CTRL", ring));

      // One fetch and one record per descriptor
      while (fw_pending[ring].size() != 0) begin
        rpk_model_pkg::rpk_job job;
        int fetches, writes;
        longint unsigned fetch_cycle, record_cycle;
        job = fw_pending[ring].pop_front();
        fetch_cycle = stress_last_cycle(0, fw_desc_base[ring] + 64'(64 * job.index), fetches);
        record_cycle = stress_last_cycle(1, fw_cpl_base[ring] + 64'(16 * job.index), writes);
        stress_resolve_abort(job, fetch_cycle, record_cycle);

        // An abort can stop a job between its internal fetch request and the AR
        fw_check(
            (fetches == 1 || fetches == 0 && job.predicted.status == 8'(rpk_pkg::ST_ABORTED)) &&
                 writes == 1,
            $sformatf(
            "ring %0d index %0d: %0d descriptor fetches and %0d record writes, expected one each",
            ring,
            job.index,
            fetches,
            writes
            ));
        fw_check_job(job, now - job.doorbell_cycle);
        begin
          rpk_model_pkg::byte_q_t bytes;
          fw_mem_read(fw_cpl_base[ring] + 64'(16 * job.index), 16, bytes);
          stress_count_status[rpk_model_pkg::status_name(bytes[0])]++;
        end
      end
      foreach (u_mem.aw_log[i])
      if (u_mem.aw_log[i].addr >= fw_cpl_base[ring] &&
          u_mem.aw_log[i].addr < fw_cpl_base[ring] + 64'(16 * fw_ring_entries(
              ring
          )))
        records++;
      fw_check(records == posted, $sformatf(
               "ring %0d: %0d record writes for %0d descriptors", ring, records, posted));

      // Every record returned OKAY, so DONE is set exactly when a job ran
      fw_read_expect(fw_ring_reg(ring, FwIrqStatus), 1, 0, {30'b0, 1'b0, posted != 0}, 32'h3,
                     $sformatf("stress ring %0d IRQ_STATUS", ring));
      if (posted != 0 && stress_irq_enable[ring]) begin
        summary_secure[ring] = 1;
        if (!fw_secure[ring]) summary_nonsecure[ring] = 1;
      end
    end

    fw_read_expect(FwRegIrqSummary, 1, 0, {28'b0, summary_secure}, 32'hf,
                   "stress IRQ_SUMMARY secure");
    fw_read_expect(FwRegIrqSummary, 0, 0, {28'b0, summary_nonsecure}, 32'hf,
                   "stress IRQ_SUMMARY non-secure");
    fw_check(irq_w == (summary_secure != 0), $sformatf(
             "stress epoch %0d: irq %0d with IRQ_SUMMARY 0x%0h", epoch, irq_w, summary_secure));
    for (int ring = 0; ring < 4; ring++)
      fw_write(fw_ring_reg(ring, FwIrqStatus), 32'h3, stress_access(ring));
    fw_read_expect(FwRegIrqSummary, 1, 0, 32'h0, 32'hf, "stress IRQ_SUMMARY after W1C");
    wait_cycles(2);
    fw_check(irq_w == 0, "stress: irq high after W1C of every ring");

    fw_clear_logs($sformatf("stress epoch %0d", epoch));
    u_mem.clear_errors();
    fw_allow_lo = {};
    fw_allow_hi = {};
    fw_check(u_mem.reads_outstanding == 0 && u_mem.writes_outstanding == 0, $sformatf(
             "stress epoch %0d: AXI transactions open while idle", epoch));
  endtask

  task stress_epoch(int epoch, output int posted);
    int quota[rpk_pkg::NumRings];
    int abort_ring = -1;
    bit abort_done = 0;
    logic [31:0] status;

    for (int ring = 0; ring < 4; ring++) begin
      int room;
      room = fw_ring_entries(ring) - 1;
      quota[ring] = $urandom_range(0, room < 8 ? room : 8);
      stress_cons_start[ring] = fw_prod[ring];
      stress_progress[ring] = 0;
      stress_aborted[ring] = 0;
    end
    if ($urandom_range(0, 99) < 40) begin
      abort_ring = $urandom_range(0, 3);
      if (quota[abort_ring] == 0) quota[abort_ring] = 1;
    end

    // Chunks of jobs to random rings at random times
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
        stress_post(ring, chunk);
        quota[ring] -= chunk;
        stress_doorbell(ring);
        wait_cycles($urandom_range(0, 2000));
      end

      if (abort_ring >= 0 && !abort_done && ($urandom_range(
              0, 2
          ) == 0 || candidates.size() == 0)) begin
        // Half the aborts wait until the ring's job runs
        if ($urandom_range(0, 1) == 1 && fw_pending[abort_ring].size() != 0) begin
          longint unsigned start;
          start = cycle_now();
          do begin
            fw_read(FwRegStatus, status);
          end while (!(status[1] && int'(status[3:2]) == abort_ring) &&
                     cycle_now() - start < 20_000);
          wait_cycles($urandom_range(0, 600));
        end
        stress_abort(abort_ring, quota[abort_ring]);
        quota[abort_ring] = 0;
        abort_done = 1;
      end
    end

    posted = 0;
    for (int ring = 0; ring < 4; ring++) posted += fw_pending[ring].size();
    stress_drain(64'(posted + 1) * TestJobTimeout / 4);
    stress_check_epoch(epoch);
  endtask

  task test_stress(int jobs_total);
    int jobs_done = 0;
    int epoch = 0;
    bit secure[rpk_pkg::NumRings];

    test_start();
    for (int ring = 0; ring < 4; ring++) secure[ring] = 1'($urandom_range(0, 1));
    if (secure[0] == secure[1] && secure[1] == secure[2] && secure[2] == secure[3])
      secure[$urandom_range(0, 3)] = !secure[0];
    for (int ring = 0; ring < 4; ring++) stress_setup_ring(ring, secure[ring]);
    fw_clear_logs("stress setup");

    while (jobs_done < jobs_total) begin
      int posted;
      epoch++;

      // New sizes and security for some rings now and then
      if (epoch > 1 && $urandom_range(0, 3) == 0) begin
        int ring;
        ring = $urandom_range(0, 3);
        secure[ring] = 1'($urandom_range(0, 1));
        if (secure[0] == secure[1] && secure[1] == secure[2] && secure[2] == secure[3])
          secure[(ring+1)%4] = !secure[ring];
        for (int r = 0; r < 4; r++)
        if (r == ring || secure[r] != fw_secure[r]) stress_setup_ring(r, secure[r]);
        fw_clear_logs("stress setup");
      end

      stress_memory(epoch);
      $display("NOTE stress epoch %0d: sizes %0d %0d %0d %0d, secure %0d%0d%0d%0d", epoch,
               fw_log2size[0], fw_log2size[1], fw_log2size[2], fw_log2size[3], fw_secure[0],
               fw_secure[1], fw_secure[2], fw_secure[3]);
      stress_epoch(epoch, posted);
      jobs_done += posted;
    end

    u_mem.set_aw_waits_for_w(0);
    u_mem.set_backpressure(0);
    u_mem.set_latency(1, 16);
    $display("NOTE stress: %0d jobs in %0d epochs, %0d aborted, %0d load errors, %0d store errors",
             jobs_done, epoch, stress_count_aborted, stress_count_load_errors,
             stress_count_store_errors);
    foreach (stress_count_status[name])
      $display("NOTE stress: %0d records with status %s", stress_count_status[name], name);
    fw_finish("stress");
  endtask

  // RACE TESTS
  // The monitor samples the ports after the drive skew, so its cycle numbers
  // match those of the memory logs.
  longint unsigned race_b_cycles[$];
  longint unsigned race_write_cycles[$];
  logic [11:0] race_write_addr[$];
  longint unsigned race_irq_rises[$];
  longint unsigned race_irq_falls[$];
  longint unsigned race_clear_delay = 1;  // cycles from a W1C access phase to irq low
  bit race_monitor_on = 0;

  task race_monitor_start();
    race_monitor_on = 1;
    fork
      begin
        bit irq_before;
        irq_before = irq_w;
        while (race_monitor_on) begin
          @(posedge clk);
          #(2 * DriveSkew);
          if (m_axi_bvalid && m_axi_bready) race_b_cycles.push_back(cycle_count);
          if (psel && penable && pwrite) begin
            race_write_cycles.push_back(cycle_count);
            race_write_addr.push_back(paddr);
          end
          if (irq_w && !irq_before) race_irq_rises.push_back(cycle_count);
          if (!irq_w && irq_before) race_irq_falls.push_back(cycle_count);
          irq_before = irq_w;
        end
      end
    join_none
  endtask

  // Only while nothing is outstanding, so B number k belongs to AW number k
  function void race_clear_logs(string where);
    fw_clear_logs(where);
    race_b_cycles = {};
    race_write_cycles = {};
    race_write_addr = {};
    race_irq_rises = {};
    race_irq_falls = {};
  endfunction

  function longint unsigned race_last_write(logic [11:0] addr);
    for (int i = race_write_cycles.size() - 1; i >= 0; i--)
    if (race_write_addr[i] == addr) return race_write_cycles[i];
    fw_fail($sformatf("race monitor saw no write to 0x%03h", addr));
    return 0;
  endfunction

  function longint unsigned race_record_b(int ring, int index);
    int k = -1;
    foreach (u_mem.aw_log[i])
    if (u_mem.aw_log[i].addr == fw_cpl_base[ring] + 64'(16 * index)) k = i;
    if (k < 0 || k >= race_b_cycles.size()) begin
      fw_fail($sformatf("ring %0d index %0d: no B response seen for the record", ring, index));
      return 0;
    end
    return race_b_cycles[k];
  endfunction

  // Waits until the access phase of the next APB write falls in `target`
  task race_write_at(longint unsigned target, logic [11:0] addr, logic [31:0] data,
                     output longint unsigned access);
    @(posedge clk);
    #(DriveSkew / 2);
    while (cycle_now() + 1 < target) begin
      @(posedge clk);
      #(DriveSkew / 2);
    end
    fw_write(addr, data);
    access = race_last_write(addr);
  endtask

  task race_write_now(logic [11:0] addr, logic [31:0] data, output longint unsigned access);
    fw_write(addr, data);
    access = race_last_write(addr);
  endtask

  task race_wait_inactive(int ring);
    logic [31:0] value;
    longint unsigned start = cycle_now();
    forever begin
      fw_read(fw_ring_reg(ring, FwRingStatus), value);
      if (value[0] == 0) return;
      if (cycle_now() - start > TestJobTimeout) begin
        fw_fail($sformatf("ring %0d still ACTIVE", ring));
        return;
      end
      wait_cycles(8);
    end
  endtask

  function int race_index(int ring, int steps);
    return (fw_prod[ring] + steps) % fw_ring_entries(ring);
  endfunction

  // Aborted job expectations
  function void race_expect_aborted(rpk_model_pkg::rpk_job job);
    job.predicted.status = 8'(rpk_pkg::ST_ABORTED);
    job.predicted.products_known = 0;
    job.predicted.products1_known = 0;
    job.output_undefined = 1;
    fw_allow_write(job.desc.addr_out, 64'(job.desc.len_out));
  endfunction

  // Watches the AW channel live for the handshake at `addr`
  task race_wait_aw(longint unsigned addr, output longint unsigned cycle);
    longint unsigned start = cycle_now();
    forever begin
      @(posedge clk);
      #(2 * DriveSkew);
      if (m_axi_awvalid && m_axi_awready && 64'(m_axi_awaddr) == addr) begin
        cycle = cycle_count;
        return;
      end
      if (cycle_count - start > TestJobTimeout) begin
        fw_fail($sformatf("no AW to 0x%010h within %0d cycles", addr, TestJobTimeout));
        cycle = cycle_count;
        return;
      end
    end
  endtask

  // A W1C whose access phase is in cycle w drops irq in cycle w + delay.
  // Measured with irq high and no event near, so that an event seen on irq in
  // cycle r meets a W1C in cycle r - delay.
  task race_calibrate(int ring);
    longint unsigned access;
    race_clear_logs("calibration");
    race_write_now(fw_ring_reg(ring, FwIrqStatus), 32'h3, access);
    wait_cycles(8);
    if (race_irq_falls.size() == 0 || race_irq_falls[0] <= access) begin
      fw_fail("calibration: irq did not fall after a W1C of every status bit");
      return;
    end
    race_clear_delay = race_irq_falls[0] - access;
    $display("NOTE race calibration: irq falls %0d cycles after the W1C access phase",
             race_clear_delay);
  endtask

  // The cycle in which a W1C meets the status change that irq shows after
  // the B response. Every status bit must be clear before the run.
  function longint unsigned race_event_cycle(longint unsigned response);
    foreach (race_irq_rises[i])
    if (race_irq_rises[i] > response) return race_irq_rises[i] - race_clear_delay;
    fw_fail($sformatf("irq did not rise after the B response at cycle %0d", response));
    return response;
  endfunction

  // One job whose record B returns OKAY (DONE) or SLVERR (ERROR), with an
  // optional W1C of that bit aimed at `aim` cycles after the record's AW
  task race_irq_job(int ring, int event_bit, bit w1c, longint unsigned aim,
                    output longint unsigned record_aw, output longint unsigned response,
                    output longint unsigned access);
    rpk_model_pkg::rpk_job job = test_small_job();
    longint unsigned record = fw_cpl_base[ring] + 64'(16 * fw_prod[ring]);
    longint unsigned doorbell;
    logic [31:0] value;
    bit done;

    test_wait_idle(TestJobTimeout);
    race_clear_logs("irq_race");
    job.name = (event_bit != 0) ? "irq_race_error" : "irq_race_done";
    if (event_bit == 1) u_mem.add_error(record, record + 15, rpk_pkg::RespSlverr, 0, 1);
    fw_post(ring, job);
    job.doorbell_cycle = cycle_now();
    race_write_now(fw_ring_reg(ring, FwProd), 32'(fw_prod[ring]), doorbell);
    race_wait_aw(record, record_aw);
    access = 0;
    if (w1c)
      race_write_at(record_aw + aim, fw_ring_reg(ring, FwIrqStatus), 32'(1 << event_bit), access);
    fw_wait_ring(ring, TestJobTimeout, done);
    response = race_record_b(ring, job.index);
    wait_cycles(8);

    if (event_bit == 0) begin
      if (done) fw_check_ring(ring);
    end else begin
      void'(fw_pending[ring].pop_front());
      u_mem.clear_errors();
      fw_read(fw_ring_reg(ring, FwRingStatus), value);
      fw_check(value[1] == 1, $sformatf(
               "irq_race: RING_STATUS 0x%0h after a failed record write, expected HALTED", value));
      fw_ring_enable(ring, 1);
    end
  endtask

  task test_irq_race();
    int ring = 0;
    longint unsigned record_aw, response, access, aim, event_delay;
    logic [31:0] value;

    test_start();
    u_mem.set_fixed_latency(4);
    fw_ring_setup(ring, 3, 1);
    race_monitor_start();

    for (int event_bit = 0; event_bit < 2; event_bit++) begin
      string name;
      int seen[7];
      name = (event_bit != 0) ? "ERROR" : "DONE";
      seen = '{default: 0};

      // Reference run from a clear status
      fw_write(fw_ring_reg(ring, FwIrqStatus), 32'h3);
      race_irq_job(ring, event_bit, 0, 0, record_aw, response, access);
      begin
        longint unsigned rise;
        rise = race_irq_rises.size() != 0 ? race_irq_rises[0] : 0;
        race_calibrate(ring);
        race_irq_rises = {rise};
      end
      event_delay = race_event_cycle(response) - response;
      aim = response + event_delay - record_aw;
      $display("NOTE irq_race %s: record B %0d cycles after its AW, event %0d cycles after B",
               name, response - record_aw, event_delay);

      // Offsets -3 to 3 from the event, repeated until each one has been hit
      for (int attempt = 0; attempt < 35; attempt++) begin
        longint relative;
        bit set;
        int delta;
        delta = attempt % 7 - 3;
        if (attempt >= 7 && seen[delta+3] != 0) continue;

        // The bit is set before the race, so a W1C after the event clears it
        fw_read(fw_ring_reg(ring, FwIrqStatus), value);
        if (value[event_bit] == 0) race_irq_job(ring, event_bit, 0, 0, record_aw, response, access);
        fw_read(fw_ring_reg(ring, FwIrqStatus), value);
        fw_check(value[event_bit] == 1, $sformatf("irq_race %s: bit not set before the race", name
                 ));

        race_irq_job(ring, event_bit, 1, aim + 64'(delta), record_aw, response, access);
        fw_read(fw_ring_reg(ring, FwIrqStatus), value);
        set = value[event_bit];
        relative = longint'(access) - longint'(response + event_delay);
        if (relative >= -3 && relative <= 3) seen[int'(relative)+3]++;
        $display("NOTE irq_race %s: W1C %0d cycles from the event, bit %0d", name, relative, set);
        if (relative <= 0)
          fw_check(
              set == 1, $sformatf(
              "irq_race %s: W1C %0d cycles from the event cleared the new event", name, relative));
        else
          fw_check(set == 0, $sformatf(
                   "irq_race %s: W1C %0d cycles after the event left the bit set", name, relative));
        wait_cycles(2);
        fw_check(irq_w == (value[1:0] != 0), $sformatf(
                 "irq_race %s: irq %0d with IRQ_STATUS 0x%0h", name, irq_w, value));
      end
      for (int k = 0; k < 7; k++)
      fw_check(seen[k] != 0, $sformatf(
               "irq_race %s: no run placed the W1C %0d cycles from the event", name, k - 3));
    end

    race_monitor_on = 0;
    u_mem.set_latency(1, 16);
    fw_finish("irq_race");
  endtask

  // Counts descriptor fetches and record writes of one index
  function void race_once(int ring, int index, string where);
    int fetches, writes;
    void'(stress_last_cycle(0, fw_desc_base[ring] + 64'(64 * index), fetches));
    void'(stress_last_cycle(1, fw_cpl_base[ring] + 64'(16 * index), writes));
    fw_check(fetches == 1 && writes == 1, $sformatf(
             "%s: ring %0d index %0d fetched %0d times with %0d record writes, expected one each",
             where,
             ring,
             index,
             fetches,
             writes
             ));
  endfunction

  task test_doorbell_race();
    longint unsigned doorbell, response, access, record_aw, aim, abort_aim;
    rpk_model_pkg::rpk_job first, second, other;
    logic [31:0] value;
    bit done;

    test_start();
    u_mem.set_fixed_latency(4);
    for (int ring = 0; ring < 4; ring++) fw_ring_setup(ring, 3, 1);
    race_monitor_start();

    // PROD WRITE MEETS THE CONS UPDATE
    // Every status is cleared before a run, so the first irq rise marks the
    // cycle in which the first job completes.
    race_clear_logs("doorbell_race");
    first = test_small_job();
    fw_post(0, first);
    first.doorbell_cycle = cycle_now();
    race_write_now(fw_ring_reg(0, FwProd), 32'(fw_prod[0]), doorbell);
    race_wait_aw(fw_cpl_base[0] + 64'(16 * first.index), record_aw);
    fw_wait_ring(0, TestJobTimeout, done);
    response = race_record_b(0, first.index);
    wait_cycles(8);
    begin
      longint unsigned rise;
      rise = race_irq_rises.size() != 0 ? race_irq_rises[0] : 0;
      race_calibrate(0);
      race_irq_rises = {rise};
    end
    aim = race_event_cycle(response) - record_aw;
    if (done) fw_check_ring(0);
    $display("NOTE doorbell_race: CONS update %0d cycles after the record's AW", aim);

    for (int busy = 0; busy < 2; busy++) begin
      int seen[7];
      seen = '{default: 0};
      for (int attempt = 0; attempt < 35; attempt++) begin
        string where;
        longint relative;
        int delta;
        delta = attempt % 7 - 3;
        if (attempt >= 7 && seen[delta+3] != 0) continue;
        where = $sformatf("doorbell_race CONS attempt %0d ring 1 busy %0d", attempt, busy);
        test_wait_idle(TestJobTimeout);
        for (int ring = 0; ring < 4; ring++) fw_write(fw_ring_reg(ring, FwIrqStatus), 32'h3);
        race_clear_logs("doorbell_race");
        first  = test_small_job();
        second = test_small_job();
        fw_post(0, first);
        fw_post(0, second);
        if (busy != 0) begin
          other = test_small_job();
          fw_post(1, other);
        end
        first.doorbell_cycle  = cycle_now();
        second.doorbell_cycle = first.doorbell_cycle;
        race_write_now(fw_ring_reg(0, FwProd), 32'(second.index), doorbell);
        if (busy != 0) fw_doorbell(1);
        race_wait_aw(fw_cpl_base[0] + 64'(16 * first.index), record_aw);
        race_write_at(record_aw + aim + 64'(delta), fw_ring_reg(0, FwProd), 32'(fw_prod[0]),
                      access);
        fw_wait_ring(0, TestJobTimeout, done);
        if (busy != 0) fw_wait_ring(1, TestJobTimeout, done);
        test_wait_idle(TestJobTimeout);
        response = race_record_b(0, first.index);
        relative = longint'(access) - longint'(race_event_cycle(response));
        if (relative >= -3 && relative <= 3) seen[int'(relative)+3]++;
        $display("NOTE %s: PROD write %0d cycles from the CONS update", where, relative);
        race_once(0, first.index, where);
        race_once(0, second.index, where);
        if (busy != 0) race_once(1, other.index, where);
        fw_check_ring(0);
        fw_check_ring(1);
      end
      for (int k = 0; k < 7; k++)
      fw_check(seen[k] != 0, $sformatf(
               "doorbell_race: no PROD write %0d cycles from the CONS update (ring 1 busy %0d)",
               k - 3,
               busy
               ));
    end

    // PROD WRITE DURING AN ABORT
    // A long MODEXP_PUB is aborted 300 cycles after its doorbell, and the
    // next doorbell is written right after the abort or around the cycle in
    // which the ABORTED record completes.
    abort_aim = 0;
    for (int attempt = 0; attempt <= 8; attempt++) begin
      string where;
      int ring;
      int delta;
      longint unsigned abort_access;
      rpk_model_pkg::rpk_job later[$];
      ring  = 2;
      later = {};
      delta = (attempt - 2) % 7 - 3;
      if (attempt == 0) where = "doorbell_race abort reference";
      else if (attempt == 1) where = "doorbell_race abort back to back";
      else where = $sformatf("doorbell_race abort attempt %0d", attempt);
      test_wait_idle(TestJobTimeout);
      for (int r = 0; r < 4; r++) fw_write(fw_ring_reg(r, FwIrqStatus), 32'h3);
      race_clear_logs("doorbell_race");
      first = test_random_job(8'(rpk_pkg::OP_MODEXP_PUB), 512, 64, 1);
      fw_post(ring, first);
      race_expect_aborted(first);
      for (int i = 0; i < 2; i++) begin
        later.push_back(test_small_job());
        fw_post(ring, later[i]);
      end
      first.doorbell_cycle = cycle_now();
      race_write_now(fw_ring_reg(ring, FwProd), 32'(later[0].index), doorbell);
      race_write_at(doorbell + 300, fw_ring_reg(ring, FwAbort), 32'h1, abort_access);
      foreach (later[i]) later[i].doorbell_cycle = cycle_now();
      if (attempt == 1) begin
        fw_write(fw_ring_reg(ring, FwProd), 32'(fw_prod[ring]));
      end else if (attempt > 1) begin
        race_wait_aw(fw_cpl_base[ring] + 64'(16 * first.index), record_aw);
        race_write_at(record_aw + abort_aim + 64'(delta), fw_ring_reg(ring, FwProd),
                      32'(fw_prod[ring]), access);
      end else begin
        race_wait_aw(fw_cpl_base[ring] + 64'(16 * first.index), record_aw);
      end
      race_wait_inactive(ring);
      wait_cycles(100);
      response = race_record_b(ring, first.index);
      if (attempt == 0) begin
        abort_aim = race_event_cycle(response) - record_aw;
        $display(
            "NOTE doorbell_race: ABORTED record completes %0d cycles after its AW, %0d after the abort",
            abort_aim, record_aw + abort_aim - abort_access);
        fw_write(fw_ring_reg(ring, FwProd), 32'(fw_prod[ring]));
      end else if (attempt > 1) begin
        $display("NOTE %s: PROD write %0d cycles from the ABORTED record's completion", where,
                 longint'(access) - longint'(race_event_cycle(response)));
      end

      fw_read_expect(fw_ring_reg(ring, FwCtrl), 1, 0, 32'h2, 32'h3, {where, ": CTRL"});
      fw_read_expect(fw_ring_reg(ring, FwCons), 1, 0, 32'(later[0].index), 32'h3ff, {where, ": CONS"
                     });
      fw_read_expect(fw_ring_reg(ring, FwProd), 1, 0, 32'(fw_prod[ring]), 32'h3ff, {where, ": PROD"
                     });
      fw_check(fw_reads_in(fw_desc_base[ring] + 64'(64 * later[0].index), 64) == 0, {
               where, ": the next descriptor was fetched while disabled"});
      fw_check_job(fw_pending[ring].pop_front(), cycle_now() - first.doorbell_cycle);

      // The doorbell survives the abort
      fw_ring_enable(ring, 1);
      fw_wait_ring(ring, TestJobTimeout, done);
      test_wait_idle(TestJobTimeout);
      race_once(ring, first.index, where);
      foreach (later[i]) race_once(ring, later[i].index, where);
      if (done) fw_check_ring(ring);
      else fw_pending[ring].delete();
    end

    // PROD AND ABORT BACK TO BACK ON AN IDLE RING
    for (int gap = 0; gap < 8; gap++) begin
      string where;
      int ring;
      int index;
      int fetches, writes;
      longint unsigned abort_access, record_cycle;
      where = $sformatf("doorbell_race abort gap %0d", gap);
      ring  = 3;
      test_wait_idle(TestJobTimeout);
      race_clear_logs("doorbell_race");
      first = test_small_job();
      index = fw_prod[ring];
      fw_post(ring, first);
      @(posedge clk);
      #(DriveSkew / 2);
      first.doorbell_cycle = cycle_now();
      race_write_now(fw_ring_reg(ring, FwProd), 32'(fw_prod[ring]), doorbell);
      if (gap > 0) wait_cycles(gap);
      race_write_now(fw_ring_reg(ring, FwAbort), 32'h1, abort_access);
      race_wait_inactive(ring);
      wait_cycles(200);
      test_wait_idle(TestJobTimeout);
      fw_read_expect(fw_ring_reg(ring, FwCtrl), 1, 0, 32'h2, 32'h3, {where, ": CTRL"});
      fw_read(fw_ring_reg(ring, FwCons), value);
      void'(stress_last_cycle(0, fw_desc_base[ring] + 64'(64 * index), fetches));
      record_cycle = stress_last_cycle(1, fw_cpl_base[ring] + 64'(16 * index), writes);
      $display("NOTE %s: abort %0d cycles after the doorbell, CONS %0d, %0d fetches, %0d records",
               where, abort_access - doorbell, value[9:0], fetches, writes);
      if (int'(value[9:0]) == index) begin
        // The abort came first: nothing fetched, the job waits for ENABLE
        fw_check(fetches == 0 && writes == 0, $sformatf(
                 "%s: CONS unchanged but %0d fetches and %0d record writes", where, fetches, writes
                 ));
        fw_ring_enable(ring, 1);
        fw_wait_ring(ring, TestJobTimeout, done);
        test_wait_idle(TestJobTimeout);
        race_once(ring, index, where);
        if (done) fw_check_ring(ring);
        else fw_pending[ring].delete();
      end else begin
        fw_check(int'(value[9:0]) == (index + 1) % fw_ring_entries(ring), $sformatf(
                 "%s: CONS %0d, expected %0d or %0d", where, value[9:0], index, index + 1));
        // The job runs from its internal fetch request, which an abort can
        // stop before the AR is issued
        fw_check(record_cycle > abort_access && writes == 1 && fetches <= 1, $sformatf(
                 "%s: %0d record writes (last AW at cycle %0d) and %0d fetches for an abort at %0d",
                 where,
                 writes,
                 record_cycle,
                 fetches,
                 abort_access
                 ));
        race_expect_aborted(first);
        fw_check_ring(ring);
        fw_ring_enable(ring, 1);
      end
    end

    race_monitor_on = 0;
    u_mem.set_latency(1, 16);
    fw_finish("doorbell_race");
  endtask

  // REGISTER FIELDS
  task test_reg_fields();
    logic [31:0] value;
    rpk_model_pkg::rpk_job job;
    longint unsigned start;
    bit busy_seen = 0;
    bit done;

    test_start();
    fw_read_expect(FwRegCaps, 1, 0, {11'b0, 13'd4096, 4'd8, 4'd4}, '1, "CAPS with reserved bits");
    fw_read_expect(FwRegStatus, 0, 0, 32'h0, '1, "STATUS idle, non-secure read");
    fw_read_expect(FwRegIrqSummary, 1, 0, 32'h0, '1, "IRQ_SUMMARY idle");

    // ABORT reads 0, and a write with bit 0 clear leaves the ring alone
    fw_ring_setup(0, 3, 1);
    fw_read_expect(fw_ring_reg(0, FwAbort), 1, 0, 32'h0, '1, "ABORT read");
    fw_write_expect(fw_ring_reg(0, FwAbort), 32'h0, 1, 0, "ABORT write of 0");
    fw_write_expect(fw_ring_reg(0, FwAbort), 32'hffff_fffe, 1, 0, "ABORT write with bit 0 clear");
    fw_read_expect(fw_ring_reg(0, FwCtrl), 1, 0, 32'h3, '1, "CTRL after ABORT writes of bit 0 clear");
    fw_post(0, test_small_job());
    fw_run(0, TestJobTimeout);

    // Reserved bits of SIZE and PROD refuse the write
    fw_write_expect(fw_ring_reg(0, FwProd), 32'h8000_0001, 1, 1, "PROD with bit 31 set");
    fw_read_expect(fw_ring_reg(0, FwProd), 1, 0, 32'(fw_prod[0]), '1, "PROD after a refused write");
    fw_ring_enable(0, 0);
    fw_write_expect(fw_ring_reg(0, FwSize), 32'h0000_0013, 1, 1, "SIZE with bit 4 set");
    fw_write_expect(fw_ring_reg(0, FwSize), 32'h8000_0004, 1, 1, "SIZE with bit 31 set");
    fw_read_expect(fw_ring_reg(0, FwSize), 1, 0, 32'h3, '1, "SIZE after refused writes");
    fw_read_expect(fw_ring_reg(0, FwCons), 1, 0, 32'(fw_prod[0]), '1,
                   "CONS after refused SIZE writes");

    // Other reserved bits read 0 and are ignored on writes
    fw_write_expect(fw_ring_reg(0, FwDescBaseLo), 32'hffff_ffff, 1, 0, "DESC_BASE_LO all ones");
    fw_read_expect(fw_ring_reg(0, FwDescBaseLo), 1, 0, 32'hffff_ffc0, '1, "DESC_BASE_LO all ones");
    fw_write_expect(fw_ring_reg(0, FwDescBaseHi), 32'hffff_ff5a, 1, 0, "DESC_BASE_HI all ones");
    fw_read_expect(fw_ring_reg(0, FwDescBaseHi), 1, 0, 32'h0000_005a, '1, "DESC_BASE_HI bits 31:8");
    fw_write_expect(fw_ring_reg(0, FwCplBaseLo), 32'hffff_ffff, 1, 0, "CPL_BASE_LO all ones");
    fw_read_expect(fw_ring_reg(0, FwCplBaseLo), 1, 0, 32'hffff_fff0, '1, "CPL_BASE_LO all ones");
    fw_write_expect(fw_ring_reg(0, FwCplBaseHi), 32'hffff_ffa5, 1, 0, "CPL_BASE_HI all ones");
    fw_read_expect(fw_ring_reg(0, FwCplBaseHi), 1, 0, 32'h0000_00a5, '1, "CPL_BASE_HI bits 31:8");
    fw_write_expect(fw_ring_reg(0, FwIrqEnable), 32'hffff_fffe, 1, 0, "IRQ_ENABLE reserved bits");
    fw_read_expect(fw_ring_reg(0, FwIrqEnable), 1, 0, 32'h2, '1, "IRQ_ENABLE reserved bits");
    fw_write_expect(fw_ring_reg(0, FwCtrl), 32'hffff_fffe, 1, 0, "CTRL reserved bits");
    fw_read_expect(fw_ring_reg(0, FwCtrl), 1, 0, 32'h2, '1, "CTRL reserved bits");
    fw_write_expect(fw_ring_reg(0, FwIrqStatus), 32'hffff_fffc, 1, 0, "IRQ_STATUS reserved bits");
    fw_read_expect(fw_ring_reg(0, FwIrqStatus), 1, 0, 32'h1, '1, "IRQ_STATUS reserved bits");
    fw_read_expect(fw_ring_reg(0, FwRingStatus), 1, 0, 32'h0, 32'hffff_fffb,
                   "RING_STATUS reserved bits");
    fw_ring_setup(0, 3, 1);

    // STATUS names the running job's ring, and RING_STATUS shows it ACTIVE
    fw_ring_setup(2, 3, 0);
    job = test_random_job(8'(rpk_pkg::OP_MODEXP_PUB), 1024, 64, 1);
    fw_post(2, job);
    fw_doorbell(2);
    start = cycle_now();
    do begin
      fw_read(FwRegStatus, value, 0);
      if (value[1]) begin
        busy_seen = 1;
        fw_check(value == 32'h0000_000a, $sformatf(
                 "STATUS 0x%08h during a job of ring 2, expected 0x0000000a", value));
        fw_read_expect(fw_ring_reg(2, FwRingStatus), 0, 0, 32'h1, 32'h3,
                       "RING_STATUS of the running ring");
        fw_read_expect(fw_ring_reg(0, FwRingStatus), 1, 0, 32'h0, 32'h3,
                       "RING_STATUS of an idle ring");
        break;
      end
    end while (cycle_now() - start < TestSweepTimeout);
    fw_check(busy_seen, "STATUS.BUSY never read 1 during a 1,024-bit MODEXP_PUB");
    fw_wait_ring(2, TestJobTimeout, done);
    if (done) fw_check_ring(2);
    test_wait_idle(TestJobTimeout);
    fw_read_expect(FwRegStatus, 1, 0, 32'h0, '1, "STATUS after the job");
    fw_read_expect(FwRegIrqSummary, 0, 0, 32'h4, '1, "IRQ_SUMMARY after the ring 2 job");

    // Every register back at its reset value, after each was set
    for (int ring = 0; ring < 4; ring++) begin
      fw_ring_setup_at(ring, 64'h00a0_0000_0040 + 64'(ring) * 64'h1_0000,
                       64'h00b0_0000_0010 + 64'(ring) * 64'h4000, 4, ring % 2 == 0);
      fw_post(ring, test_small_job());
      fw_run(ring, TestJobTimeout);
    end
    fw_write(FwRegEntropyTimeout, 32'h0000_1234);
    test_wait_idle(TestJobTimeout);
    fw_clear_logs("reg_fields");
    test_reset_under(2, 0, "reg_fields");
    for (int ring = 0; ring < 4; ring++) begin
      string where = $sformatf("ring %0d after reset", ring);
      fw_read_expect(fw_ring_reg(ring, FwDescBaseLo), 1, 0, 32'h0, '1, {where, ": DESC_BASE_LO"});
      fw_read_expect(fw_ring_reg(ring, FwDescBaseHi), 1, 0, 32'h0, '1, {where, ": DESC_BASE_HI"});
      fw_read_expect(fw_ring_reg(ring, FwCplBaseLo), 1, 0, 32'h0, '1, {where, ": CPL_BASE_LO"});
      fw_read_expect(fw_ring_reg(ring, FwCplBaseHi), 1, 0, 32'h0, '1, {where, ": CPL_BASE_HI"});
      fw_read_expect(fw_ring_reg(ring, FwSize), 1, 0, 32'h2, '1, {where, ": SIZE"});
      fw_read_expect(fw_ring_reg(ring, FwCtrl), 1, 0, 32'h0, '1, {where, ": CTRL"});
      fw_read_expect(fw_ring_reg(ring, FwProd), 1, 0, 32'h0, '1, {where, ": PROD"});
      fw_read_expect(fw_ring_reg(ring, FwCons), 1, 0, 32'h0, '1, {where, ": CONS"});
      fw_read_expect(fw_ring_reg(ring, FwIrqStatus), 1, 0, 32'h0, '1, {where, ": IRQ_STATUS"});
      fw_read_expect(fw_ring_reg(ring, FwIrqEnable), 1, 0, 32'h0, '1, {where, ": IRQ_ENABLE"});
      fw_read_expect(fw_ring_reg(ring, FwRingStatus), 1, 0, 32'h4, '1, {where, ": RING_STATUS"});
      fw_secure[ring] = 0;
    end
    fw_read_expect(FwRegIrqSummary, 1, 0, 32'h0, '1, "IRQ_SUMMARY after reset");
    fw_check(irq_w == 0, "irq high after reset");
    test_wait_idle(TestSweepTimeout);
    fw_read_expect(FwRegStatus, 1, 0, 32'h0, '1, "STATUS after the reset sweep");
    fw_finish("reg_fields");
  endtask

  // RECORD CYCLE COUNT
  // First cycle of the descriptor ARVALID and of the record AWVALID, seen
  // after the drive skew like the race monitor
  task cycles_watch(longint unsigned desc_addr, longint unsigned record_addr,
                    output longint unsigned ar_first, output longint unsigned aw_first);
    longint unsigned start = cycle_now();
    ar_first = 0;
    aw_first = 0;
    while (aw_first == 0 && cycle_now() - start < TestJobTimeout) begin
      @(posedge clk);
      #(2 * DriveSkew);
      if (ar_first == 0 && m_axi_arvalid && 64'(m_axi_araddr) == desc_addr) ar_first = cycle_count;
      if (m_axi_awvalid && 64'(m_axi_awaddr) == record_addr) aw_first = cycle_count;
    end
  endtask

  task test_record_cycles();
    rpk_model_pkg::byte_q_t bytes;
    rpk_pkg::record_t record;
    string kinds[$] = '{"modmul", "modexp_pub", "modinv", "reject", "fetch_error"};

    test_start();
    fw_ring_setup(0, 3, 1);
    for (int setting = 0; setting < 2; setting++) begin
      if (setting == 0) begin
        u_mem.set_fixed_latency(4);
        u_mem.set_backpressure(0);
      end else begin
        u_mem.set_latency(1, 40);
        u_mem.set_backpressure(30);
      end
      foreach (kinds[k]) begin
        rpk_model_pkg::rpk_job job;
        longint unsigned desc_addr = fw_desc_base[0] + 64'(64 * fw_prod[0]);
        longint unsigned record_addr = fw_cpl_base[0] + 64'(16 * fw_prod[0]);
        longint unsigned ar_first, aw_first, expected;
        case (kinds[k])
          "modmul": job = test_small_job(200);
          "modexp_pub": job = test_random_job(8'(rpk_pkg::OP_MODEXP_PUB), 256, 64, 0);
          "modinv": job = test_random_job(8'(rpk_pkg::OP_MODINV), 128, 0, 1);
          "reject": job = test_reject_base(8'h00);
          default: begin
            job = test_small_job(64);
            job.bus_error = 1;
            job.bus_write = 0;
            job.bus_resp = rpk_pkg::RespSlverr;
            u_mem.add_error(desc_addr, desc_addr + 63, rpk_pkg::RespSlverr, 1, 0);
          end
        endcase
        job.name = {"cycles_", kinds[k]};
        fw_post(0, job);
        fork
          cycles_watch(desc_addr, record_addr, ar_first, aw_first);
          fw_run(0, TestJobTimeout);
        join
        u_mem.clear_errors();
        fw_mem_read(record_addr, 16, bytes);
        record = rpk_model_pkg::record_from_bytes(bytes);
        fw_check(ar_first != 0 && aw_first != 0, $sformatf(
                 "%s: descriptor ARVALID or record AWVALID not seen", job.name));
        expected = aw_first - ar_first + 4;
        fw_check(64'(record.cycles) == expected, $sformatf(
                 "%s: record cycles %0d, expected %0d (ARVALID %0d, AWVALID %0d)",
                 job.name,
                 record.cycles,
                 expected,
                 ar_first,
                 aw_first
                 ));
        $display("NOTE record_cycles %s setting %0d: record %0d, ports %0d", job.name, setting,
                 record.cycles, expected);

        // One 4-beat descriptor read and one single-beat record write
        begin
          int fetches = 0, records = 0, bad = 0;
          foreach (u_mem.ar_log[i])
          if (u_mem.ar_log[i].addr == desc_addr) begin
            fetches++;
            if (u_mem.ar_log[i].len != 3) bad++;
          end
          foreach (u_mem.aw_log[i])
          if (u_mem.aw_log[i].addr == record_addr) begin
            records++;
            if (u_mem.aw_log[i].len != 0) bad++;
          end
          fw_check(fetches == 1 && records == 1 && bad == 0, $sformatf(
                   "%s: %0d descriptor reads and %0d record writes, %0d with the wrong length",
                   job.name, fetches, records, bad));
        end
        fw_clear_logs(job.name);
      end
    end
    u_mem.set_latency(1, 16);
    u_mem.set_backpressure(0);
    fw_finish("record_cycles");
  endtask

  // HALT AGAINST ENABLE
  // One job whose record write gets SLVERR. The ring is disabled once the
  // descriptor has been read, and a CTRL write that sets ENABLE can be aimed
  // at `aim` cycles after the record's AW.
  task halt_race_job(int ring, bit enable_write, longint unsigned aim,
                     output longint unsigned record_aw, output longint unsigned response,
                     output longint unsigned access);
    rpk_model_pkg::rpk_job job = test_small_job();
    longint unsigned record = fw_cpl_base[ring] + 64'(16 * fw_prod[ring]);
    longint unsigned doorbell;
    longint unsigned start;
    bit done;

    test_wait_idle(TestJobTimeout);
    race_clear_logs("halt_race");
    job.name = "halt_race";
    u_mem.add_error(record, record + 15, rpk_pkg::RespSlverr, 0, 1);
    fw_post(ring, job);
    job.doorbell_cycle = cycle_now();
    race_write_now(fw_ring_reg(ring, FwProd), 32'(fw_prod[ring]), doorbell);
    start = cycle_now();
    while (u_mem.ar_log.size() == 0 && cycle_now() - start < 2_000) wait_cycles(1);
    fw_write(fw_ring_reg(ring, FwCtrl), {30'b0, fw_secure[ring], 1'b0});
    race_wait_aw(record, record_aw);
    access = 0;
    if (enable_write)
      race_write_at(record_aw + aim, fw_ring_reg(ring, FwCtrl), {30'b0, fw_secure[ring], 1'b1},
                    access);
    fw_wait_ring(ring, TestJobTimeout, done);
    response = race_record_b(ring, job.index);
    wait_cycles(8);
    void'(fw_pending[ring].pop_front());
    u_mem.clear_errors();
  endtask

  task test_halt_race();
    int ring = 0;
    int seen[7];
    longint unsigned record_aw, response, access, aim, event_delay, rise;
    logic [31:0] status, ctrl;

    test_start();
    u_mem.set_fixed_latency(4);
    fw_ring_setup(ring, 3, 1);
    race_monitor_start();
    seen = '{default: 0};

    // Reference run from a clear status
    halt_race_job(ring, 0, 0, record_aw, response, access);
    rise = race_irq_rises.size() != 0 ? race_irq_rises[0] : 0;
    fw_ring_enable(ring, 1);
    race_calibrate(ring);
    race_irq_rises = {rise};
    event_delay = race_event_cycle(response) - response;
    aim = response + event_delay - record_aw;
    $display("NOTE halt_race: record B %0d cycles after its AW, halt %0d cycles after B",
             response - record_aw, event_delay);

    for (int attempt = 0; attempt < 35; attempt++) begin
      longint relative;
      int delta = attempt % 7 - 3;
      if (attempt >= 7 && seen[delta+3] != 0) continue;
      fw_ring_enable(ring, 1);
      fw_write(fw_ring_reg(ring, FwIrqStatus), 32'h3);
      halt_race_job(ring, 1, aim + 64'(delta), record_aw, response, access);
      fw_read(fw_ring_reg(ring, FwRingStatus), status);
      fw_read(fw_ring_reg(ring, FwCtrl), ctrl);
      relative = longint'(access) - longint'(response + event_delay);
      if (relative >= -3 && relative <= 3) seen[int'(relative)+3]++;
      $display("NOTE halt_race: ENABLE write %0d cycles from the halt, HALTED %0d ENABLE %0d",
               relative, status[1], ctrl[0]);
      if (relative <= 0)
        fw_check(status[1] == 1 && ctrl[0] == 0, $sformatf(
                 "halt_race: ENABLE write %0d cycles from the halt left HALTED %0d ENABLE %0d",
                 relative, status[1], ctrl[0]));
      else
        fw_check(status[1] == 0 && ctrl[0] == 1, $sformatf(
                 "halt_race: ENABLE write %0d cycles after the halt left HALTED %0d ENABLE %0d",
                 relative, status[1], ctrl[0]));
      fw_read_expect(fw_ring_reg(ring, FwIrqStatus), 1, 0, 32'h2, 32'h3, "halt_race: ERROR set");
    end
    for (int k = 0; k < 7; k++)
    fw_check(seen[k] != 0, $sformatf(
             "halt_race: no run placed the ENABLE write %0d cycles from the halt", k - 3));

    race_monitor_on = 0;
    u_mem.set_latency(1, 16);
    fw_finish("halt_race");
  endtask

  // LOCKED WRITE AGAINST THE END OF A JOB
  // A SIZE write that may be refused, with its access phase in `target`
  task lock_write_at(longint unsigned target, logic [11:0] addr, logic [31:0] data,
                     output longint unsigned access, output bit slverr);
    @(posedge clk);
    #(DriveSkew / 2);
    while (cycle_now() + 1 < target) begin
      @(posedge clk);
      #(DriveSkew / 2);
    end
    apb_write(addr, data, 1, slverr);
    access = race_last_write(addr);
  endtask

  // One job that ends on a ring whose locked fields are then free. With
  // `halt` the record write gets SLVERR and halts the enabled ring, otherwise
  // the ring is disabled once the descriptor has been read. A SIZE write
  // with the other size can be aimed at `aim` cycles after the record's AW.
  task lock_race_job(int ring, bit halt, bit size_write, longint unsigned aim,
                     output longint unsigned record_aw, output longint unsigned response,
                     output longint unsigned access, output bit slverr);
    rpk_model_pkg::rpk_job job = test_small_job();
    longint unsigned record = fw_cpl_base[ring] + 64'(16 * fw_prod[ring]);
    longint unsigned doorbell, start;
    int new_size = (fw_log2size[ring] == 3) ? 4 : 3;

    test_wait_idle(TestJobTimeout);
    fw_ring_enable(ring, 1);
    fw_write(fw_ring_reg(ring, FwIrqStatus), 32'h3);
    race_clear_logs("lock_race");
    job.name = halt ? "lock_race_halt" : "lock_race_disabled";
    if (halt) u_mem.add_error(record, record + 15, rpk_pkg::RespSlverr, 0, 1);
    fw_post(ring, job);
    job.doorbell_cycle = cycle_now();
    race_write_now(fw_ring_reg(ring, FwProd), 32'(fw_prod[ring]), doorbell);
    if (!halt) begin
      start = cycle_now();
      while (u_mem.ar_log.size() == 0 && cycle_now() - start < 2_000) wait_cycles(1);
      fw_ring_enable(ring, 0);
    end
    race_wait_aw(record, record_aw);
    access = 0;
    slverr = 1;
    if (size_write)
      lock_write_at(record_aw + aim, fw_ring_reg(ring, FwSize), 32'(new_size), access, slverr);
    race_wait_inactive(ring);
    wait_cycles(8);
    response = race_record_b(ring, job.index);
    if (halt) void'(fw_pending[ring].pop_front());
    else fw_check_job(fw_pending[ring].pop_front(), cycle_now() - job.doorbell_cycle);
    u_mem.clear_errors();
  endtask

  // The ring after a SIZE write that was refused or taken
  task lock_check_ring(int ring, bit taken, int old_size, int cons, string where);
    if (taken) begin
      fw_read_expect(fw_ring_reg(ring, FwSize), 1, 0, 32'(old_size == 3 ? 4 : 3), 32'hf,
                     {where, ": SIZE after the write was taken"});
      fw_read_expect(fw_ring_reg(ring, FwProd), 1, 0, 32'h0, 32'h3ff, {where, ": PROD"});
      fw_read_expect(fw_ring_reg(ring, FwCons), 1, 0, 32'h0, 32'h3ff, {where, ": CONS"});
      fw_read_expect(fw_ring_reg(ring, FwRingStatus), 1, 0, 32'h4, 32'h5, {where,
                     ": phase and ACTIVE"});
      fw_log2size[ring] = (old_size == 3) ? 4 : 3;
      fw_prod[ring] = 0;
      fw_prod_phase[ring] = 1;
      u_mem.fill(fw_cpl_base[ring], 16 << fw_log2size[ring], 8'h00);
    end else begin
      fw_read_expect(fw_ring_reg(ring, FwSize), 1, 0, 32'(old_size), 32'hf, {where,
                     ": SIZE after the write was refused"});
      fw_read_expect(fw_ring_reg(ring, FwProd), 1, 0, 32'(fw_prod[ring]), 32'h3ff, {where,
                     ": PROD"});
      fw_read_expect(fw_ring_reg(ring, FwCons), 1, 0, 32'(cons), 32'h3ff, {where, ": CONS"});
    end
  endtask

  task test_lock_race();
    int ring = 1;
    longint unsigned record_aw, response, access, aim, event_delay, rise;
    bit slverr;

    test_start();
    u_mem.set_fixed_latency(4);
    fw_ring_setup(ring, 3, 1);
    race_monitor_start();

    for (int halt = 0; halt < 2; halt++) begin
      string name = halt ? "halted ring" : "disabled ring";
      int seen[7];
      seen = '{default: 0};

      // Reference run, which leaves DONE or ERROR set for the calibration
      lock_race_job(ring, halt, 0, 0, record_aw, response, access, slverr);
      rise = race_irq_rises.size() != 0 ? race_irq_rises[0] : 0;
      race_calibrate(ring);
      race_irq_rises = {rise};
      event_delay = race_event_cycle(response) - response;
      aim = response + event_delay - record_aw;
      $display("NOTE lock_race %s: record B %0d cycles after its AW, CONS update %0d cycles after B",
               name, response - record_aw, event_delay);

      // SIZE write from 3 cycles before to 3 cycles after the CONS update
      for (int attempt = 0; attempt < 35; attempt++) begin
        string where;
        longint relative;
        int old_size, cons;
        int delta = attempt % 7 - 3;
        if (attempt >= 7 && seen[delta+3] != 0) continue;
        old_size = fw_log2size[ring];
        lock_race_job(ring, halt, 1, aim + 64'(delta), record_aw, response, access, slverr);
        cons = fw_prod[ring];
        relative = longint'(access) - longint'(response + event_delay);
        if (relative >= -3 && relative <= 3) seen[int'(relative)+3]++;
        where = $sformatf("lock_race %s, SIZE write %0d cycles from the CONS update", name,
                          relative);
        $display("NOTE %s: PSLVERR %0d", where, slverr);

        // The job is open, and ACTIVE high, until the edge that ends the
        // cycle after its response, so a write in that cycle is refused.
        if (relative <= 0) fw_check(slverr, {where, ": SIZE write taken while the job was open"});
        else fw_check(!slverr, {where, ": SIZE write refused after the job"});
        lock_check_ring(ring, !slverr, old_size, cons, where);
        if (halt) begin
          fw_read_expect(fw_ring_reg(ring, FwCtrl), 1, 0, 32'h0, 32'h1, {where,
                         ": ENABLE after the halt"});
          fw_read_expect(fw_ring_reg(ring, FwIrqStatus), 1, 0, 32'h2, 32'h3, {where,
                         ": ERROR after the halt"});
        end
      end
      for (int k = 0; k < 7; k++)
      fw_check(seen[k] != 0, $sformatf(
               "lock_race %s: no run placed the SIZE write %0d cycles from the CONS update", name,
               k - 3));
    end

    // The ring runs at its last size
    race_monitor_on = 0;
    u_mem.set_latency(1, 16);
    test_wait_idle(TestJobTimeout);
    fw_ring_enable(ring, 1);
    fw_post(ring, test_small_job());
    fw_run(ring, TestJobTimeout);
    fw_finish("lock_race");
  endtask

  // ABORT AGAINST A BUS ERROR AND A DISABLED RING
  // A MODMUL whose store gets SLVERR, with an optional abort aimed at `aim`
  // cycles after the doorbell. Returns the first cycle of the record's
  // AWVALID and the record's status.
  task abort_meet_job(int ring, bit abort_write, longint unsigned aim,
                      output longint unsigned doorbell, output longint unsigned aw_first,
                      output longint unsigned abort_access, output logic [7:0] status);
    rpk_model_pkg::rpk_job job = fw_job(8'(rpk_pkg::OP_MODMUL), 512);
    longint unsigned desc_addr = fw_desc_base[ring] + 64'(64 * fw_prod[ring]);
    longint unsigned record_addr = fw_cpl_base[ring] + 64'(16 * fw_prod[ring]);
    longint unsigned ar_first;
    rpk_model_pkg::byte_q_t bytes;
    rpk_model_pkg::byte_q_t n, a, b;
    bit done;

    // Fixed offsets keep the beat count, and so the commit point, the same
    fw_random_modulus(512, n);
    fw_random_below(n, 64, a);
    fw_random_below(n, 64, b);
    fw_place(job, a, b, n, 64);

    test_wait_idle(TestJobTimeout);
    race_clear_logs("abort_meet");
    job.name = "abort_meet_store_error";
    job.bus_error = 1;
    job.bus_write = 1;
    job.bus_resp = rpk_pkg::RespSlverr;
    u_mem.add_error(job.desc.addr_out + 64'(job.desc.len_out / 2),
                    job.desc.addr_out + 64'(job.desc.len_out / 2), rpk_pkg::RespSlverr, 0, 1);
    fw_post(ring, job);
    job.doorbell_cycle = cycle_now();
    abort_access = 0;
    fork
      cycles_watch(desc_addr, record_addr, ar_first, aw_first);
      begin
        race_write_now(fw_ring_reg(ring, FwProd), 32'(fw_prod[ring]), doorbell);
        if (abort_write)
          race_write_at(doorbell + aim, fw_ring_reg(ring, FwAbort), 32'h1, abort_access);
      end
    join
    fw_wait_ring(ring, TestJobTimeout, done);
    u_mem.clear_errors();
    fw_mem_read(record_addr, 16, bytes);
    status = rpk_model_pkg::record_from_bytes(bytes).status;

    // An ABORTED record carries no bus error fields
    if (abort_write && status == 8'(rpk_pkg::ST_ABORTED)) begin
      race_expect_aborted(job);
      job.bus_error = 0;
    end
    if (done) fw_check_ring(ring);
    else fw_pending[ring].delete();
  endtask

  task test_abort_meet();
    int ring = 0;
    longint unsigned doorbell, aw_first, abort_access, commit;
    logic [7:0] status;
    int outcomes[2] = '{0, 0};
    int offsets[$] = '{-60, -40, -30, -24, -20, -16, -12, -10, -8, -7, -6, -5, -4, -3, -2, -1, 0,
                       1, 2, 3};
    rpk_model_pkg::rpk_job job, next;
    logic [31:0] value;
    bit done;

    test_start();
    u_mem.set_fixed_latency(4);
    fw_ring_setup(ring, 4, 1);
    race_monitor_start();

    // Reference run: the record AWVALID of an unaborted job
    abort_meet_job(ring, 0, 0, doorbell, aw_first, abort_access, status);
    commit = aw_first - doorbell;
    fw_check(status == 8'(rpk_pkg::ST_BUS_ERROR), $sformatf(
             "abort_meet reference: status %s, expected BUS_ERROR", rpk_model_pkg::status_name(
             status)));
    $display("NOTE abort_meet: record AWVALID %0d cycles after the doorbell", commit);

    // The abort swept across the error's drain and the commit point
    foreach (offsets[i]) begin
      longint relative;
      string where;
      abort_meet_job(ring, 1, commit + 64'(offsets[i]), doorbell, aw_first, abort_access, status);
      relative = longint'(abort_access) - longint'(doorbell + commit);
      where = $sformatf("abort_meet: abort %0d cycles from the commit point", relative);
      $display("NOTE %s: %s, record AWVALID %0d cycles after the doorbell", where,
               rpk_model_pkg::status_name(status), aw_first - doorbell);
      fw_check(relative == offsets[i], {where, ": abort not placed where aimed"});
      if (relative <= -2)
        fw_check(status == 8'(rpk_pkg::ST_ABORTED), {where, ": record is not ABORTED"});
      else if (relative >= 0)
        fw_check(status == 8'(rpk_pkg::ST_BUS_ERROR) && aw_first == doorbell + commit, {
                 where, ": record is not the job's own BUS_ERROR at the commit point"});
      else
        fw_check(status inside {8'(rpk_pkg::ST_ABORTED), 8'(rpk_pkg::ST_BUS_ERROR)}, {
                 where, ": record is neither ABORTED nor BUS_ERROR"});
      if (status == 8'(rpk_pkg::ST_ABORTED)) outcomes[0]++;
      if (status == 8'(rpk_pkg::ST_BUS_ERROR)) outcomes[1]++;
      fw_read_expect(fw_ring_reg(ring, FwCtrl), 1, 0, 32'h0, 32'h1, {where, ": ENABLE"});
      fw_ring_enable(ring, 1);
    end
    fw_check(outcomes[0] > 0 && outcomes[1] > 0, $sformatf(
             "abort_meet: %0d ABORTED and %0d BUS_ERROR records, the sweep must see both",
             outcomes[0], outcomes[1]));

    // Abort of a ring that was disabled during its job
    test_wait_idle(TestJobTimeout);
    race_clear_logs("abort_meet");
    job = test_random_job(8'(rpk_pkg::OP_MODEXP_PUB), 1024, 64, 1);
    job.name = "abort_meet_disabled";
    fw_post(ring, job);
    race_expect_aborted(job);
    next = test_small_job();
    fw_post(ring, next);
    fw_doorbell(ring);
    while (u_mem.ar_log.size() < 3 && cycle_now() - job.doorbell_cycle < TestSweepTimeout)
      wait_cycles(1);
    fw_ring_enable(ring, 0);
    fw_read_expect(fw_ring_reg(ring, FwRingStatus), 1, 0, 32'h1, 32'h1,
                   "abort_meet: ACTIVE after the disable");
    fw_write(fw_ring_reg(ring, FwAbort), 32'h1);
    race_wait_inactive(ring);
    wait_cycles(200);
    fw_read_expect(fw_ring_reg(ring, FwCons), 1, 0, 32'(next.index), 32'h3ff,
                   "abort_meet: CONS after the abort of the disabled ring");
    fw_read_expect(fw_ring_reg(ring, FwCtrl), 1, 0, 32'h0, 32'h1,
                   "abort_meet: ENABLE after the abort of the disabled ring");
    fw_check(fw_reads_in(fw_desc_base[ring] + 64'(64 * next.index), 64) == 0,
             "abort_meet: the next descriptor was fetched while disabled");
    fw_check_job(fw_pending[ring].pop_front(), cycle_now() - job.doorbell_cycle);
    fw_ring_enable(ring, 1);
    fw_wait_ring(ring, TestJobTimeout, done);
    if (done) fw_check_ring(ring);
    race_once(ring, next.index, "abort_meet after the re-enable");

    race_monitor_on = 0;
    u_mem.set_latency(1, 16);
    fw_finish("abort_meet");
  endtask

  // ENABLE CLEARED AGAINST THE NEXT FETCH
  // The ring's next job is either fetched and runs to completion with its
  // own record, or waits unfetched until ENABLE is set again. Returns 1
  // when the job was fetched before the re-enable.
  task enable_race_settle(int ring, rpk_model_pkg::rpk_job job, string where, output bit fetched);
    longint unsigned desc_addr = fw_desc_base[ring] + 64'(64 * job.index);
    logic [31:0] value;
    bit done;

    race_wait_inactive(ring);
    wait_cycles(200);
    fetched = fw_reads_in(desc_addr, 64) != 0;
    fw_read(fw_ring_reg(ring, FwCons), value);
    fw_read_expect(fw_ring_reg(ring, FwCtrl), 1, 0, 32'h0, 32'h1, {where, ": ENABLE"});
    if (fetched)
      fw_check(int'(value[9:0]) == (job.index + 1) % fw_ring_entries(ring), $sformatf(
               "%s: job fetched but CONS %0d, expected %0d", where, value[9:0], job.index + 1));
    else
      fw_check(int'(value[9:0]) == job.index, $sformatf(
               "%s: job not fetched but CONS %0d, expected %0d", where, value[9:0], job.index));
    fw_ring_enable(ring, 1);
    fw_wait_ring(ring, TestJobTimeout, done);
    test_wait_idle(TestJobTimeout);
    race_once(ring, job.index, where);
    if (done) fw_check_ring(ring);
    else fw_pending[ring].delete();
  endtask

  task test_enable_race();
    int ring = 2;
    longint unsigned doorbell, record_aw, response, access, aim;
    rpk_model_pkg::rpk_job first, second;
    int outcomes[2] = '{0, 0};
    int seen[12];
    bit fetched, done;

    test_start();
    u_mem.set_fixed_latency(4);
    fw_ring_setup(ring, 3, 0);
    race_monitor_start();

    // Reference run: the CONS update of a job, found from irq
    race_clear_logs("enable_race");
    first = test_small_job();
    fw_post(ring, first);
    first.doorbell_cycle = cycle_now();
    race_write_now(fw_ring_reg(ring, FwProd), 32'(fw_prod[ring]), doorbell);
    race_wait_aw(fw_cpl_base[ring] + 64'(16 * first.index), record_aw);
    fw_wait_ring(ring, TestJobTimeout, done);
    response = race_record_b(ring, first.index);
    wait_cycles(8);
    begin
      longint unsigned rise;
      rise = race_irq_rises.size() != 0 ? race_irq_rises[0] : 0;
      race_calibrate(ring);
      race_irq_rises = {rise};
    end
    aim = race_event_cycle(response) - record_aw;
    if (done) fw_check_ring(ring);

    // A CTRL write clearing ENABLE from 3 cycles before to 8 cycles after
    // the CONS update of the first of two jobs. Up to that update the ring
    // is still busy with the first job, so the second must not be fetched.
    seen = '{default: 0};
    for (int attempt = 0; attempt < 48; attempt++) begin
      string where;
      longint relative;
      int delta = attempt % 12 - 3;
      if (attempt >= 12 && seen[delta+3] != 0) continue;
      test_wait_idle(TestJobTimeout);
      fw_write(fw_ring_reg(ring, FwIrqStatus), 32'h3, 0);
      race_clear_logs("enable_race");
      first  = test_small_job();
      second = test_small_job();
      fw_post(ring, first);
      fw_post(ring, second);
      first.doorbell_cycle  = cycle_now();
      second.doorbell_cycle = first.doorbell_cycle;
      race_write_now(fw_ring_reg(ring, FwProd), 32'(fw_prod[ring]), doorbell);
      race_wait_aw(fw_cpl_base[ring] + 64'(16 * first.index), record_aw);
      race_write_at(record_aw + aim + 64'(delta), fw_ring_reg(ring, FwCtrl), 32'h0, access);
      race_wait_inactive(ring);
      wait_cycles(8);
      response = race_record_b(ring, first.index);
      relative = longint'(access) - longint'(race_event_cycle(response));
      if (relative >= -3 && relative <= 8) seen[int'(relative)+3]++;
      where = $sformatf("enable_race: ENABLE cleared %0d cycles from the CONS update", relative);
      fw_check_job(fw_pending[ring].pop_front(), cycle_now() - first.doorbell_cycle);
      enable_race_settle(ring, second, where, fetched);
      $display("NOTE %s: next job fetched %0d", where, fetched);
      if (relative <= 0) fw_check(!fetched, {where, ": next job fetched from a disabled ring"});
      outcomes[fetched]++;
    end
    for (int k = 0; k < 12; k++)
    fw_check(seen[k] != 0, $sformatf(
             "enable_race: no run placed the ENABLE write %0d cycles from the CONS update", k - 3));

    // A CTRL write clearing ENABLE 0 to 6 cycles after a doorbell on an idle ring
    for (int gap = 0; gap <= 6; gap++) begin
      string where = $sformatf("enable_race: ENABLE cleared %0d cycles after the doorbell", gap);
      test_wait_idle(TestJobTimeout);
      race_clear_logs("enable_race");
      first = test_small_job();
      fw_post(ring, first);
      @(posedge clk);
      #(DriveSkew / 2);
      first.doorbell_cycle = cycle_now();
      race_write_now(fw_ring_reg(ring, FwProd), 32'(fw_prod[ring]), doorbell);
      if (gap > 0) wait_cycles(gap);
      race_write_now(fw_ring_reg(ring, FwCtrl), 32'h0, access);
      enable_race_settle(ring, first, where, fetched);
      $display("NOTE %s (access phase %0d cycles after the doorbell's): job fetched %0d", where,
               access - doorbell, fetched);
      outcomes[fetched]++;
    end
    $display("NOTE enable_race: %0d jobs waited and %0d were fetched", outcomes[0], outcomes[1]);

    race_monitor_on = 0;
    u_mem.set_latency(1, 16);
    fw_finish("enable_race");
  endtask

  // ABORT IN THE FETCH REQUEST AFTER A JOB OF THE OTHER SECURITY
  typedef enum int {
    FetchWaited,   // ENABLE cleared and nothing fetched
    FetchUnread,   // ABORTED record without a descriptor read
    FetchRead,     // ABORTED record after the descriptor read
    FetchOutcomes
  } fetch_outcome_e;

  function void fetch_check_prot(int ring, longint unsigned addr, bit on_write, string where);
    int expected = fw_secure[ring] ? 0 : 2;
    if (on_write) begin
      foreach (u_mem.aw_log[i])
      if (u_mem.aw_log[i].addr == addr)
        fw_check(u_mem.aw_log[i].prot == expected, $sformatf(
                 "%s: record AW of ring %0d with AWPROT %0d, expected %0d",
                 where,
                 ring,
                 u_mem.aw_log[i].prot,
                 expected
                 ));
    end else begin
      foreach (u_mem.ar_log[i])
      if (u_mem.ar_log[i].addr == addr)
        fw_check(u_mem.ar_log[i].prot == expected, $sformatf(
                 "%s: descriptor AR of ring %0d with ARPROT %0d, expected %0d",
                 where,
                 ring,
                 u_mem.ar_log[i].prot,
                 expected
                 ));
    end
  endfunction

  // Ring `first` runs a job while ring `second`, of the other security, has
  // two jobs waiting. With abort_write, an ABORT of `second` has its access
  // phase `aim` cycles after the AW of the first job's record. Returns that
  // AW, the record's B handshake, the abort's access phase and the outcome.
  task fetch_abort_job(int first, int second, bit abort_write, longint unsigned aim,
                       output longint unsigned record_aw, output longint unsigned response,
                       output longint unsigned access, output fetch_outcome_e outcome);
    rpk_model_pkg::rpk_job job, target, next;
    longint unsigned first_desc, target_desc, target_record, doorbell, fetch;
    longint relative;
    int reads, writes;
    logic [31:0] summary;
    bit done;
    string where;

    test_wait_idle(TestJobTimeout);
    race_clear_logs("abort_fetch_security");
    job = test_small_job(256);
    fw_post(first, job);
    target = test_random_job(8'(rpk_pkg::OP_MODMUL), 512, 0, 1);
    target.name = "abort_fetch_target";
    fw_post(second, target);
    next = test_small_job();
    fw_post(second, next);
    first_desc = fw_desc_base[first] + 64'(64 * job.index);
    target_desc = fw_desc_base[second] + 64'(64 * target.index);
    target_record = fw_cpl_base[second] + 64'(16 * target.index);

    // The second doorbell once the first job is fetched, so the first ring goes first
    fw_doorbell(first);
    while (fw_reads_in(first_desc, 64) == 0 && cycle_now() - job.doorbell_cycle < TestSweepTimeout)
      wait_cycles(1);
    fw_doorbell(second);
    doorbell = race_last_write(fw_ring_reg(second, FwProd));
    race_wait_aw(fw_cpl_base[first] + 64'(16 * job.index), record_aw);
    fw_check(doorbell < record_aw, $sformatf(
             "abort_fetch_security: doorbell of ring %0d at cycle %0d, not before the record AW of ring %0d at %0d",
             second, doorbell, first, record_aw));
    access = 0;
    if (abort_write) race_write_at(record_aw + aim, fw_ring_reg(second, FwAbort), 32'h1, access);

    // The first job
    fw_wait_ring(first, TestJobTimeout, done);
    if (done) fw_check_ring(first);
    else fw_pending[first].delete();
    response = race_record_b(first, job.index);
    fetch_check_prot(first, fw_cpl_base[first] + 64'(16 * job.index), 1, "abort_fetch_security");

    // Reference run: both jobs of the second ring complete
    if (!abort_write) begin
      fw_wait_ring(second, TestJobTimeout, done);
      if (done) fw_check_ring(second);
      else fw_pending[second].delete();
      fetch = stress_last_cycle(0, target_desc, reads);
      $display("NOTE abort_fetch_security: ring %0d after ring %0d, record B %0d cycles after its AW, descriptor AR of ring %0d %0d cycles after that B",
               second, first, response - record_aw, second, fetch - response);
      race_once(second, target.index, "abort_fetch_security reference");
      race_once(second, next.index, "abort_fetch_security reference");
      outcome = FetchRead;
      fw_write(fw_ring_reg(first, FwIrqStatus), 32'h3);
      fw_write(fw_ring_reg(second, FwIrqStatus), 32'h3);
      return;
    end

    // The second ring settles: its record, if any, follows the sweep
    wait_cycles(16);
    test_wait_idle(TestJobTimeout);
    wait_cycles(200);
    relative = longint'(access) - longint'(response);
    where = $sformatf("abort_fetch_security: ABORT of ring %0d %0d cycles after the record B of ring %0d",
                      second, relative, first);
    fetch = stress_last_cycle(0, target_desc, reads);
    void'(stress_last_cycle(1, target_record, writes));
    if (reads == 0 && writes == 0) outcome = FetchWaited;
    else if (reads == 0 && writes == 1) outcome = FetchUnread;
    else if (reads == 1 && writes == 1) outcome = FetchRead;
    else begin
      fw_fail($sformatf("%s: descriptor read %0d times with %0d record writes", where, reads,
                        writes));
      outcome = FetchRead;
    end
    $display("NOTE %s: %s", where, outcome.name());

    // Up to the CONS update the first job is open, so the second ring has
    // no running job and the abort only clears ENABLE
    if (relative <= 1)
      fw_check(outcome == FetchWaited, {where, ": a job started while the first was still open"});
    if (reads != 0 && fetch <= access)
      fw_check(outcome != FetchWaited, {where, ": descriptor read before the abort but no record"});
    fetch_check_prot(second, target_desc, 0, where);
    fetch_check_prot(second, target_record, 1, where);
    fw_check(fw_reads_in(fw_desc_base[second] + 64'(64 * next.index), 64) == 0,
             {where, ": the next descriptor was fetched"});

    // Registers and interrupts of both rings
    fw_read_expect(fw_ring_reg(second, FwCtrl), 1, 0, 32'h0, 32'h1, {where, ": ENABLE"});
    fw_read_expect(fw_ring_reg(second, FwRingStatus), 1, 0, 32'h0, 32'h1, {where, ": ACTIVE"});
    fw_read_expect(fw_ring_reg(second, FwCons), 1, 0,
                   32'(outcome == FetchWaited ? target.index : next.index), 32'h3ff, {
                   where, ": CONS"});
    fw_read_expect(fw_ring_reg(first, FwIrqStatus), 1, 0, 32'h1, 32'h3, {
                   where, ": IRQ_STATUS of the first ring"});
    fw_read_expect(fw_ring_reg(second, FwIrqStatus), 1, 0,
                   32'(outcome == FetchWaited ? 0 : 1), 32'h3, {
                   where, ": IRQ_STATUS of the aborted ring"});
    summary = 32'(1 << first);
    if (outcome != FetchWaited) summary |= 32'(1 << second);
    fw_read_expect(FwRegIrqSummary, 1, 0, summary, 32'hf, {where, ": IRQ_SUMMARY"});
    fw_check(irq_w, {where, ": irq low with DONE set and enabled"});
    fw_write(fw_ring_reg(first, FwIrqStatus), 32'h3);
    fw_write(fw_ring_reg(second, FwIrqStatus), 32'h3);
    wait_cycles(2);
    fw_check(!irq_w, {where, ": irq high after the W1C of every status bit"});

    // The aborted record now, the waiting jobs once the ring runs again
    if (outcome != FetchWaited) begin
      race_expect_aborted(target);
      fw_check_job(fw_pending[second].pop_front(), cycle_now() - target.doorbell_cycle);
    end
    fw_ring_enable(second, 1);
    fw_wait_ring(second, TestJobTimeout, done);
    if (done) fw_check_ring(second);
    else fw_pending[second].delete();
    if (outcome == FetchWaited) race_once(second, target.index, where);
    race_once(second, next.index, where);
    fw_write(fw_ring_reg(first, FwIrqStatus), 32'h3);
    fw_write(fw_ring_reg(second, FwIrqStatus), 32'h3);
  endtask

  task test_abort_fetch_security();
    longint unsigned record_aw, response, access, gap;
    fetch_outcome_e outcome;
    int pairs[2][2] = '{'{0, 1}, '{1, 0}};

    test_start();
    u_mem.set_fixed_latency(4);
    fw_ring_setup(0, 4, 1);
    fw_ring_setup(1, 4, 0);
    race_monitor_start();

    foreach (pairs[p]) begin
      int first = pairs[p][0];
      int second = pairs[p][1];
      string security = fw_secure[second] ? "secure" : "non-secure";
      int counts[FetchOutcomes] = '{default: 0};
      int seen[9] = '{default: 0};

      // Reference run: the record B of the first job, counted from its AW
      fetch_abort_job(first, second, 0, 0, record_aw, response, access, outcome);
      gap = response - record_aw;

      // ABORT from the record B to 8 cycles after it, one job per offset
      for (int attempt = 0; attempt < 27; attempt++) begin
        int offset = attempt % 9;
        longint relative;
        if (attempt >= 9 && seen[offset] != 0) continue;
        fetch_abort_job(first, second, 1, gap + 64'(offset), record_aw, response, access, outcome);
        relative = longint'(access) - longint'(response);
        if (relative >= 0 && relative <= 8) seen[int'(relative)]++;
        counts[outcome]++;
      end
      for (int k = 0; k < 9; k++)
      fw_check(seen[k] != 0, $sformatf(
               "abort_fetch_security: no run of ring %0d after ring %0d placed the ABORT %0d cycles after the record B",
               second, first, k));
      $display("NOTE abort_fetch_security: ring %0d (%s) after ring %0d: %0d waited, %0d ABORTED unread, %0d ABORTED after the descriptor read",
               second, security, first, counts[FetchWaited],
               counts[FetchUnread], counts[FetchRead]);
      fw_check(counts[FetchUnread] != 0, $sformatf(
               "abort_fetch_security: no ABORT of ring %0d after ring %0d landed before its descriptor read",
               second, first));
    end

    // Later jobs on both rings
    test_wait_idle(TestJobTimeout);
    for (int ring = 0; ring < 2; ring++)
      fw_post(ring, test_random_job(8'(rpk_pkg::OP_MODEXP_PUB), 256, 64, 1));
    fw_doorbell(0);
    fw_doorbell(1);
    for (int ring = 0; ring < 2; ring++) begin
      bit done;
      fw_wait_ring(ring, TestJobTimeout, done);
      if (done) fw_check_ring(ring);
      else fw_pending[ring].delete();
    end

    race_monitor_on = 0;
    u_mem.set_latency(1, 16);
    fw_finish("abort_fetch_security");
  endtask

endclass

// DISPATCH
// Helpers and tests are class methods because Verilator inlines module
// tasks into their caller, and the inlined tests made one coroutine too
// large to compile in reasonable time.
task automatic run_test(input string name);
  rpk_tests tests = new();
  case (name)
    "doc_example": tests.test_doc_example();
    "modmul": tests.test_sized(8'(rpk_pkg::OP_MODMUL), "modmul");
    "modexp_pub": tests.test_sized(8'(rpk_pkg::OP_MODEXP_PUB), "modexp_pub");
    "modinv": tests.test_sized(8'(rpk_pkg::OP_MODINV), "modinv");
    "corner": tests.test_corner();
    "dma": tests.test_dma();
    "abort": tests.test_abort();
    "rings": tests.test_rings();
    "reset": tests.test_reset();
    "naf_density": tests.test_naf_density(500);
    "naf_density_part": tests.test_naf_density(125);
    "stress": tests.test_stress(200);
    "secret_bus_error": tests.test_secret_bus_error();
    "irq_race": tests.test_irq_race();
    "doorbell_race": tests.test_doorbell_race();
    "reg_fields": tests.test_reg_fields();
    "record_cycles": tests.test_record_cycles();
    "halt_race": tests.test_halt_race();
    "lock_race": tests.test_lock_race();
    "abort_meet": tests.test_abort_meet();
    "enable_race": tests.test_enable_race();
    "abort_fetch_security": tests.test_abort_fetch_security();
    default: begin
      bit found;
      run_test_keys(name, found);
      if (!found) run_test_secret(name, found);
      if (!found) run_test_secret_stress(name, found);
      if (!found) run_test_power(name, found);
      if (!found) run_test_cover(name, found);
      if (!found) run_test_errors(name, found);
      if (!found) tb_error({"unknown test ", name});
    end
  endcase
endtask
