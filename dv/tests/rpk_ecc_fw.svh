// CURVES, FLAGS AND LIMITS
localparam int EccP256 = 0;
localparam int EccP384 = 1;
localparam int EccEd25519 = 2;
localparam int EccCurves = 3;

localparam logic [7:0] EccBlind = 8'h01;
localparam logic [7:0] EccVerify = 8'h02;
localparam logic [7:0] EccBase = 8'h04;

localparam logic [31:0] EccId = 32'h5250_4b45;
localparam logic [31:0] EccCaps = {11'b0, 13'd384, 4'd0, 4'd4};

localparam longint unsigned EccJobTimeout = 2_000_000;
localparam longint unsigned EccClearTimeout = 5_000;
localparam int EccRingLog2 = 4;
localparam int EccPollCycles = 256;

class rpk_ecc_job extends rpk_model_pkg::rpk_job;
  int curve;
  int trng_expected;  // -1 when the test cannot know it
  bit checked;
  rpk_pkg::record_t record;
  longint unsigned doorbell_write;  // access phase of the PROD write
  longint unsigned record_aw;  // AW handshake of the record

  function new();
    super.new();
    curve = EccP256;
    trng_expected = -1;
    checked = 0;
    record = '0;
    doorbell_write = 0;
    record_aw = 0;
  endfunction
endclass

class rpk_ecc_fw extends rpk_fw;

  int ecc_trng_before[rpk_pkg::NumRings];  // TRNG words taken before the ring's last doorbell
  rpk_ecc_job ecc_last[rpk_pkg::NumRings];

  // CURVE FACTS
  function int ecc_bytes(int curve);
    return (curve == EccP384) ? 48 : 32;
  endfunction

  function int ecc_words(int curve);
    return ecc_bytes(curve) / 8;
  endfunction

  function string ecc_curve_name(int curve);
    case (curve)
      EccP256: return "P-256";
      EccP384: return "P-384";
      EccEd25519: return "Ed25519";
      default: return $sformatf("curve%0d", curve);
    endcase
  endfunction

  function string ecc_opcode_name(logic [7:0] opcode);
    case (opcode)
      8'(rpk_pkg::OP_EC_MUL): return "EC_MUL";
      8'(rpk_pkg::OP_EC_ADD): return "EC_ADD";
      8'(rpk_pkg::OP_EC_CHECK): return "EC_CHECK";
      default: return $sformatf("OP_%02x", opcode);
    endcase
  endfunction

  function string ecc_flags_name(logic [7:0] flags);
    string text = "";
    if (flags[0]) text = {text, "|BLIND"};
    if (flags[1]) text = {text, "|VERIFY"};
    if (flags[2]) text = {text, "|BASE"};
    if (flags[7:3] != 0) text = {text, $sformatf("|0x%02h", flags & 8'hf8)};
    return (text == "") ? "-" : text.substr(1, text.len() - 1);
  endfunction

  // JOB BUILDING
  function rpk_ecc_job ecc_job(logic [7:0] opcode, int curve, logic [7:0] flags = 8'h00,
                               string name = "");
    rpk_ecc_job job = new();
    job.name = name;
    job.curve = curve;
    job.desc.opcode = opcode;
    job.desc.flags = flags;
    job.desc.slot = 3'(curve);
    return job;
  endfunction

  // Operands at byte offsets past a 256-byte boundary. An empty operand keeps
  // length 0 and an address of its own.
  function void ecc_place(rpk_ecc_job job, rpk_model_pkg::byte_q_t k, rpk_model_pkg::byte_q_t p,
                          rpk_model_pkg::byte_q_t q, int offset_k = 0, int offset_p = 0,
                          int offset_q = 0, int offset_out = 0);
    int len_out = 2 * ecc_bytes(job.curve);
    job.desc.len_a = 16'(k.size());
    job.desc.len_b = 16'(p.size());
    job.desc.len_n = 16'(q.size());
    job.desc.len_out = 16'(len_out);
    job.desc.addr_a = fw_alloc(k.size(), offset_k);
    job.desc.addr_b = fw_alloc(p.size(), offset_p);
    job.desc.addr_n = fw_alloc(q.size(), offset_q);
    job.desc.addr_out = fw_alloc(len_out, offset_out);
    fw_mem_write(job.desc.addr_a, k);
    fw_mem_write(job.desc.addr_b, p);
    fw_mem_write(job.desc.addr_n, q);
  endfunction

  function rpk_ecc_job ecc_mul(int curve, logic [7:0] flags, rpk_model_pkg::byte_q_t k,
                               rpk_model_pkg::byte_q_t p, string name = "", int offset = 0);
    rpk_model_pkg::byte_q_t none = {};
    rpk_ecc_job job = ecc_job(8'(rpk_pkg::OP_EC_MUL), curve, flags, name);
    ecc_place(job, k, flags[2] ? none : p, none, offset, offset, offset, offset);
    return job;
  endfunction

  function rpk_ecc_job ecc_add(int curve, rpk_model_pkg::byte_q_t p, rpk_model_pkg::byte_q_t q,
                               string name = "", int offset = 0);
    rpk_model_pkg::byte_q_t none = {};
    rpk_ecc_job job = ecc_job(8'(rpk_pkg::OP_EC_ADD), curve, 8'h00, name);
    ecc_place(job, none, p, q, offset, offset, offset, offset);
    return job;
  endfunction

  function rpk_ecc_job ecc_check(int curve, rpk_model_pkg::byte_q_t p, string name = "",
                                 int offset = 0);
    rpk_model_pkg::byte_q_t none = {};
    rpk_ecc_job job = ecc_job(8'(rpk_pkg::OP_EC_CHECK), curve, 8'h00, name);
    ecc_place(job, none, p, none, offset, offset, offset, offset);
    return job;
  endfunction

  // OPERANDS
  function void ecc_random_scalar(int curve, output rpk_model_pkg::byte_q_t k);
    k = {};
    for (int i = 0; i < ecc_bytes(curve); i++) k.push_back(8'($urandom));
  endfunction

  function void ecc_scalar_small(int curve, int value, output rpk_model_pkg::byte_q_t k);
    k = {};
    for (int i = 0; i < ecc_bytes(curve); i++)
    k.push_back((i >= ecc_bytes(curve) - 4) ? 8'(value >> (8 * (ecc_bytes(curve
                ) - 1 - i))) : 8'h00);
  endfunction

  function void ecc_random_point(int curve, output rpk_model_pkg::byte_q_t p);
    rpk_ecc_model_pkg::ecc_random_point(curve, $urandom, p);
  endfunction

  function void ecc_generator(int curve, output rpk_model_pkg::byte_q_t g);
    rpk_ecc_model_pkg::ecc_generator(curve, g);
  endfunction

  function void ecc_neg(int curve, rpk_model_pkg::byte_q_t p, output rpk_model_pkg::byte_q_t q);
    rpk_ecc_model_pkg::ecc_point_neg(curve, p, q);
  endfunction

  // POSTING
  function void ecc_predict(rpk_ecc_job job);
    rpk_model_pkg::byte_q_t empty = {};
    logic [7:0] decoded = rpk_ecc_model_pkg::ecc_decode(job.desc);
    job.a = empty;
    job.b = empty;
    job.n = empty;
    if (decoded == 8'(rpk_pkg::ST_OK)) begin
      fw_mem_read(job.desc.addr_a, int'(job.desc.len_a), job.a);
      fw_mem_read(job.desc.addr_b, int'(job.desc.len_b), job.b);
      fw_mem_read(job.desc.addr_n, int'(job.desc.len_n), job.n);
    end
    job.predicted = rpk_ecc_model_pkg::ecc_predict(job.desc, job.a, job.b, job.n);
    job.trng_expected = job.predicted.trng_words;
  endfunction

  // Writes the descriptor at the ring's next index, predicts the outcome and
  // gives the scalar to the scalar scoreboard
  function void ecc_post(int ring, rpk_ecc_job job);
    rpk_model_pkg::byte_q_t bytes;

    job.ring   = ring;
    job.secure = fw_secure[ring];
    job.index  = fw_prod[ring];
    job.phase  = fw_prod_phase[ring];
    ecc_predict(job);

    job.desc.to_bytes(bytes);
    fw_mem_write(fw_desc_base[ring] + 64'(64 * job.index), bytes);
    fw_allow_write(fw_cpl_base[ring] + 64'(16 * job.index), 16);

    u_mem.fill(job.desc.addr_out, int'(job.desc.len_out), FwOutFill);
    if (job.desc.opcode != 8'(rpk_pkg::OP_EC_CHECK) &&
        (job.predicted.status == 8'(rpk_pkg::ST_OK) && (!job.bus_error || job.bus_write) ||
         job.may_abort))
      fw_allow_write(job.desc.addr_out, 64'(job.desc.len_out));

    if (job.desc.opcode == 8'(rpk_pkg::OP_EC_MUL) && job.a.size() != 0)
      u_scalar.add_scalar(
          job.a, job.desc.flags[rpk_pkg::FlagBlind] ? rpk_ecc_model_pkg::ecc_blind_order_hex(
          job.curve) : "", job.name);

    fw_pending[ring].push_back(job);
    fw_prod[ring] = (fw_prod[ring] + 1) % fw_ring_entries(ring);
    if (fw_prod[ring] == 0) fw_prod_phase[ring] = !fw_prod_phase[ring];
  endfunction

  task ecc_doorbell(int ring);
    longint unsigned access;
    ecc_trng_before[ring] = u_trng.words_taken.size();
    fw_doorbell(ring);
    access = apb_last_write[fw_ring_reg(ring, FwProd)];
    foreach (fw_pending[ring][i]) begin
      rpk_ecc_job job;
      if ($cast(job, fw_pending[ring][i]) && job.doorbell_write == 0) job.doorbell_write = access;
    end
  endtask

  // WAITING AND CHECKING
  // Polls CONS until it reaches the producer index. The poll interval only
  // delays the return, because the record's time is taken from the AXI log.
  task ecc_wait(int ring, longint unsigned timeout, output bit done,
                input int interval = EccPollCycles);
    longint unsigned start = cycle_now();
    logic [31:0] cons;
    done = 0;
    forever begin
      fw_read(fw_ring_reg(ring, FwCons), cons);
      if (int'(cons[9:0]) == fw_prod[ring]) begin
        done = 1;
        return;
      end
      if (cycle_now() - start > timeout) begin
        fw_fail($sformatf(
                "ring %0d: CONS %0d did not reach %0d within %0d cycles",
                ring,
                cons[9:0],
                fw_prod[ring],
                timeout
                ));
        return;
      end
      wait_cycles(interval);
    end
  endtask

  function longint unsigned ecc_record_aw(rpk_ecc_job job);
    longint unsigned addr = fw_cpl_base[job.ring] + 64'(16 * job.index);
    longint unsigned found = 0;
    foreach (u_mem.aw_log[i]) if (u_mem.aw_log[i].addr == addr) found = u_mem.aw_log[i].cycle;
    return found;
  endfunction

  // Status, phase, index, cycle window, product counts and output area of
  // one record, and one JOB line
  function void ecc_check_record(rpk_ecc_job job, rpk_pkg::record_t record,
                                 longint unsigned window);
    rpk_model_pkg::byte_q_t out;
    rpk_model_pkg::rpk_prediction x = job.predicted;
    string errors = "";
    logic [7:0] expected = job.bus_error ? 8'(rpk_pkg::ST_BUS_ERROR) : x.status;
    bit decode_reject = rpk_ecc_model_pkg::ecc_decode(job.desc) != 8'(rpk_pkg::ST_OK);
    bit stores = job.desc.opcode != 8'(rpk_pkg::OP_EC_CHECK);

    job.record = record;
    job.record_aw = ecc_record_aw(job);
    job.checked = 1;

    if (record.status != expected && !(job.may_abort && record.status == 8'(rpk_pkg::ST_ABORTED)))
      errors = {
        errors,
        $sformatf(
            " status %s expected %s%s",
            rpk_model_pkg::status_name(
                record.status
            ),
            rpk_model_pkg::status_name(
                expected
            ),
            job.may_abort ? " or ABORTED" : ""
        )
      };
    if (record.phase != job.phase)
      errors = {errors, $sformatf(" phase %0d expected %0d", record.phase, job.phase)};
    if (int'(record.index) != job.index)
      errors = {errors, $sformatf(" index %0d expected %0d", record.index, job.index)};
    if (job.bus_error && record.status == 8'(rpk_pkg::ST_BUS_ERROR) &&
        (record.bus_write != job.bus_write || record.bus_resp != job.bus_resp))
      errors = {
        errors,
        $sformatf(
            " bus_write %0d bus_resp %0d expected %0d %0d",
            record.bus_write,
            record.bus_resp,
            job.bus_write,
            job.bus_resp
        )
      };
    if (record.cycles == 0 || longint'(record.cycles) > window)
      errors = {errors, $sformatf(" cycles %0d outside 1 to %0d", record.cycles, window)};

    // Product counts
    if (decode_reject && record.status == expected &&
        (record.products0 != 0 || record.products1 != 0))
      errors = {
        errors,
        $sformatf(" products %0d/%0d after a decode reject", record.products0, record.products1)
      };
    if (!job.bus_error && record.status == expected && x.products_known &&
        (record.products0 != x.products0 || record.products1 != x.products1))
      errors = {
        errors,
        $sformatf(
            " products %0d/%0d expected %0d/%0d",
            record.products0,
            record.products1,
            x.products0,
            x.products1
        )
      };

    if (record.status == 8'(rpk_pkg::ST_OK) && expected == 8'(rpk_pkg::ST_OK) &&
        x.ladder_products > 0 &&
        (record.products0 < x.ladder_products || record.products1 < x.ladder_products))
      errors = {
        errors,
        $sformatf(
            " products %0d/%0d below the %0d ladder steps",
            record.products0,
            record.products1,
            x.ladder_products
        )
      };

    // Output area
    fw_mem_read(job.desc.addr_out, int'(job.desc.len_out), out);
    if (stores && record.status == 8'(rpk_pkg::ST_OK) && expected == 8'(rpk_pkg::ST_OK)) begin
      if (!job.output_unpredicted && !fw_same(out, x.out))
        errors = {errors, $sformatf(" output %s expected %s", fw_hex(out), fw_hex(x.out))};
    end else if (!job.may_abort && !job.output_undefined && !(job.bus_error && job.bus_write)) begin
      foreach (out[i])
      if (out[i] !== 8'(FwOutFill)) begin
        errors = {
          errors,
          $sformatf(
              " output byte %0d written on status %s", i, rpk_model_pkg::status_name(record.status)
          )
        };
        break;
      end
    end

    tb_check_count++;
    if (errors == "") fw_jobs_pass++;
    else fw_jobs_fail++;
    $display(
        "JOB %s ring=%0d idx=%0d op=%s curve=%s flags=%s status=%s cycles=%0d p0=%0d p1=%0d %s",
        job.name == "" ? "-" : job.name, job.ring, job.index, ecc_opcode_name(job.desc.opcode),
        ecc_curve_name(int'(job.desc.slot)), ecc_flags_name(job.desc.flags),
        rpk_model_pkg::status_name(record.status), record.cycles, record.products0,
        record.products1, errors == "" ? "PASS" : "FAIL");
    if (errors != "")
      tb_error($sformatf(
               "job %s ring %0d index %0d:%s",
               job.name == "" ? "-" : job.name,
               job.ring,
               job.index,
               errors
               ));
  endfunction

  // Checks every pending record of the ring in ring order, and the TRNG
  // words the batch took when every job's count is known
  function void ecc_check_ring(int ring);
    longint unsigned now = cycle_now();
    int trng_sum = 0;
    bit trng_known = 1;
    int taken = u_trng.words_taken.size() - ecc_trng_before[ring];
    rpk_model_pkg::byte_q_t bytes;
    while (fw_pending[ring].size() != 0) begin
      rpk_ecc_job job;
      if (!$cast(job, fw_pending[ring].pop_front())) begin
        fw_fail($sformatf("ring %0d: a pending job is not an elliptic-curve job", ring));
        continue;
      end
      fw_mem_read(fw_cpl_base[ring] + 64'(16 * job.index), 16, bytes);
      ecc_check_record(job, rpk_model_pkg::record_from_bytes(bytes), now - job.doorbell_cycle);
      ecc_last[ring] = job;
      // A job that ended otherwise than predicted has failed already, and
      // its TRNG words cannot be known
      if (job.trng_expected < 0 || job.may_abort || job.bus_error ||
          job.record.status != job.predicted.status)
        trng_known = 0;
      else trng_sum += job.trng_expected;
    end
    if (trng_known)
      fw_check(taken == trng_sum, $sformatf(
               "ring %0d: %0d TRNG words taken, the jobs take %0d", ring, taken, trng_sum));
  endfunction

  // Rings the doorbell, waits for every posted job and checks the records
  task ecc_run(int ring, longint unsigned timeout = EccJobTimeout);
    bit done;
    longint unsigned budget = timeout * 64'(fw_pending[ring].size() > 0 ? fw_pending[ring].size() : 1);
    ecc_doorbell(ring);
    ecc_wait(ring, budget, done);
    if (done) ecc_check_ring(ring);
    else fw_pending[ring].delete();
  endtask

  task ecc_run_one(int ring, rpk_ecc_job job, longint unsigned timeout = EccJobTimeout);
    ecc_post(ring, job);
    ecc_run(ring, timeout);
  endtask

  // Cycles from the PROD write to the record's AW handshake
  function longint unsigned ecc_doorbell_to_record(rpk_ecc_job job);
    if (job.record_aw == 0 || job.doorbell_write == 0 || job.record_aw < job.doorbell_write) begin
      fw_fail($sformatf("job %s: no doorbell or record AW to measure", job.name));
      return 0;
    end
    return job.record_aw - job.doorbell_write;
  endfunction

  // SETUP
  task ecc_wait_idle(longint unsigned timeout);
    logic [31:0] status;
    longint unsigned start = cycle_now();
    forever begin
      fw_read(FwRegStatus, status);
      if (status[1:0] == 2'b00) return;
      if (cycle_now() - start > timeout) begin
        fw_fail($sformatf("STATUS 0x%0h: block not idle within %0d cycles", status, timeout));
        return;
      end
      wait_cycles(4);
    end
  endtask

  // Identity, capabilities, the end of the reset clear, and every ring set
  // up with ring 0 secure
  task ecc_setup(longint unsigned watchdog = 0);
    if (watchdog > tb_timeout) tb_timeout = watchdog;
    fw_read_expect(FwRegId, 1, 0, EccId, '1, "ID");
    fw_read_expect(FwRegCaps, 1, 0, EccCaps, 32'h001f_ffff, "CAPS");
    ecc_wait_idle(EccClearTimeout);
    for (int ring = 0; ring < rpk_pkg::NumRings; ring++)
      ecc_ring_setup(ring, EccRingLog2, ring == 0);
  endtask

  // The idle monitor takes AWs into a completion area for records
  task ecc_ring_setup(int ring, int log2size, bit secure);
    fw_ring_setup(ring, log2size, secure);
    ecc_watch_records(ring);
  endtask

  function void ecc_watch_records(int ring);
    cpl_lo[ring] = fw_cpl_base[ring];
    cpl_hi[ring] = fw_cpl_base[ring] + 64'(16 << fw_log2size[ring]) - 1;
  endfunction

  function void ecc_finish(string where);
    fw_check_writes(where);
    fw_check_attrs_rings(where);
    $display("SUMMARY %s jobs_pass=%0d jobs_fail=%0d", where, fw_jobs_pass, fw_jobs_fail);
  endfunction

  // AxPROT of every logged request against the ring of its job is left to
  // the tests that know the ring; here only AxCACHE and the fixed fields
  function void fw_check_attrs_rings(string where);
    int bad = 0;
    foreach (u_mem.ar_log[i]) if (u_mem.ar_log[i].cache != 2 || u_mem.ar_log[i].prot[0] != 0) bad++;
    foreach (u_mem.aw_log[i]) if (u_mem.aw_log[i].cache != 2 || u_mem.aw_log[i].prot[0] != 0) bad++;
    fw_check(bad == 0, $sformatf(
             "%s: %0d requests with AxCACHE other than 2 or AxPROT[0] set", where, bad));
  endfunction

endclass
