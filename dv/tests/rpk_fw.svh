// MEMORY MAP OF THE TESTS
localparam longint unsigned FwDescArea = 64'h00_1000_0000;  // 64 KiB per ring
localparam longint unsigned FwCplArea = 64'h00_1100_0000;  // 16 KiB per ring
localparam longint unsigned FwDataArea = 64'h00_2000_0000;
localparam byte FwOutFill = 8'ha5;  // output areas are filled with this before a job

// REGISTER OFFSETS
localparam logic [11:0] FwRegId = 12'h000;
localparam logic [11:0] FwRegCaps = 12'h004;
localparam logic [11:0] FwRegStatus = 12'h008;
localparam logic [11:0] FwRegIrqSummary = 12'h00c;
localparam logic [11:0] FwRegEntropyTimeout = 12'h010;
localparam logic [11:0] FwDescBaseLo = 12'h00;
localparam logic [11:0] FwDescBaseHi = 12'h04;
localparam logic [11:0] FwCplBaseLo = 12'h08;
localparam logic [11:0] FwCplBaseHi = 12'h0c;
localparam logic [11:0] FwSize = 12'h10;
localparam logic [11:0] FwCtrl = 12'h14;
localparam logic [11:0] FwProd = 12'h18;
localparam logic [11:0] FwCons = 12'h1c;
localparam logic [11:0] FwIrqStatus = 12'h20;
localparam logic [11:0] FwIrqEnable = 12'h24;
localparam logic [11:0] FwAbort = 12'h28;
localparam logic [11:0] FwRingStatus = 12'h2c;

class rpk_fw;

  // RING SHADOW STATE
  longint unsigned fw_desc_base[rpk_pkg::NumRings];
  longint unsigned fw_cpl_base[rpk_pkg::NumRings];
  int fw_log2size[rpk_pkg::NumRings];
  bit fw_secure[rpk_pkg::NumRings];
  int fw_prod[rpk_pkg::NumRings];
  bit fw_prod_phase[rpk_pkg::NumRings];  // phase of the record at fw_prod
  rpk_model_pkg::rpk_job fw_pending[rpk_pkg::NumRings][$];

  // AXI write areas the tests allow, as [lo, hi] byte ranges
  longint unsigned fw_allow_lo[$];
  longint unsigned fw_allow_hi[$];
  longint unsigned fw_data_next = FwDataArea;

  // Per test summary
  int fw_jobs_pass = 0;
  int fw_jobs_fail = 0;

  // HELPERS
  function logic [11:0] fw_ring_reg(int ring, logic [11:0] offset);
    return 12'h100 + 12'(ring) * 12'h040 + offset;
  endfunction

  function int fw_ring_entries(int ring);
    return 1 << fw_log2size[ring];
  endfunction

  function void fw_fail(string msg);
    tb_error(msg);
  endfunction

  function void fw_check(bit condition, string msg);
    tb_check_count++;
    if (!condition) tb_error(msg);
  endfunction

  function void fw_to_bytes(input rpk_model_pkg::byte_q_t q, output byte data[$]);
    data = {};
    foreach (q[i]) data.push_back(byte'(q[i]));
  endfunction

  function void fw_mem_write(longint unsigned addr, rpk_model_pkg::byte_q_t q);
    byte data[$];
    fw_to_bytes(q, data);
    u_mem.write_bytes(addr, data);
  endfunction

  function void fw_mem_read(longint unsigned addr, int len, output rpk_model_pkg::byte_q_t q);
    byte data[$];
    u_mem.read_bytes(addr, len, data);
    q = {};
    foreach (data[i]) q.push_back(8'(data[i]));
  endfunction

  function string fw_hex(rpk_model_pkg::byte_q_t q);
    return rpk_model_pkg::bytes_to_hex(q);
  endfunction

  function void fw_allow_write(longint unsigned addr, longint unsigned len);
    if (len == 0) return;
    fw_allow_lo.push_back(addr);
    fw_allow_hi.push_back(addr + len - 1);
  endfunction

  // Data area allocator: the operand starts at `offset` past a 256-byte
  // boundary, or ends `straddle` bytes past a 4 KiB boundary when straddle > 0
  function longint unsigned fw_alloc(int len, int offset = 0, int straddle = 0);
    longint unsigned addr;
    if (straddle > 0) begin
      addr = ((fw_data_next + 64'hfff) & ~64'hfff) + 64'h1000 - 64'(len - straddle);
      if (addr < fw_data_next) addr += 64'h1000;
    end else begin
      addr = ((fw_data_next + 64'hff) & ~64'hff) + 64'(offset);
    end
    fw_data_next = addr + 64'(len) + 64'h40;
    return addr;
  endfunction

  // APB ACCESS
  task fw_write(logic [11:0] addr, logic [31:0] data, bit secure = 1);
    bit slverr;
    apb_write(addr, data, secure, slverr);
    if (slverr) fw_fail($sformatf("APB write 0x%03h = 0x%08h gave PSLVERR", addr, data));
  endtask

  task fw_read(logic [11:0] addr, output logic [31:0] data, input bit secure = 1);
    bit slverr;
    apb_read(addr, secure, data, slverr);
    if (slverr) fw_fail($sformatf("APB read 0x%03h gave PSLVERR", addr));
  endtask

  task fw_write_expect(logic [11:0] addr, logic [31:0] data, bit secure, bit slverr_expected,
                       string what);
    bit slverr;
    apb_write(addr, data, secure, slverr);
    fw_check(slverr == slverr_expected, $sformatf(
             "%s: APB write 0x%03h = 0x%08h PSLVERR %0d, expected %0d",
             what,
             addr,
             data,
             slverr,
             slverr_expected
             ));
  endtask

  task fw_read_expect(logic [11:0] addr, bit secure, bit slverr_expected,
                      logic [31:0] data_expected, logic [31:0] mask, string what);
    bit slverr;
    logic [31:0] data;
    apb_read(addr, secure, data, slverr);
    fw_check(slverr == slverr_expected && ((data ^ data_expected) & mask) == 0, $sformatf(
             "%s: APB read 0x%03h gave 0x%08h PSLVERR %0d, expected 0x%08h (mask 0x%08h) PSLVERR %0d",
             what,
             addr,
             data,
             slverr,
             data_expected,
             mask,
             slverr_expected
             ));
  endtask

  // RING SETUP
  task fw_ring_setup_at(int ring, longint unsigned desc_base, longint unsigned cpl_base,
                        int log2size, bit secure, bit irq_enable = 1);
    // SECURE is locked while ENABLE is set, so disable first
    fw_write(fw_ring_reg(ring, FwCtrl), {30'b0, fw_secure[ring], 1'b0});
    fw_write(fw_ring_reg(ring, FwCtrl), {30'b0, secure, 1'b0});
    fw_write(fw_ring_reg(ring, FwSize), 32'(log2size));
    fw_write(fw_ring_reg(ring, FwDescBaseLo), desc_base[31:0]);
    fw_write(fw_ring_reg(ring, FwDescBaseHi), {24'b0, desc_base[39:32]});
    fw_write(fw_ring_reg(ring, FwCplBaseLo), cpl_base[31:0]);
    fw_write(fw_ring_reg(ring, FwCplBaseHi), {24'b0, cpl_base[39:32]});
    fw_write(fw_ring_reg(ring, FwIrqStatus), 32'h3);
    fw_write(fw_ring_reg(ring, FwIrqEnable), irq_enable ? 32'h3 : 32'h0);
    fw_ring_state(ring, desc_base, cpl_base, log2size, secure);
    fw_write(fw_ring_reg(ring, FwCtrl), {30'b0, secure, 1'b1});
  endtask

  // Bench copy of a ring's setup, for a new or just reset ring
  function void fw_ring_state(int ring, longint unsigned desc_base, longint unsigned cpl_base,
                              int log2size, bit secure);
    // Zeroed records let a poll tell a new record from an old one
    u_mem.fill(cpl_base, 16 << log2size, 8'h00);

    fw_desc_base[ring] = desc_base;
    fw_cpl_base[ring] = cpl_base;
    fw_log2size[ring] = log2size;
    fw_secure[ring] = secure;
    fw_prod[ring] = 0;
    fw_prod_phase[ring] = 1;
    fw_pending[ring].delete();
  endfunction

  function longint unsigned fw_desc_area(int ring);
    return FwDescArea + 64'(ring) * 64'h1_0000;
  endfunction

  function longint unsigned fw_cpl_area(int ring);
    return FwCplArea + 64'(ring) * 64'h4000;
  endfunction

  task fw_ring_setup(int ring, int log2size, bit secure, bit irq_enable = 1);
    fw_ring_setup_at(ring, fw_desc_area(ring), fw_cpl_area(ring), log2size, secure, irq_enable);
  endtask

  task fw_ring_enable(int ring, bit enable);
    fw_write(fw_ring_reg(ring, FwCtrl), {30'b0, fw_secure[ring], enable});
  endtask

  // JOB BUILDING
  function rpk_model_pkg::rpk_job fw_job(logic [7:0] opcode, int bits, int ebits = 0);
    rpk_model_pkg::rpk_job job = new();
    job.desc.opcode = opcode;
    job.desc.bits   = 13'(bits);
    job.desc.ebits  = 13'(ebits);
    return job;
  endfunction

  // Places operand bytes and the output area, each at a byte offset past a
  // 256-byte boundary
  function void fw_place(rpk_model_pkg::rpk_job job, rpk_model_pkg::byte_q_t a,
                         rpk_model_pkg::byte_q_t b, rpk_model_pkg::byte_q_t n, int len_out,
                         int offset_a = 0, int offset_b = 0, int offset_n = 0, int offset_out = 0);
    job.desc.len_a = 16'(a.size());
    job.desc.len_b = 16'(b.size());
    job.desc.len_n = 16'(n.size());
    job.desc.len_out = 16'(len_out);
    job.desc.addr_a = fw_alloc(a.size(), offset_a);
    job.desc.addr_b = fw_alloc(b.size(), offset_b);
    job.desc.addr_n = fw_alloc(n.size(), offset_n);
    job.desc.addr_out = fw_alloc(len_out, offset_out);
    fw_mem_write(job.desc.addr_a, a);
    fw_mem_write(job.desc.addr_b, b);
    fw_mem_write(job.desc.addr_n, n);
  endfunction

  function rpk_model_pkg::rpk_job fw_job_from_case(rpk_model_pkg::rpk_case c, int offset = 0);
    rpk_model_pkg::rpk_job job = fw_job(c.opcode, c.bits, c.ebits);
    job.name = c.name;
    fw_place(job, c.a, c.b, c.n, c.len_out, offset, offset, offset, offset);
    job.has_case = 1;
    job.case_status = c.status;
    job.case_out = c.out;
    job.case_products1 = c.products1;
    return job;
  endfunction

  // Random operand below n of exactly len bytes, big-endian
  function void fw_random_below(rpk_model_pkg::byte_q_t n, int len,
                                output rpk_model_pkg::byte_q_t q);
    rpk_model_pkg::byte_q_t value;
    int top;
    value = {};
    for (int i = 0; i < len; i++) value.push_back(8'($urandom));
    top = len - n.size();
    for (int i = 0; i < top; i++) value[i] = 8'h00;
    if (top >= 0 && n.size() > 0) value[top] = value[top] & (n[0] >> 1);
    q = value;
  endfunction

  // Random odd modulus of exactly `bits` bits, big-endian in ceil(bits/8) bytes
  function void fw_random_modulus(int bits, output rpk_model_pkg::byte_q_t n);
    int len = (bits + 7) / 8;
    int top_bit = (bits - 1) % 8;
    n = {};
    for (int i = 0; i < len; i++) n.push_back(8'($urandom));
    n[0] = (n[0] & 8'((1 << (top_bit + 1)) - 1)) | 8'(1 << top_bit);
    n[len-1] |= 8'h01;
  endfunction

  // POSTING
  function void fw_predict(rpk_model_pkg::rpk_job job);
    rpk_model_pkg::byte_q_t empty;
    logic [7:0] status = rpk_model_pkg::rpk_model::decode(job.desc, job.secure);
    empty = {};
    if (status == 8'(rpk_pkg::ST_OK)) begin
      fw_mem_read(job.desc.addr_a, job.desc.len_a, job.a);
      if (job.desc.opcode != 8'(rpk_pkg::OP_MODINV))
        fw_mem_read(job.desc.addr_b, job.desc.len_b, job.b);
      else job.b = empty;
      fw_mem_read(job.desc.addr_n, job.desc.len_n, job.n);
    end
    job.predicted = rpk_model_pkg::rpk_model::predict(job.desc, job.secure, job.a, job.b, job.n);
  endfunction

  // Writes the descriptor at the ring's next index and predicts the outcome
  function void fw_post(int ring, rpk_model_pkg::rpk_job job);
    rpk_model_pkg::byte_q_t bytes;
    longint unsigned slot_addr;

    job.ring   = ring;
    job.secure = fw_secure[ring];
    job.index  = fw_prod[ring];
    job.phase  = fw_prod_phase[ring];
    fw_predict(job);

    job.desc.to_bytes(bytes);
    fw_mem_write(fw_desc_base[ring] + 64'(64 * job.index), bytes);
    slot_addr = fw_cpl_base[ring] + 64'(16 * job.index);
    fw_allow_write(slot_addr, 16);

    // The output area is written only on OK, or in part by an abort
    if (job.predicted.reads_operands) begin
      u_mem.fill(job.desc.addr_out, job.desc.len_out, FwOutFill);
      if (job.predicted.status == 8'(rpk_pkg::ST_OK) &&
          (!job.bus_error || job.bus_write) || job.may_abort)
        fw_allow_write(job.desc.addr_out, job.desc.len_out);
    end

    fw_pending[ring].push_back(job);
    fw_prod[ring] = (fw_prod[ring] + 1) % fw_ring_entries(ring);
    if (fw_prod[ring] == 0) fw_prod_phase[ring] = !fw_prod_phase[ring];
  endfunction

  task fw_doorbell(int ring);
    longint unsigned now = cycle_now();
    foreach (fw_pending[ring][i])
      if (fw_pending[ring][i].doorbell_cycle == 0) fw_pending[ring][i].doorbell_cycle = now;
    fw_write(fw_ring_reg(ring, FwProd), 32'(fw_prod[ring]));
  endtask

  // WAITING
  // Polls CONS until it reaches the producer index. A timeout is a failure.
  task fw_wait_ring(int ring, longint unsigned timeout, output bit done);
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
      wait_cycles(8);
    end
  endtask

  task fw_wait_irq(longint unsigned timeout, output bit seen);
    longint unsigned start = cycle_now();
    seen = 0;
    while (!irq_w) begin
      if (cycle_now() - start > timeout) begin
        fw_fail($sformatf("irq not raised within %0d cycles", timeout));
        return;
      end
      wait_cycles(1);
    end
    seen = 1;
  endtask

  // Polls the record area until the record at `index` carries `phase`
  task fw_wait_record(int ring, int index, bit phase, longint unsigned timeout, output bit seen);
    longint unsigned start = cycle_now();
    rpk_model_pkg::byte_q_t bytes;
    rpk_pkg::record_t record;
    seen = 0;
    forever begin
      fw_mem_read(fw_cpl_base[ring] + 64'(16 * index), 16, bytes);
      record = rpk_model_pkg::record_from_bytes(bytes);
      if (record.phase == phase) begin
        seen = 1;
        return;
      end
      if (cycle_now() - start > timeout) begin
        fw_fail($sformatf("ring %0d: no record at index %0d within %0d cycles", ring, index, timeout
                ));
        return;
      end
      wait_cycles(1);
    end
  endtask

  // RECORD CHECKS
  // Ring of every descriptor fetch in the AR log, in order
  function void fw_fetch_rings(output int rings[$]);
    rings = {};
    foreach (u_mem.ar_log[i]) begin
      for (int ring = 0; ring < rpk_pkg::NumRings; ring++) begin
        longint unsigned offset = u_mem.ar_log[i].addr - fw_desc_base[ring];
        if (u_mem.ar_log[i].addr >= fw_desc_base[ring] && offset < 64'(64 * fw_ring_entries(ring)))
          rings.push_back(ring);
      end
    end
  endfunction

  function bit fw_same_order(int x[$], int y[$]);
    if (x.size() != y.size()) return 0;
    foreach (x[i]) if (x[i] != y[i]) return 0;
    return 1;
  endfunction

  function bit fw_same(rpk_model_pkg::byte_q_t x, rpk_model_pkg::byte_q_t y);
    if (x.size() != y.size()) return 0;
    foreach (x[i]) if (x[i] !== y[i]) return 0;
    return 1;
  endfunction

  // Cycles of the sweep or clear that a job must finish before its record.
  // An aborted job may have stopped before decode, so it gets no bound.
  function longint unsigned fw_least_cycles(rpk_model_pkg::rpk_job job, logic [7:0] status);
    logic [7:0] op = job.desc.opcode;
    if (status == 8'(rpk_pkg::ST_ABORTED)) return 0;
    if (rpk_model_pkg::rpk_model::decode(job.desc, job.secure) != 8'(rpk_pkg::ST_OK)) return 0;
    if (op == 8'(rpk_pkg::OP_MODEXP_SEC) || op == 8'(rpk_pkg::OP_RSA_CRT_PRIV)) return 1024;
    if (op == 8'(rpk_pkg::OP_ZEROIZE)) return job.desc.flags[rpk_pkg::FlagAll] ? 1024 : 128;
    return 0;
  endfunction

  function void fw_check_job(rpk_model_pkg::rpk_job job, longint unsigned window);
    rpk_model_pkg::byte_q_t bytes;
    fw_mem_read(fw_cpl_base[job.ring] + 64'(16 * job.index), 16, bytes);
    fw_check_record(job, rpk_model_pkg::record_from_bytes(bytes), window);
  endfunction

  // The record as the memory holds it or as a test took it from the W beat
  function void fw_check_record(rpk_model_pkg::rpk_job job, rpk_pkg::record_t record,
                                longint unsigned window);
    rpk_model_pkg::byte_q_t out;
    rpk_model_pkg::rpk_prediction x = job.predicted;
    string errors = "";
    logic [7:0] status_expected = x.status;
    bit completed_ok;
    longint unsigned least;

    if (job.bus_error) status_expected = 8'(rpk_pkg::ST_BUS_ERROR);

    // Status, phase and index
    if (job.may_abort) begin
      if (record.status != status_expected && record.status != 8'(rpk_pkg::ST_ABORTED))
        errors = {
          errors,
          $sformatf(
              " status %s expected %s or ABORTED",
              rpk_model_pkg::status_name(
                  record.status
              ),
              rpk_model_pkg::status_name(
                  status_expected
              )
          )
        };
    end else if (record.status != status_expected) begin
      errors = {
        errors,
        $sformatf(
            " status %s expected %s",
            rpk_model_pkg::status_name(
                record.status
            ),
            rpk_model_pkg::status_name(
                status_expected
            )
        )
      };
    end
    if (job.has_case && !job.bus_error && !job.may_abort && job.case_status != x.status)
      errors = {
        errors,
        $sformatf(
            " model status %s disagrees with case status %s",
            rpk_model_pkg::status_name(
                x.status
            ),
            rpk_model_pkg::status_name(
                job.case_status
            )
        )
      };
    if (record.phase != job.phase)
      errors = {errors, $sformatf(" phase %0d expected %0d", record.phase, job.phase)};
    if (int'(record.index) != job.index)
      errors = {errors, $sformatf(" index %0d expected %0d", record.index, job.index)};
    if (job.bus_error && (record.bus_write != job.bus_write || record.bus_resp != job.bus_resp))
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

    // Cycle count lies inside the window the testbench saw
    if (record.cycles == 0 || longint'(record.cycles) > window)
      errors = {errors, $sformatf(" cycles %0d outside 1 to %0d", record.cycles, window)};
    least = fw_least_cycles(job, record.status);
    if (longint'(record.cycles) < least)
      errors = {errors, $sformatf(" cycles %0d shorter than its %0d-cycle clear", record.cycles, least)};

    // Product counts
    completed_ok = record.status == 8'(rpk_pkg::ST_OK);
    if (!job.bus_error && record.status == status_expected) begin
      if (x.products_known && (record.products0 != x.products0 || record.products1 != x.products1))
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
      else if (x.products1_known && record.products1 != x.products1)
        errors = {errors, $sformatf(" products1 %0d expected %0d", record.products1, x.products1)};
      if (job.has_case && job.case_products1 >= 0 && x.products1 != job.case_products1)
        errors = {
          errors,
          $sformatf(" model products1 %0d disagrees with case %0d", x.products1, job.case_products1)
        };
    end

    // Output area
    if (x.reads_operands) begin
      fw_mem_read(job.desc.addr_out, job.desc.len_out, out);
      if (completed_ok && x.status == 8'(rpk_pkg::ST_OK)) begin
        if (!job.output_unpredicted && !fw_same(out, x.out))
          errors = {errors, $sformatf(" output %s expected %s", fw_hex(out), fw_hex(x.out))};
        if (job.has_case && !fw_same(x.out, job.case_out))
          errors = {
            errors,
            $sformatf(
                " model output %s disagrees with case %s", fw_hex(x.out), fw_hex(job.case_out)
            )
          };
      end else if (!job.may_abort && !job.bus_error && !job.output_undefined) begin
        foreach (out[i])
        if (out[i] !== 8'(FwOutFill)) begin
          errors = {
            errors,
            $sformatf(
                " output byte %0d written on status %s",
                i,
                rpk_model_pkg::status_name(
                    record.status
                )
            )
          };
          break;
        end
      end
    end

    tb_check_count++;
    if (errors == "") fw_jobs_pass++;
    else fw_jobs_fail++;
    $display("JOB ring=%0d idx=%0d op=%s bits=%0d status=%s cycles=%0d p0=%0d p1=%0d %s", job.ring,
             job.index, rpk_model_pkg::opcode_name(job.desc.opcode), job.desc.bits,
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

  // Checks every record of the ring that has completed, in ring order
  function void fw_check_ring(int ring);
    longint unsigned now = cycle_now();
    while (fw_pending[ring].size() != 0) begin
      rpk_model_pkg::rpk_job job = fw_pending[ring].pop_front();
      fw_check_job(job, now - job.doorbell_cycle);
    end
  endfunction

  // Rings the doorbell, waits for every posted job and checks the records
  task fw_run(int ring, longint unsigned timeout);
    bit done;
    fw_doorbell(ring);
    fw_wait_ring(ring, timeout, done);
    if (done) fw_check_ring(ring);
    else fw_pending[ring].delete();
  endtask

  // AXI LOG CHECKS
  // Every strobed byte of every logged W beat must lie in an expected area
  function void fw_check_writes(string where);
    int stray = 0;
    foreach (u_mem.w_log[i]) begin
      for (int lane = 0; lane < 16; lane++) begin
        longint unsigned addr;
        bit allowed = 0;
        if (!u_mem.w_log[i].strb[lane]) continue;
        addr = u_mem.w_log[i].addr + 64'(lane);
        foreach (fw_allow_lo[k])
        if (addr >= fw_allow_lo[k] && addr <= fw_allow_hi[k]) begin
          allowed = 1;
          break;
        end
        if (!allowed) begin
          if (stray < 4)
            $display(
                "ERROR: unexpected AXI write of byte 0x%010h (cycle %0d)",
                addr,
                u_mem.w_log[i].cycle
            );
          stray++;
        end
      end
    end
    fw_check(stray == 0, $sformatf("%s: %0d bytes written outside the expected areas", where, stray
             ));
  endfunction

  // AxPROT and AxCACHE of every logged request
  function void fw_check_attrs(bit nonsecure, string where);
    int bad = 0;
    int expected_prot = nonsecure ? 2 : 0;
    foreach (u_mem.ar_log[i])
    if (u_mem.ar_log[i].prot != expected_prot || u_mem.ar_log[i].cache != 2) bad++;
    foreach (u_mem.aw_log[i])
    if (u_mem.aw_log[i].prot != expected_prot || u_mem.aw_log[i].cache != 2) bad++;
    fw_check(bad == 0, $sformatf(
             "%s: %0d requests with AxPROT other than %0d or AxCACHE other than 2",
             where,
             bad,
             expected_prot
             ));
  endfunction

  function void fw_clear_logs(string where);
    fw_check_writes(where);
    u_mem.clear_logs();
  endfunction

  function int fw_reads_in(longint unsigned lo, longint unsigned len);
    int count = 0;
    foreach (u_mem.ar_log[i]) begin
      longint unsigned first = u_mem.ar_log[i].addr;
      longint unsigned last = (first & ~64'hf) + 64'(16 * (u_mem.ar_log[i].len + 1)) - 1;
      if (len != 0 && first <= lo + len - 1 && last >= lo) count++;
    end
    return count;
  endfunction

  // Test end: stray writes and a one-line job summary
  function void fw_finish(string where);
    fw_check_writes(where);
    $display("SUMMARY %s jobs_pass=%0d jobs_fail=%0d", where, fw_jobs_pass, fw_jobs_fail);
  endfunction

endclass
