// SHARED TEST STEPS
localparam longint unsigned TestJobTimeout = 4_000_000;
localparam longint unsigned TestSweepTimeout = 5_000;

class rpk_tests extends rpk_fw;

  rpk_model_pkg::rpk_job test_rejects[$];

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
    if (opcode == 8'(rpk_pkg::OP_MODEXP_PUB)) begin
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
    rpk_model_pkg::rpk_job job = fw_job(
        opcode, 128, (opcode == 8'(rpk_pkg::OP_MODEXP_PUB)) ? 17 : 0
    );
    job.desc.len_a = 16;
    job.desc.len_b = (opcode == 8'(rpk_pkg::OP_MODEXP_PUB)) ? 3 : 16;
    job.desc.len_n = 16;
    job.desc.len_out = 16;
    job.desc.addr_a = 64'h00_3000_0000;
    job.desc.addr_b = 64'h00_3000_0100;
    job.desc.addr_n = 64'h00_3000_0200;
    job.desc.addr_out = 64'h00_3000_0300;
    return job;
  endfunction

  // Adds a reject candidate to test_rejects and returns it for changes
  function rpk_model_pkg::rpk_job test_reject(string name, logic [7:0] opcode);
    rpk_model_pkg::rpk_job job = test_reject_base(opcode);
    job.name = name;
    test_rejects.push_back(job);
    return job;
  endfunction

  // Descriptors that decode must reject, for a secure (1) or non-secure ring
  function void test_reject_jobs(bit secure, output rpk_model_pkg::rpk_job jobs[$]);
    rpk_model_pkg::rpk_job j;
    logic [7:0] mm = 8'(rpk_pkg::OP_MODMUL);
    logic [7:0] pub = 8'(rpk_pkg::OP_MODEXP_PUB);
    logic [7:0] inv = 8'(rpk_pkg::OP_MODINV);
    test_rejects = {};

    // opcode and flags
    void'(test_reject("opcode_00", 8'h00));
    void'(test_reject("opcode_08", 8'h08));
    j = test_reject("opcode_ff_flags", 8'hff);
    j.desc.flags = 8'hc0;
    j = test_reject("flags_6", mm);
    j.desc.flags = 8'h40;
    j = test_reject("flags_7_bits_0", pub);
    j.desc.flags = 8'h80;
    j.desc.bits = 0;

    // privileged and missing opcodes
    void'(test_reject("key_load", 8'(rpk_pkg::OP_KEY_LOAD)));
    void'(test_reject("zeroize", 8'(rpk_pkg::OP_ZEROIZE)));
    j = test_reject("zeroize_all", 8'(rpk_pkg::OP_ZEROIZE));
    j.desc.flags = 8'h08;
    j = test_reject("rsa_crt", 8'(rpk_pkg::OP_RSA_CRT_PRIV));
    j.desc.slot = 3;
    j.desc.flags = 8'h03;
    j = test_reject("modexp_sec_slot", 8'(rpk_pkg::OP_MODEXP_SEC));
    j.desc.flags = 8'h04;
    j.desc.slot = 7;
    void'(test_reject("modexp_sec", 8'(rpk_pkg::OP_MODEXP_SEC)));
    j = test_reject("key_load_bits_0", 8'(rpk_pkg::OP_KEY_LOAD));
    j.desc.bits = 0;

    // sizes
    j = test_reject("bits_0", mm);
    j.desc.bits = 0;
    j = test_reject("bits_1", mm);
    j.desc.bits = 1;
    j = test_reject("bits_4097", mm);
    j.desc.bits = 4097;
    j = test_reject("bits_8191", mm);
    j.desc.bits = 8191;
    j = test_reject("ebits_0", pub);
    j.desc.ebits = 0;
    j = test_reject("ebits_4097", pub);
    j.desc.ebits = 4097;
    j = test_reject("exp_len_over_ebits", pub);
    j.desc.len_b = 9;
    j = test_reject("len_a_17", mm);
    j.desc.len_a = 17;
    j = test_reject("len_b_17", mm);
    j.desc.len_b = 17;
    j = test_reject("inv_len_a", inv);
    j.desc.len_a = 16'hffff;
    j = test_reject("len_n_0", mm);
    j.desc.len_n = 0;
    j = test_reject("len_n_17", mm);
    j.desc.len_n = 17;
    j = test_reject("len_out_15", mm);
    j.desc.len_out = 15;
    j = test_reject("len_out_17", mm);
    j.desc.len_out = 17;
    j = test_reject("len_out_under_bits", mm);
    j.desc.bits = 100;
    j.desc.len_out = 12;

    // addresses
    j = test_reject("addr_a_bit40", mm);
    j.desc.addr_a = 64'h0000_0100_0000_0000;
    j = test_reject("addr_b_bit63", mm);
    j.desc.addr_b = 64'h8000_0000_0000_0000;
    j = test_reject("addr_b_last_byte", pub);
    j.desc.addr_b = 64'h0000_00ff_ffff_fffe;
    j = test_reject("addr_n_last_byte", mm);
    j.desc.addr_n = 64'h0000_00ff_ffff_fff8;
    j = test_reject("addr_out_bit50", inv);
    j.desc.addr_out = 64'h0004_0000_0000_0000;
    j = test_reject("addr_out_last_byte", mm);
    j.desc.addr_out = 64'h0000_00ff_ffff_fff1;

    // size is checked before address
    j = test_reject("size_before_address", mm);
    j.desc.len_out = 8;
    j.desc.addr_a = 64'hffff_ffff_ffff_0000;

    foreach (test_rejects[i]) test_rejects[i].secure = secure;
    jobs = test_rejects;
  endfunction

  // Descriptors that look odd but must run: unused fields and the top of the
  // address space
  function void test_accept_jobs(output rpk_model_pkg::rpk_job jobs[$]);
    rpk_model_pkg::rpk_job j;
    rpk_model_pkg::byte_q_t n, a, b;
    jobs = {};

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

    // Decode rejects read only their descriptor and write only their record
    for (int secure = 1; secure >= 0; secure--) begin
      int ring = secure ? 2 : 3;
      fw_ring_setup(ring, 6, secure[0]);
      test_wait_idle(TestJobTimeout);
      fw_clear_logs("corner");
      test_reject_jobs(secure[0], rejects);
      count = rejects.size();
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
    fw_read_expect(12'h010, 1, 1, 0, '1, "unmapped global offset");
    fw_read_expect(12'h0fc, 1, 1, 0, '1, "unmapped global offset");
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

    // Reset with reads in flight, memory port reset too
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
    default: tb_error({"unknown test ", name});
  endcase
endtask
