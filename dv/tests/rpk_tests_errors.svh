// BUS ERRORS, HALTS AND ABORTS UNDER TRAFFIC ON EVERY RING
localparam int ErrsFaultNone = 0;
localparam int ErrsFaultFetch = 1;
localparam int ErrsFaultLoad = 2;
localparam int ErrsFaultStore = 3;

class rpk_tests_errors extends rpk_tests;

  // FAULTS PER JOB, KEYED BY RING * 1024 + INDEX
  int errs_fault[int];
  bit errs_record_error[int];
  logic [1:0] errs_record_resp[int];

  // RING STATE AS FIRMWARE SEES IT
  bit errs_stopped[rpk_pkg::NumRings];  // aborted or halted, not yet enabled again
  bit errs_settled[rpk_pkg::NumRings];  // ACTIVE seen low since the stop
  bit errs_halted[rpk_pkg::NumRings];
  int errs_stop_cons[rpk_pkg::NumRings];
  longint unsigned errs_stop_cycle[rpk_pkg::NumRings];
  longint unsigned errs_release_at[rpk_pkg::NumRings];
  bit errs_release_after_drain[rpk_pkg::NumRings];
  int errs_other_records[rpk_pkg::NumRings];  // other rings' records at the stop
  logic [1:0] errs_irq_enable[rpk_pkg::NumRings];

  // PORT LOGS, CLEARED WITH THE MEMORY LOGS
  bit errs_monitor_on = 0;
  longint unsigned errs_b_cycle[$];
  logic [1:0] errs_b_resp[$];
  longint unsigned errs_aw_addr[$];
  longint unsigned errs_aw_first[$];  // first cycle of AWVALID
  longint unsigned errs_apb_cycle[$];
  logic [11:0] errs_apb_addr[$];
  logic [31:0] errs_apb_data[$];

  // COUNTS
  int errs_count_fault[4];
  int errs_count_record_errors = 0;
  int errs_count_aborts = 0;
  int errs_count_aborted_records = 0;
  int errs_count_halts = 0;
  int errs_count_stops_with_work = 0;
  int errs_count_halts_others_ran = 0;
  int errs_count_status[string];

  function int errs_key(int ring, int index);
    return ring * 1024 + index;
  endfunction

  // Samples after the drive skew, as the race monitor does, so the cycle
  // numbers match those of the memory logs
  task errs_monitor_start();
    errs_monitor_on = 1;
    fork
      begin
        bit aw_held;
        aw_held = 0;
        while (errs_monitor_on) begin
          @(posedge clk);
          #(2 * DriveSkew);
          if (m_axi_awvalid && !aw_held) begin
            errs_aw_addr.push_back(64'(m_axi_awaddr));
            errs_aw_first.push_back(cycle_count);
          end
          aw_held = m_axi_awvalid && !m_axi_awready;
          if (m_axi_bvalid && m_axi_bready) begin
            errs_b_cycle.push_back(cycle_count);
            errs_b_resp.push_back(m_axi_bresp);
          end
          if (psel && penable && pwrite && pready && !pslverr) begin
            errs_apb_cycle.push_back(cycle_count);
            errs_apb_addr.push_back(paddr);
            errs_apb_data.push_back(pwdata);
          end
        end
      end
    join_none
  endtask

  // Only while no write is outstanding, so B number k belongs to AW number k
  function void errs_clear_logs(string where);
    fw_clear_logs(where);
    errs_b_cycle = {};
    errs_b_resp = {};
    errs_aw_addr = {};
    errs_aw_first = {};
    errs_apb_cycle = {};
    errs_apb_addr = {};
    errs_apb_data = {};
  endfunction

  // JOBS
  function int errs_bits();
    int pick = $urandom_range(0, 99);
    if (pick < 50) return $urandom_range(64, 256);
    if (pick < 85) return $urandom_range(257, 512);
    return $urandom_range(513, 1024);
  endfunction

  function rpk_model_pkg::rpk_job errs_job();
    rpk_model_pkg::byte_q_t n, a, b, n_padded;
    rpk_model_pkg::rpk_job job;
    logic [7:0] opcode;
    int bits, s, natural, len_n, len_out, ebits, pick;

    bits = errs_bits();
    s = test_words(bits);
    natural = (bits + 7) / 8;
    pick = $urandom_range(0, 2);
    if (pick == 0) opcode = 8'(rpk_pkg::OP_MODMUL);
    else if (pick == 1) opcode = 8'(rpk_pkg::OP_MODEXP_PUB);
    else opcode = 8'(rpk_pkg::OP_MODINV);

    // An even modulus now and then, so that faults also meet jobs that fail
    // their operand checks
    fw_random_modulus(bits, n);
    if ($urandom_range(0, 19) == 0) n[n.size()-1] = n[n.size()-1] & 8'hfe;
    len_n = ($urandom_range(0, 3) == 0) ? $urandom_range(natural, 8 * s) : natural;
    n_padded = n;
    while (n_padded.size() < len_n) n_padded.push_front(8'h00);

    stress_operand(n, bits, a);
    b = {};
    ebits = 0;
    if (opcode == 8'(rpk_pkg::OP_MODMUL)) begin
      stress_operand(n, bits, b);
    end else if (opcode == 8'(rpk_pkg::OP_MODEXP_PUB)) begin
      if (bits <= 256) ebits = $urandom_range(1, 128);
      else if (bits <= 512) ebits = $urandom_range(1, 64);
      else ebits = $urandom_range(1, 32);
      for (int i = 0; i < (ebits + 7) / 8; i++) b.push_back(8'($urandom));
    end
    len_out = $urandom_range(natural, 8 * s);

    job = fw_job(opcode, bits, ebits);
    job.name = $sformatf("errs_%s_%0d", rpk_model_pkg::opcode_name(opcode), bits);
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

  // One fault of the job's own (descriptor, operand or output byte), and
  // independently a failed record write. Every error range lies inside one
  // job's area, and areas are at least 64 bytes apart, so no other job meets it.
  function void errs_inject(int ring, rpk_model_pkg::rpk_job job);
    int key = errs_key(ring, fw_prod[ring]);
    int pick = $urandom_range(0, 99);
    int fault = ErrsFaultNone;
    longint unsigned lo;
    logic [1:0] resp = $urandom_range(0, 1) ? rpk_pkg::RespSlverr : rpk_pkg::RespDecerr;

    if (pick < 8) begin
      lo = fw_desc_base[ring] + 64'(64 * fw_prod[ring]) + 64'($urandom_range(0, 63));
      u_mem.add_error(lo, lo, resp, 1, 0);
      fault = ErrsFaultFetch;
    end else if (pick < 18) begin
      longint unsigned addr[$];
      int len[$];
      int k;
      if (job.desc.len_a != 0) begin
        addr.push_back(job.desc.addr_a);
        len.push_back(int'(job.desc.len_a));
      end
      if (job.desc.opcode != 8'(rpk_pkg::OP_MODINV) && job.desc.len_b != 0) begin
        addr.push_back(job.desc.addr_b);
        len.push_back(int'(job.desc.len_b));
      end
      addr.push_back(job.desc.addr_n);
      len.push_back(int'(job.desc.len_n));
      k  = $urandom_range(0, addr.size() - 1);
      lo = addr[k] + 64'($urandom_range(0, len[k] - 1));
      u_mem.add_error(lo, lo, resp, 1, 0);
      fault = ErrsFaultLoad;
    end else if (pick < 30 && job.predicted.status == 8'(rpk_pkg::ST_OK)) begin
      lo = job.desc.addr_out + 64'($urandom_range(0, int'(job.desc.len_out) - 1));
      u_mem.add_error(lo, lo, resp, 0, 1);
      fault = ErrsFaultStore;
    end
    errs_fault[key] = fault;
    errs_count_fault[fault]++;
    if (fault != ErrsFaultNone) begin
      job.bus_error = 1;
      job.bus_write = fault == ErrsFaultStore;
      job.bus_resp = resp;
      job.name = {
        job.name,
        fault == ErrsFaultFetch ? "_fetch" : fault == ErrsFaultLoad ? "_load" : "_store",
        $sformatf("_%s", resp == rpk_pkg::RespSlverr ? "slverr" : "decerr")
      };
    end

    errs_record_error[key] = $urandom_range(0, 99) < 10;
    if (errs_record_error[key]) begin
      lo   = fw_cpl_base[ring] + 64'(16 * fw_prod[ring]);
      resp = $urandom_range(0, 1) ? rpk_pkg::RespSlverr : rpk_pkg::RespDecerr;
      u_mem.add_error(lo, lo + 15, resp, 0, 1);
      errs_record_resp[key] = resp;
      errs_count_record_errors++;
      job.name = {job.name, "_record_error"};
    end
  endfunction

  task errs_post(int ring, int count);
    for (int i = 0; i < count; i++) begin
      rpk_model_pkg::rpk_job job;
      job = errs_job();
      job.secure = fw_secure[ring];
      fw_predict(job);
      errs_inject(ring, job);
      fw_post(ring, job);
    end
    stress_doorbell(ring);
  endtask

  // FIRMWARE
  function int errs_records_of(int ring);
    int count = 0;
    foreach (u_mem.aw_log[i])
    if (u_mem.aw_log[i].addr >= fw_cpl_base[ring] &&
        u_mem.aw_log[i].addr < fw_cpl_base[ring] + 64'(16 * fw_ring_entries(
            ring
        )))
      count++;
    return count;
  endfunction

  function int errs_records_of_others(int ring);
    int count = 0;
    for (int other = 0; other < 4; other++) if (other != ring) count += errs_records_of(other);
    return count;
  endfunction

  function void errs_stop(int ring);
    errs_stopped[ring] = 1;
    errs_settled[ring] = 0;
  endfunction

  // The ring went quiet after an abort or a halt. Both leave ENABLE clear,
  // and a halt must follow a record write that got an error.
  task errs_settle(int ring);
    logic [31:0] ring_status, ctrl, cons, irq_status;

    // CONS and the status bits move one edge after the record's response,
    // which may be after ACTIVE fell, so they are read a little later
    wait_cycles(2);
    fw_read(fw_ring_reg(ring, FwCons), cons);
    fw_read(fw_ring_reg(ring, FwCtrl), ctrl);
    fw_read(fw_ring_reg(ring, FwRingStatus), ring_status);
    fw_check(ctrl[0] == 0, $sformatf(
             "ring %0d: CTRL 0x%0h once stopped, expected ENABLE clear", ring, ctrl));
    errs_stop_cons[ring] = int'(cons[9:0]);
    errs_stop_cycle[ring] = cycle_now();
    errs_other_records[ring] = errs_records_of_others(ring);

    // An abort of a ring that is already halted finds the same halt again
    if (ring_status[1] && !errs_halted[ring]) begin
      int index;
      index = (errs_stop_cons[ring] - 1 + fw_ring_entries(ring)) % fw_ring_entries(ring);
      errs_count_halts++;
      fw_check(errs_record_error.exists(errs_key(ring, index)) && errs_record_error[errs_key(
               ring, index)], $sformatf(
               "ring %0d halted after index %0d, whose record write got no error", ring, index));
      fw_read(fw_ring_reg(ring, FwIrqStatus), irq_status);
      fw_check(irq_status[1] == 1, $sformatf(
               "ring %0d halted with IRQ_STATUS 0x%0h, expected ERROR", ring, irq_status));
      if (errs_irq_enable[ring][1]) begin
        wait_cycles(2);
        fw_check(irq_w == 1, $sformatf("ring %0d: irq low with ERROR set and enabled", ring));
      end
    end
    errs_halted[ring] = ring_status[1];

    // Half the rings stay stopped until every other ring has drained
    errs_release_after_drain[ring] = 1'($urandom_range(0, 1));
    errs_release_at[ring] = cycle_now() + 64'($urandom_range(0, 3000));
    errs_settled[ring] = 1;
    $display("NOTE error_stress: ring %0d stopped at CONS %0d, HALTED %0d, PROD %0d (cycle %0d)",
             ring, errs_stop_cons[ring], errs_halted[ring], fw_prod[ring], cycle_now());
  endtask

  task errs_release_due(int ring, output bit due);
    logic [31:0] cons;
    due = 0;
    if (!errs_release_after_drain[ring]) begin
      due = cycle_now() >= errs_release_at[ring];
      return;
    end
    for (int other = 0; other < 4; other++) begin
      if (other == ring || errs_stopped[other]) continue;
      fw_read(fw_ring_reg(other, FwCons), cons);
      if (int'(cons[9:0]) != fw_prod[other]) return;
    end
    due = 1;
  endtask

  // Nothing was fetched while stopped. ERROR is cleared by W1C and ENABLE
  // set again, which clears HALTED.
  task errs_release(int ring);
    logic [31:0] value;
    longint unsigned next_desc;
    int others;

    fw_read(fw_ring_reg(ring, FwCons), value);
    fw_check(int'(value[9:0]) == errs_stop_cons[ring], $sformatf(
             "ring %0d: CONS moved from %0d to %0d while the ring was stopped",
             ring,
             errs_stop_cons[ring],
             value[9:0]
             ));
    if (fw_prod[ring] != errs_stop_cons[ring]) begin
      next_desc = fw_desc_base[ring] + 64'(64 * errs_stop_cons[ring]);
      fw_check(
          fw_reads_in(next_desc, 64) == 0, $sformatf(
          "ring %0d: descriptor %0d fetched while the ring was stopped", ring, errs_stop_cons[ring]
          ));
      errs_count_stops_with_work++;
    end

    if (errs_halted[ring]) begin
      others = errs_records_of_others(ring) - errs_other_records[ring];
      if (others > 0) errs_count_halts_others_ran++;
      fw_read_expect(fw_ring_reg(ring, FwRingStatus), 1, 0, 32'h2, 32'h3, $sformatf(
                     "ring %0d RING_STATUS while halted", ring));
      fw_write(fw_ring_reg(ring, FwIrqStatus), $urandom_range(0, 1) ? 32'h2 : 32'h3, stress_access(
               ring));
      fw_read_expect(fw_ring_reg(ring, FwIrqStatus), 1, 0, 32'h0, 32'h2, $sformatf(
                     "ring %0d IRQ_STATUS after W1C of ERROR", ring));
      $display("NOTE error_stress: ring %0d halted for %0d cycles, %0d records of other rings",
               ring, cycle_now() - errs_stop_cycle[ring], others);
    end
    fw_write(fw_ring_reg(ring, FwCtrl), {30'b0, fw_secure[ring], 1'b1}, stress_access(ring));
    fw_read_expect(fw_ring_reg(ring, FwRingStatus), 1, 0, 32'h0, 32'h2, $sformatf(
                   "ring %0d RING_STATUS after ENABLE", ring));
    errs_stopped[ring] = 0;
    errs_settled[ring] = 0;
    errs_halted[ring]  = 0;
  endtask

  // Halts, aborted rings and their release
  task errs_service();
    logic [31:0] ring_status, status;
    bit due;
    for (int ring = 0; ring < 4; ring++) begin
      if (!errs_stopped[ring] || !errs_settled[ring]) begin
        fw_read(fw_ring_reg(ring, FwRingStatus), ring_status);
        if (!errs_stopped[ring] && !ring_status[1]) continue;
        if (ring_status[0]) continue;
        fw_read(FwRegStatus, status);
        if (status[1] && int'(status[3:2]) == ring) continue;
        if (!errs_stopped[ring]) errs_stop(ring);
        errs_settle(ring);
      end
      errs_release_due(ring, due);
      if (due) errs_release(ring);
    end
  endtask

  // Two aborts in three go to the ring whose job runs, after a short wait
  task errs_abort(int quota[rpk_pkg::NumRings], output int posted_ring, output int posted);
    logic [31:0] status;
    int ring = $urandom_range(0, 3);
    posted_ring = -1;
    posted = 0;
    if ($urandom_range(0, 2) != 0) begin
      fw_read(FwRegStatus, status);
      if (status[1]) ring = int'(status[3:2]);
      wait_cycles($urandom_range(0, 300));
    end
    fw_write(fw_ring_reg(ring, FwAbort), 32'h1, stress_access(ring));
    errs_count_aborts++;
    errs_stop(ring);

    // A doorbell while the abort drains
    if (quota[ring] > 0 && $urandom_range(0, 2) == 0) begin
      posted = $urandom_range(1, quota[ring]);
      posted_ring = ring;
      errs_post(ring, posted);
    end
  endtask

  // A bit that is set and enabled keeps irq high, since only firmware clears it
  task errs_irq_probe();
    logic [31:0] summary, status;
    int ring = $urandom_range(0, 3);
    fw_read(fw_ring_reg(ring, FwIrqStatus), status);
    fw_read(FwRegIrqSummary, summary);
    if ((status[1:0] & errs_irq_enable[ring]) != 0)
      fw_check(summary[ring] == 1, $sformatf(
               "ring %0d: IRQ_SUMMARY 0x%0h with IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h",
               ring,
               summary,
               status,
               errs_irq_enable[ring]
               ));
    if (summary[3:0] != 0) begin
      wait_cycles(2);
      fw_check(irq_w == 1, $sformatf("irq low with IRQ_SUMMARY 0x%0h", summary));
    end
  endtask

  // EPOCH CHECKS
  function int errs_aw_index(longint unsigned addr, output int count);
    int k = -1;
    count = 0;
    foreach (u_mem.aw_log[i])
    if (u_mem.aw_log[i].addr == addr) begin
      k = i;
      count++;
    end
    return k;
  endfunction

  // The memory drops a beat that gets an error, so such a record is taken
  // from the W log
  function void errs_logged_record(longint unsigned addr, output rpk_pkg::record_t record,
                                   output int beats, output bit full_strobes);
    rpk_model_pkg::byte_q_t bytes;
    beats = 0;
    full_strobes = 1;
    bytes = {};
    for (int i = 0; i < 16; i++) bytes.push_back(8'h00);
    foreach (u_mem.w_log[i])
    if (u_mem.w_log[i].addr == addr && u_mem.w_log[i].strb != '0) begin
      beats++;
      if (u_mem.w_log[i].strb != 16'hffff) full_strobes = 0;
      for (int lane = 0; lane < 16; lane++) bytes[lane] = u_mem.w_log[i].data[8*lane+:8];
    end
    record = rpk_model_pkg::record_from_bytes(bytes);
  endfunction

  // Access phase of the last successful write to `addr` in [from_cycle, to_cycle)
  function longint errs_last_write(logic [11:0] addr, logic [31:0] mask, longint from_cycle,
                                   longint to_cycle);
    longint found = -1;
    foreach (errs_apb_cycle[i])
    if (errs_apb_addr[i] == addr && (errs_apb_data[i] & mask) != 0 &&
        longint'(errs_apb_cycle[i]) >= from_cycle && longint'(errs_apb_cycle[i]) < to_cycle)
      found = longint'(errs_apb_cycle[i]);
    return found;
  endfunction

  // Whether an abort hit the job (Ruacana-PKE interface, section Abort): 2 if
  // it must record ABORTED, 1 if it may, 0 if it must not. The commit point is
  // the first cycle of the record's AWVALID. An ABORT whose access phase lies
  // two or more cycles before it must give ABORTED, one in or after it must
  // not, and one in the cycle just before may go either way, because the
  // access phase ends at the edge after its cycle. Only an ABORT since the
  // ring was last enabled counts.
  function int errs_abort_outcome(int ring, longint commit);
    longint enabled = errs_last_write(fw_ring_reg(ring, FwCtrl), 32'h1, 0, commit);
    longint aborted = errs_last_write(fw_ring_reg(ring, FwAbort), 32'h1, enabled + 1, commit);
    if (aborted < 0) return 0;
    return aborted + 2 <= commit ? 2 : 1;
  endfunction

  // A non-OK record leaves the output as it was, except that a store (also
  // one an abort cut short or one that met an error) may leave result bytes
  function void errs_check_output(rpk_model_pkg::rpk_job job, logic [7:0] model_status,
                                  rpk_model_pkg::byte_q_t expected, int fault, logic [7:0] status);
    rpk_model_pkg::byte_q_t out;
    bit may_store = model_status == 8'(rpk_pkg::ST_OK) && fault != ErrsFaultFetch &&
        fault != ErrsFaultLoad;
    int bad = -1;
    if (status == 8'(rpk_pkg::ST_OK)) return;
    fw_mem_read(job.desc.addr_out, job.desc.len_out, out);
    foreach (out[i])
    if (out[i] !== 8'(FwOutFill) && !(may_store && i < expected.size() && out[i] === expected[i]))
    begin
      bad = i;
      break;
    end
    fw_check(bad < 0, $sformatf(
             "job %s ring %0d index %0d: output byte %0d is 0x%02h on status %s",
             job.name,
             job.ring,
             job.index,
             bad,
             bad < 0 ? 8'h00 : out[bad],
             rpk_model_pkg::status_name(
                 status
             )
             ));
  endfunction

  // A failed fetch reads none of the job's operands
  function void errs_check_no_load(rpk_model_pkg::rpk_job job);
    int reads = fw_reads_in(
        job.desc.addr_a, 64'(job.desc.len_a)
    ) + fw_reads_in(
        job.desc.addr_n, 64'(job.desc.len_n)
    );
    if (job.desc.opcode != 8'(rpk_pkg::OP_MODINV))
      reads += fw_reads_in(job.desc.addr_b, 64'(job.desc.len_b));
    fw_check(reads == 0, $sformatf(
             "job %s ring %0d index %0d: %0d operand reads after a failed descriptor fetch",
             job.name,
             job.ring,
             job.index,
             reads
             ));
  endfunction

  function void errs_check_job(rpk_model_pkg::rpk_job job, longint unsigned now);
    int ring = job.ring;
    int key = errs_key(ring, job.index);
    int fault = errs_fault[key];
    bit record_error = errs_record_error[key];
    longint unsigned record_addr = fw_cpl_base[ring] + 64'(16 * job.index);
    logic [7:0] model_status = job.predicted.status;
    rpk_model_pkg::byte_q_t expected = job.predicted.out;
    rpk_model_pkg::byte_q_t bytes;
    rpk_pkg::record_t record;
    int fetches, writes, k, beats;
    bit full_strobes;
    longint commit;
    int outcome;
    logic [1:0] resp;

    void'(stress_last_cycle(0, fw_desc_base[ring] + 64'(64 * job.index), fetches));
    k = errs_aw_index(record_addr, writes);
    if (k < 0 || k >= errs_b_cycle.size() || k >= errs_aw_first.size()) begin
      fw_fail(
          $sformatf(
          "job %s ring %0d index %0d: no record write with its response", job.name, ring, job.index
          ));
      return;
    end
    commit = longint'(errs_aw_first[k]);
    resp   = errs_b_resp[k];
    fw_check(errs_aw_addr[k] == record_addr, $sformatf(
             "ring %0d index %0d: AWVALID log has 0x%010h where the AW log has the record",
             ring,
             job.index,
             errs_aw_addr[k]
             ));
    fw_check(resp == (record_error ? errs_record_resp[key] : rpk_pkg::RespOkay), $sformatf(
             "ring %0d index %0d: record response %0d, record error injected %0d",
             ring,
             job.index,
             resp,
             record_error
             ));

    if (record_error) begin
      errs_logged_record(record_addr, record, beats, full_strobes);
      fw_check(beats == 1 && full_strobes, $sformatf(
               "ring %0d index %0d: %0d record beats, full strobes %0d",
               ring,
               job.index,
               beats,
               full_strobes
               ));
    end else begin
      fw_mem_read(record_addr, 16, bytes);
      record = rpk_model_pkg::record_from_bytes(bytes);
    end

    // A job an abort must or may have stopped is checked as ABORTED, and
    // fw_check_record then finds any other status. Its output is left to
    // errs_check_output.
    outcome = errs_abort_outcome(ring, commit);
    if (outcome == 2 || outcome == 1 && record.status == 8'(rpk_pkg::ST_ABORTED)) begin
      job.predicted.status = 8'(rpk_pkg::ST_ABORTED);
      job.predicted.products_known = 0;
      job.predicted.products1_known = 0;
      job.bus_error = 0;
      job.output_undefined = 1;
    end
    if (record.status == 8'(rpk_pkg::ST_ABORTED)) begin
      errs_count_aborted_records++;
      if (model_status == 8'(rpk_pkg::ST_OK) && fault != ErrsFaultFetch && fault != ErrsFaultLoad)
        fw_allow_write(job.desc.addr_out, 64'(job.desc.len_out));
    end

    // An abort can stop a job between its fetch request and the AR
    fw_check(
        (fetches == 1 || fetches == 0 && record.status == 8'(rpk_pkg::ST_ABORTED)) && writes == 1,
        $sformatf(
        "ring %0d index %0d: %0d descriptor fetches and %0d record writes",
        ring,
        job.index,
        fetches,
        writes
        ));
    fw_check_record(job, record, now - job.doorbell_cycle);
    errs_check_output(job, model_status, expected, fault, record.status);
    if (fault == ErrsFaultFetch && record.status == 8'(rpk_pkg::ST_BUS_ERROR))
      errs_check_no_load(job);
    errs_count_status[rpk_model_pkg::status_name(record.status)]++;
  endfunction

  // DONE and ERROR against the record responses and the W1C writes
  // (Ruacana-PKE interface, section Interrupts). A bit set by a response in
  // cycle b changes at the edge that ends cycle b + 1, and a W1C in the same
  // cycle leaves it set. One cycle either side is left free here, since
  // irq_race checks the exact cycle.
  function logic [1:0] errs_irq_expected(int ring, output logic [1:0] free);
    logic [1:0] expected = '0;
    free = '0;
    for (int bit_index = 0; bit_index < 2; bit_index++) begin
      longint w1c = errs_last_write(
          fw_ring_reg(ring, FwIrqStatus), 32'(1 << bit_index), 0, 64'h7fff_ffff_ffff_ffff
      );
      foreach (u_mem.aw_log[k]) begin
        longint event_cycle;
        bit error_bit;
        if (u_mem.aw_log[k].addr < fw_cpl_base[ring] || u_mem.aw_log[k].addr >= fw_cpl_base[ring] +
            64'(16 * fw_ring_entries(
                ring
            )) || k >= errs_b_cycle.size())
          continue;
        error_bit = errs_b_resp[k] != rpk_pkg::RespOkay;
        if (int'(error_bit) != bit_index) continue;
        event_cycle = longint'(errs_b_cycle[k]) + 1;
        if (w1c < 0 || event_cycle >= w1c + 1) expected[bit_index] = 1;
        else if (event_cycle >= w1c - 1) free[bit_index] = 1;
      end
    end
    free = free & ~expected;
    return expected;
  endfunction

  task errs_check_epoch(int epoch);
    logic [3:0] summary_secure = '0;
    logic [3:0] summary_nonsecure = '0;
    logic [31:0] value;
    longint unsigned now;

    test_wait_idle(TestJobTimeout);
    wait_cycles(4);
    stress_check_areas(epoch);
    now = cycle_now();
    fw_check(
        errs_b_cycle.size() == u_mem.aw_log.size() && errs_aw_first.size() == u_mem.aw_log.size(),
        $sformatf(
        "error_stress epoch %0d: %0d AWs in the memory log, %0d AWVALID starts, %0d B",
        epoch,
        u_mem.aw_log.size(),
        errs_aw_first.size(),
        errs_b_cycle.size()
        ));

    for (int ring = 0; ring < 4; ring++) begin
      logic [1:0] expected, free;
      int posted = fw_pending[ring].size();
      fw_read_expect(fw_ring_reg(ring, FwCons), 1, 0, 32'(fw_prod[ring]), 32'h3ff, $sformatf(
                     "error_stress ring %0d CONS", ring));
      fw_read_expect(fw_ring_reg(ring, FwRingStatus), 1, 0, {29'b0, fw_prod_phase[ring], 2'b00},
                     32'h7, $sformatf("error_stress ring %0d RING_STATUS", ring));
      fw_read_expect(fw_ring_reg(ring, FwCtrl), 1, 0, {30'b0, fw_secure[ring], 1'b1}, 32'h3,
                     $sformatf("error_stress ring %0d CTRL", ring));
      while (fw_pending[ring].size() != 0) errs_check_job(fw_pending[ring].pop_front(), now);
      fw_check(
          errs_records_of(ring) == posted, $sformatf(
          "ring %0d: %0d record writes for %0d descriptors", ring, errs_records_of(ring), posted));

      expected = errs_irq_expected(ring, free);
      fw_read(fw_ring_reg(ring, FwIrqStatus), value);
      fw_check(((value[1:0] ^ expected) & ~free) == 0, $sformatf(
               "error_stress ring %0d: IRQ_STATUS 0x%0h, expected 0x%0h (free 0x%0h)",
               ring,
               value[1:0],
               expected,
               free
               ));
      if ((value[1:0] & errs_irq_enable[ring]) != 0) begin
        summary_secure[ring] = 1;
        if (!fw_secure[ring]) summary_nonsecure[ring] = 1;
      end
    end

    fw_read_expect(FwRegIrqSummary, 1, 0, {28'b0, summary_secure}, 32'hf,
                   "error_stress IRQ_SUMMARY secure");
    fw_read_expect(FwRegIrqSummary, 0, 0, {28'b0, summary_nonsecure}, 32'hf,
                   "error_stress IRQ_SUMMARY non-secure");
    fw_check(irq_w == (summary_secure != 0), $sformatf(
             "error_stress epoch %0d: irq %0d with IRQ_SUMMARY 0x%0h", epoch, irq_w, summary_secure
             ));
    for (int ring = 0; ring < 4; ring++)
      fw_write(fw_ring_reg(ring, FwIrqStatus), 32'h3, stress_access(ring));
    fw_read_expect(FwRegIrqSummary, 1, 0, 32'h0, 32'hf, "error_stress IRQ_SUMMARY after W1C");
    wait_cycles(2);
    fw_check(irq_w == 0, "error_stress: irq high after W1C of every ring");

    fw_check(u_mem.reads_outstanding == 0 && u_mem.writes_outstanding == 0, $sformatf(
             "error_stress epoch %0d: AXI transactions open while idle", epoch));
    errs_clear_logs($sformatf("error_stress epoch %0d", epoch));
    u_mem.clear_errors();
    fw_allow_lo = {};
    fw_allow_hi = {};
    errs_fault.delete();
    errs_record_error.delete();
    errs_record_resp.delete();
  endtask

  // EPOCH
  task errs_epoch(int epoch, output int posted);
    int quota[rpk_pkg::NumRings];
    int aborts;
    int pick = $urandom_range(0, 9);
    longint unsigned start = cycle_now();
    longint unsigned limit;
    logic [31:0] value;
    int halts = errs_count_halts;
    int record_errors = errs_count_record_errors;

    aborts = pick < 1 ? 0 : pick < 5 ? 1 : 2;
    posted = 0;
    for (int ring = 0; ring < 4; ring++) begin
      int room;
      room = fw_ring_entries(ring) - 1;
      quota[ring] = $urandom_range(1, room < 10 ? room : 10);
      posted += quota[ring];
    end
    limit = 64'(posted + 4) * 200_000;

    forever begin
      int candidates[$];
      bit drained;
      errs_service();

      candidates = {};
      for (int ring = 0; ring < 4; ring++) if (quota[ring] > 0) candidates.push_back(ring);
      if (candidates.size() == 0 && aborts == 0) begin
        drained = 1;
        for (int ring = 0; ring < 4 && drained; ring++) begin
          if (errs_stopped[ring]) begin
            drained = 0;
          end else begin
            // HALTED moves with CONS, so a ring read as drained is read
            // again for a halt its last record may have caused
            fw_read(fw_ring_reg(ring, FwCons), value);
            if (int'(value[9:0]) != fw_prod[ring]) drained = 0;
            fw_read(fw_ring_reg(ring, FwRingStatus), value);
            if (value[1]) drained = 0;
          end
        end
        if (drained) break;
      end
      if (cycle_now() - start > limit) begin
        fw_fail($sformatf("error_stress epoch %0d not drained within %0d cycles", epoch, limit));
        break;
      end

      pick = $urandom_range(0, 99);
      if (pick < 35 && candidates.size() != 0) begin
        int ring, chunk;
        ring  = candidates[$urandom_range(0, candidates.size()-1)];
        chunk = $urandom_range(1, quota[ring]);
        errs_post(ring, chunk);
        quota[ring] -= chunk;
      end else if (pick < 45 && aborts > 0) begin
        int ring, chunk;
        errs_abort(quota, ring, chunk);
        if (ring >= 0) quota[ring] -= chunk;
        aborts--;
      end else if (pick < 52) begin
        int ring;
        ring = $urandom_range(0, 3);
        errs_irq_enable[ring] = 2'($urandom_range(0, 3));
        fw_write(fw_ring_reg(ring, FwIrqEnable), 32'(errs_irq_enable[ring]), stress_access(ring));
      end else if (pick < 60) begin
        int ring;
        ring = $urandom_range(0, 3);
        fw_write(fw_ring_reg(ring, FwIrqStatus), 32'h1, stress_access(ring));
      end else if (pick < 66) begin
        errs_irq_probe();
      end else begin
        wait_cycles($urandom_range(0, 1500));
      end
    end
    errs_check_epoch(epoch);

    // Every failed record write halted its ring, and firmware saw each halt
    fw_check(errs_count_halts - halts == errs_count_record_errors - record_errors, $sformatf(
             "error_stress epoch %0d: %0d halts seen for %0d failed record writes",
             epoch,
             errs_count_halts - halts,
             errs_count_record_errors - record_errors
             ));
  endtask

  task test_error_stress(int jobs_total);
    int jobs_done = 0;
    int epoch = 0;
    bit secure[rpk_pkg::NumRings];

    test_start();
    for (int ring = 0; ring < 4; ring++) secure[ring] = 1'($urandom_range(0, 1));
    if (secure[0] == secure[1] && secure[1] == secure[2] && secure[2] == secure[3])
      secure[$urandom_range(0, 3)] = !secure[0];
    for (int ring = 0; ring < 4; ring++) begin
      bit irq_enable;
      irq_enable = 1'($urandom_range(0, 1));
      fw_ring_setup(ring, $urandom_range(3, 5), secure[ring], irq_enable);
      errs_irq_enable[ring] = irq_enable ? 2'b11 : 2'b00;
      errs_stopped[ring] = 0;
    end
    errs_count_fault = '{default: 0};
    wait_cycles(4);
    errs_monitor_start();
    errs_clear_logs("error_stress setup");

    while (jobs_done < jobs_total) begin
      int posted;
      epoch++;
      stress_memory(epoch);
      $display("NOTE error_stress epoch %0d: sizes %0d %0d %0d %0d, secure %0d%0d%0d%0d", epoch,
               fw_log2size[0], fw_log2size[1], fw_log2size[2], fw_log2size[3], fw_secure[0],
               fw_secure[1], fw_secure[2], fw_secure[3]);
      errs_epoch(epoch, posted);
      jobs_done += posted;
    end
    errs_monitor_on = 0;
    u_mem.set_aw_waits_for_w(0);
    u_mem.set_backpressure(0);
    u_mem.set_latency(1, 16);

    $display(
        "NOTE error_stress: %0d jobs in %0d epochs, faults fetch %0d load %0d store %0d, %0d record errors",
        jobs_done, epoch, errs_count_fault[ErrsFaultFetch], errs_count_fault[ErrsFaultLoad],
        errs_count_fault[ErrsFaultStore], errs_count_record_errors);
    $display(
        "NOTE error_stress: %0d aborts, %0d ABORTED records, %0d halts, %0d halts with other rings' records, %0d stops with work waiting",
        errs_count_aborts, errs_count_aborted_records, errs_count_halts,
        errs_count_halts_others_ran, errs_count_stops_with_work);
    foreach (errs_count_status[name])
      $display("NOTE error_stress: %0d records with status %s", errs_count_status[name], name);

    // The run must have reached every kind of event it claims to test
    fw_check(
        errs_count_fault[ErrsFaultFetch] != 0 && errs_count_fault[ErrsFaultLoad] != 0 &&
                 errs_count_fault[ErrsFaultStore] != 0 && errs_count_record_errors != 0,
        "error_stress: some kind of fault was never injected");
    fw_check(errs_count_aborted_records != 0, "error_stress: no abort hit a running job");
    fw_check(errs_count_halts_others_ran != 0,
             "error_stress: no other ring completed a record while a ring was halted");
    fw_check(errs_count_stops_with_work != 0,
             "error_stress: no ring was stopped with descriptors waiting");
    fw_finish("error_stress");
  endtask

endclass

// DISPATCH
task automatic run_test_errors(input string name, output bit found);
  rpk_tests_errors tests = new();
  found = 1;
  case (name)
    "error_stress": tests.test_error_stress(200);
    default: found = 0;
  endcase
endtask
