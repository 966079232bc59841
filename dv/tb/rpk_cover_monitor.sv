`define RPK_COVER(name, expr) cp_``name: cover property (@(posedge clk) (expr));

module rpk_cover_monitor
  import rpk_pkg::*;
  import rpk_model_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input longint unsigned cycle,

    input logic [ApbAw-1:0] paddr,
    input logic             psel,
    input logic             penable,
    input logic             pwrite,
    input logic [ApbDw-1:0] pwdata,
    input logic             pready,
    input logic             pslverr,

    input logic [AxiAw-1:0] awaddr,
    input logic [      7:0] awlen,
    input logic             awvalid,
    input logic             awready,
    input logic [AxiDw-1:0] wdata,
    input logic             wlast,
    input logic             wvalid,
    input logic             wready,
    input logic [      1:0] bresp,
    input logic             bvalid,
    input logic             bready,
    input logic [AxiAw-1:0] araddr,
    input logic [      7:0] arlen,
    input logic             arvalid,
    input logic             arready,
    input logic [AxiDw-1:0] rdata,
    input logic [      1:0] rresp,
    input logic             rlast,
    input logic             rvalid,
    input logic             rready,

    input logic km_req,
    input logic trng_valid,
    input logic trng_ready,
    input logic qreqn,
    input logic qacceptn,
    input logic qdeny,
    input logic qactive,
    input logic clock_on
);

  /* verilator lint_off BLKSEQ */  // monitor state is updated in order inside one clocked process
  /* verilator lint_off PROCASSINIT */  // the monitor follows rst_n itself and starts from declared values

  localparam int DescBytes = 64;
  localparam int RecordBytes = 16;
  localparam int SweepCycles = 1024;
  localparam int StarveCycles = 256;  // a TRNG wait this long counts as starvation
  localparam int MaxReads = 8;
  localparam int StopCycles = 256;  // a design clock stop this long counts
  localparam logic [11:0] RingBase = 12'h100;
  localparam logic [5:0] RegDescLo = 6'h00;
  localparam logic [5:0] RegDescHi = 6'h04;
  localparam logic [5:0] RegCplLo = 6'h08;
  localparam logic [5:0] RegCplHi = 6'h0c;
  localparam logic [5:0] RegSize = 6'h10;
  localparam logic [5:0] RegCtrl = 6'h14;
  localparam logic [5:0] RegProd = 6'h18;
  localparam logic [5:0] RegAbort = 6'h28;

  // TYPES
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    bit              descriptor;
  } read_t;

  typedef struct {
    longint unsigned addr;
    bit              record;
    int              ring;
  } write_t;

  // Reset kinds, latched when rst_n falls
  typedef enum int {
    ResetReads,
    ResetWrite,
    ResetKey,
    ResetSweep,
    ResetStopped,
    ResetIdle,
    ResetKinds
  } reset_kind_e;

  int unsigned error_count = 0;

  // RING SHADOW
  longint unsigned desc_base[NumRings];
  longint unsigned cpl_base[NumRings];
  int log2size[NumRings];
  bit secure[NumRings];
  int prod[NumRings];
  int cons[NumRings];
  longint unsigned prod_cycle[NumRings];
  bit prod_idle[NumRings];  // the last doorbell found the ring without work

  // AXI TRANSACTIONS
  read_t reads[$];
  write_t aws[$];
  write_t bs[$];
  logic [AxiDw-1:0] w_first[$];  // first beat of every finished W burst
  logic [AxiDw-1:0] w_head;
  bit w_in_burst = 0;
  bit aw_waiting = 0;

  // CURRENT JOB
  bit job_open = 0;
  int job_ring = 0;
  bit job_secure = 0;
  bit job_desc = 0;
  bit job_desc_error = 0;
  logic [DescBytes*8-1:0] desc_bits;
  logic [7:0] job_mem[longint unsigned];
  bit job_abort = 0;
  longint unsigned job_abort_cycle = 0;
  bit job_store = 0;
  bit job_record_aw = 0;
  bit job_abort_late = 0;  // aborted between the end of the store and the record
  longint unsigned job_commit_cycle = 0;

  // RESET AND Q-CHANNEL
  bit rst_seen_high = 0;
  bit rst_prev = 0;
  bit reset_kind[ResetKinds];
  bit q_run_seen = 0;
  longint unsigned q_run_cycle = 0;
  bit fetch_since_run = 0;
  bit qreqn_prev = 1;
  bit qdeny_prev = 0;
  bit qacceptn_prev = 0;
  bit km_req_prev = 0;
  int trng_wait = 0;
  bit prod_write = 0;  // PROD access phase in this sample
  bit prod_write_prev = 0;
  int stopped_work = 0;  // design clock stopped, with work waiting

  // SAMPLED EVENTS
  // Each is high for one cycle after the edge that saw the event.
  bit rec_valid = 0;
  bit rec_desc = 0;
  bit rec_secure = 0;
  logic [7:0] rec_op = '0;
  logic [7:0] rec_flags = '0;
  int rec_words = 0;
  logic [7:0] rec_status = '0;
  bit rec_phase = 0;
  bit rec_bus_write = 0;
  logic [1:0] rec_bus_resp = '0;
  bit rec_fetch_error = 0;
  int rec_log2size = 0;
  bit rec_above_4g = 0;
  bit rec_operands = 0;  // A, B and N as used were read
  bit rec_exp_zero = 0;
  bit rec_exp_one = 0;
  bit rec_base_zero = 0;
  bit rec_base_top = 0;  // A = N - 1
  bit rec_base_range = 0;  // A at least N
  bit rec_b_range = 0;  // B at least N
  bit rec_n_even = 0;
  bit rec_negative = 0;
  bit rec_carry = 0;
  bit rec_rerun = 0;
  bit rec_shared = 0;
  bit rec_offsets_done[4];
  bit rec_len_one = 0;
  bit rec_len_max = 0;
  bit rec_len_zero = 0;
  bit rec_cross_in = 0;
  bit rec_cross_out = 0;
  bit ev_record_error = 0;
  bit ev_abort_idle = 0;
  bit ev_abort_reads = 0;
  bit ev_abort_store = 0;
  bit ev_abort_four = 0;
  bit ev_abort_doorbell = 0;
  bit ev_doorbell_abort = 0;
  bit ev_commit_before = 0;
  bit ev_commit_at = 0;
  bit ev_commit_after = 0;
  bit ev_disable_job = 0;
  bit ev_all_work = 0;
  bit ev_reset[ResetKinds];
  bit ev_q_request_job = 0;
  bit ev_q_deny_job = 0;
  bit ev_q_deny_sweep = 0;
  bit ev_q_deny_record = 0;
  bit ev_q_accept = 0;
  bit ev_q_doorbell_request = 0;
  bit ev_q_accept_work = 0;
  bit ev_q_stop_work = 0;
  bit ev_starve_rsa = 0;
  bit ev_starve_sec = 0;

  logic [15:0] offsets_seen[4];

  function automatic void monitor_error(string msg);
    error_count++;
    $display("ERROR: cover monitor: %s (cycle %0d)", msg, cycle);
  endfunction

  // DESCRIPTOR FIELDS
  function automatic logic [7:0] desc_op();
    return desc_bits[7:0];
  endfunction

  function automatic logic [7:0] desc_flags();
    return desc_bits[15:8];
  endfunction

  function automatic int desc_bits_field();
    return int'(desc_bits[44:32]);
  endfunction

  function automatic int desc_ebits();
    return int'(desc_bits[60:48]);
  endfunction

  function automatic int desc_len(int k);
    return int'(desc_bits[64+16*k+:16]);
  endfunction

  function automatic longint unsigned desc_addr(int k);
    return desc_bits[128+64*k+:64];
  endfunction

  // RING LOOKUP
  function automatic int desc_ring(longint unsigned addr);
    for (int r = 0; r < NumRings; r++)
      if (addr >= desc_base[r] && addr < desc_base[r] + 64'(DescBytes << log2size[r])) return r;
    return -1;
  endfunction

  function automatic int cpl_ring(longint unsigned addr);
    for (int r = 0; r < NumRings; r++)
      if (addr >= cpl_base[r] && addr < cpl_base[r] + 64'(RecordBytes << log2size[r])) return r;
    return -1;
  endfunction

  function automatic bit store_open();
    foreach (bs[i]) if (!bs[i].record) return 1;
    return w_in_burst || w_first.size() != 0;
  endfunction

  function automatic bit ring_has_work(int r);
    return prod[r] != cons[r];
  endfunction

  // OPERANDS AS LOADED
  function automatic bit operand(longint unsigned addr, int len, output byte_q_t q);
    q = {};
    for (int i = 0; i < len; i++) begin
      if (!job_mem.exists(addr + 64'(i))) return 0;
      q.push_back(job_mem[addr+64'(i)]);
    end
    return 1;
  endfunction

  function automatic bit bit_of(byte_q_t q, int i);
    if (i >= 8 * q.size()) return 0;
    return q[q.size()-1-i/8][i%8];
  endfunction

  // Reitwiesner carries over the low ebits bits. A carry out of the top
  // bit adds a digit at position ebits, and two adjacent ones give a
  // negative digit.
  function automatic void recode(byte_q_t e, int ebits, output bit negative, output bit carry);
    bit c = 0;
    negative = 0;
    for (int i = 0; i < ebits; i++) begin
      bit here = bit_of(e, i);
      bit next = (i + 1 < ebits) ? bit_of(e, i + 1) : 1'b0;
      if (here && next) negative = 1;
      c = (int'(here) + int'(next) + int'(c)) >= 2;
    end
    carry = c;
  endfunction

  function automatic bit crosses_page(longint unsigned addr, int len);
    return len > 0 && (addr >> 12) != ((addr + 64'(len) - 1) >> 12);
  endfunction

  // RECORD SAMPLE
  function automatic void sample_record(int ring, logic [AxiDw-1:0] data);
    logic [63:0] word0 = data[63:0];
    byte_q_t a, b, n, n_top;
    bit have_a, have_b, have_n;
    string a_hex, b_hex, n_hex, e_hex;
    logic [7:0] op;
    bit memory_operands;
    longint unsigned addr;

    rec_valid = 1;
    rec_status = word0[7:0];
    rec_phase = word0[8];
    rec_bus_write = word0[9];
    rec_bus_resp = word0[11:10];
    rec_log2size = log2size[ring];
    rec_above_4g = cpl_base[ring] >= 64'h1_0000_0000;
    rec_desc = job_open && job_ring == ring && job_desc;
    rec_secure = rec_desc ? job_secure : secure[ring];
    rec_fetch_error = rec_desc && job_desc_error;
    if (job_abort_late && rec_status == ST_ABORTED) ev_commit_before = 1;

    // The abort access phase ends at the edge after its cycle, so an access
    // phase in the cycle just before the commit point may go either way.
    if (rec_desc && job_abort) begin
      if (job_abort_cycle + 1 < job_commit_cycle && rec_status != ST_ABORTED)
        monitor_error($sformatf(
                      "ring %0d abort access phase at cycle %0d, record AWVALID from %0d with status 0x%02h, expected ABORTED",
                      ring, job_abort_cycle, job_commit_cycle, rec_status));
      if (job_abort_cycle >= job_commit_cycle && rec_status == ST_ABORTED)
        monitor_error($sformatf(
                      "ring %0d abort access phase at cycle %0d, in or after the commit point at %0d, gave ABORTED",
                      ring, job_abort_cycle, job_commit_cycle));
    end

    if (!(rec_status inside {ST_OK, ST_BAD_OPCODE, ST_BAD_SIZE, ST_BAD_ADDRESS, ST_PRIVILEGE,
                             ST_SLOT_EMPTY, ST_SLOT_MISMATCH, ST_BAD_FLAGS, ST_EVEN_MODULUS,
                             ST_MODULUS_LENGTH, ST_OPERAND_RANGE, ST_NOT_INVERTIBLE,
                             ST_VERIFY_FAULT, ST_KEY_FORMAT, ST_ENTROPY_TIMEOUT, ST_BUS_ERROR,
                             ST_ABORTED}))
      monitor_error($sformatf("ring %0d record with status 0x%02h, which this build never gives",
                              ring, rec_status));

    if (!rec_desc || job_desc_error) return;
    op = desc_op();
    rec_op = op;
    rec_flags = desc_flags();
    rec_words = (desc_bits_field() + 63) / 64;

    // Operand corners only where A, B and N all come from memory
    memory_operands = op inside {OP_MODMUL, OP_MODEXP_PUB, OP_MODINV} ||
        (op == OP_MODEXP_SEC && !rec_flags[FlagSlotExp]);
    if (!memory_operands || rec_status inside {ST_BUS_ERROR, ST_ABORTED}) return;
    have_a = operand(desc_addr(0), desc_len(0), a);
    have_b = op == OP_MODINV || operand(desc_addr(1), desc_len(1), b);
    have_n = operand(desc_addr(2), desc_len(2), n);
    if (!(have_a && have_b && have_n) || desc_len(2) == 0) return;
    rec_operands = 1;

    a_hex = bytes_to_hex(a);
    n_hex = bytes_to_hex(n);
    n_top = n;
    n_top[n_top.size()-1] = n_top[n_top.size()-1] & 8'hfe;
    rec_n_even = !n[n.size()-1][0];
    rec_base_zero = rpk_bn_num_bits(a_hex) == 0;
    rec_base_top = !rec_n_even && rpk_bn_cmp(a_hex, bytes_to_hex(n_top)) == 0;
    rec_base_range = rpk_bn_cmp(a_hex, n_hex) >= 0;
    if (op == OP_MODMUL) rec_b_range = rpk_bn_cmp(bytes_to_hex(b), n_hex) >= 0;
    if (op inside {OP_MODEXP_PUB, OP_MODEXP_SEC}) begin
      b_hex = bytes_to_hex(b);
      e_hex = rpk_bn_mask_bits(b_hex, desc_ebits());
      rec_exp_zero = rpk_bn_num_bits(e_hex) == 0;
      rec_exp_one = rpk_bn_cmp(e_hex, "1") == 0;
      recode(b, desc_ebits(), rec_negative, rec_carry);
      if (op == OP_MODEXP_PUB && !rec_n_even && rpk_bn_num_bits(n_hex) > 1) begin
        rec_rerun = rpk_bn_naf_rerun(a_hex, e_hex, n_hex) != 0;
        rec_shared = !rec_base_zero && rpk_bn_cmp(rpk_bn_gcd(a_hex, n_hex), "1") != 0;
      end
    end

    // Byte offsets, lengths and 4 KiB crossings of jobs that stored a result
    if (rec_status == ST_OK) begin
      for (int k = 0; k < 4; k++) begin
        if (k == 1 && op == OP_MODINV) continue;
        addr = desc_addr(k);
        offsets_seen[k][addr[3:0]] = 1'b1;
        if (&offsets_seen[k]) rec_offsets_done[k] = 1;
      end
      for (int k = 0; k < 3; k++) begin
        if (k == 1 && op == OP_MODINV) continue;
        if (desc_len(k) == 1) rec_len_one = 1;
        if (desc_len(k) == 512) rec_len_max = 1;
        if (desc_len(k) == 0) rec_len_zero = 1;
        if (crosses_page(desc_addr(k), desc_len(k))) rec_cross_in = 1;
      end
      if (crosses_page(desc_addr(3), desc_len(3))) rec_cross_out = 1;
    end
  endfunction

  function automatic void clear_events();
    rec_valid = 0;
    rec_desc = 0;
    rec_op = '0;
    rec_flags = '0;
    rec_words = 0;
    rec_fetch_error = 0;
    rec_operands = 0;
    rec_exp_zero = 0;
    rec_exp_one = 0;
    rec_base_zero = 0;
    rec_base_top = 0;
    rec_base_range = 0;
    rec_b_range = 0;
    rec_n_even = 0;
    rec_negative = 0;
    rec_carry = 0;
    rec_rerun = 0;
    rec_shared = 0;
    rec_len_one = 0;
    rec_len_max = 0;
    rec_len_zero = 0;
    rec_cross_in = 0;
    rec_cross_out = 0;
    foreach (rec_offsets_done[k]) rec_offsets_done[k] = 0;
    ev_record_error = 0;
    ev_abort_idle = 0;
    ev_abort_reads = 0;
    ev_abort_store = 0;
    ev_abort_four = 0;
    ev_abort_doorbell = 0;
    ev_doorbell_abort = 0;
    ev_commit_before = 0;
    ev_commit_at = 0;
    ev_commit_after = 0;
    ev_disable_job = 0;
    ev_all_work = 0;
    foreach (ev_reset[k]) ev_reset[k] = 0;
    ev_q_request_job = 0;
    ev_q_deny_job = 0;
    ev_q_deny_sweep = 0;
    ev_q_deny_record = 0;
    ev_q_accept = 0;
    ev_q_doorbell_request = 0;
    ev_q_accept_work = 0;
    ev_q_stop_work = 0;
    ev_starve_rsa = 0;
    ev_starve_sec = 0;
  endfunction

  function automatic void reset_state();
    for (int r = 0; r < NumRings; r++) begin
      desc_base[r] = 0;
      cpl_base[r] = 0;
      log2size[r] = 2;
      secure[r] = 0;
      prod[r] = 0;
      cons[r] = 0;
      prod_cycle[r] = 0;
      prod_idle[r] = 0;
    end
    reads.delete();
    aws.delete();
    bs.delete();
    w_first.delete();
    w_in_burst = 0;
    aw_waiting = 0;
    job_open = 0;
    job_mem.delete();
    q_run_seen = 0;
    fetch_since_run = 0;
    trng_wait = 0;
    prod_write = 0;
    prod_write_prev = 0;
    stopped_work = 0;
  endfunction

  // APB WRITES TO THE RING REGISTERS
  function automatic void apb_access();
    int ring;
    logic [5:0] offset;
    prod_write = 0;
    if (!(psel && penable && pready && pwrite && !pslverr)) return;
    if (paddr < RingBase || paddr >= RingBase + 12'h100) return;
    ring = int'(paddr[7:6]);
    offset = paddr[5:0];
    case (offset)
      RegDescLo: desc_base[ring] = {desc_base[ring][63:32], pwdata[31:6], 6'b0};
      RegDescHi: desc_base[ring] = {24'b0, pwdata[7:0], desc_base[ring][31:0]};
      RegCplLo: cpl_base[ring] = {cpl_base[ring][63:32], pwdata[31:4], 4'b0};
      RegCplHi: cpl_base[ring] = {24'b0, pwdata[7:0], cpl_base[ring][31:0]};
      RegSize: begin
        log2size[ring] = int'(pwdata[3:0]);
        prod[ring] = 0;
        cons[ring] = 0;
      end
      RegCtrl: begin
        secure[ring] = pwdata[1];
        if (!pwdata[0] && job_open && job_ring == ring) ev_disable_job = 1;
      end
      RegProd: begin
        prod_write = 1;
        prod_idle[ring] = !ring_has_work(ring) && !(job_open && job_ring == ring);
        prod[ring] = int'(pwdata[9:0]);
        prod_cycle[ring] = cycle;
        if (job_open && job_ring == ring && job_abort) ev_doorbell_abort = 1;
      end
      RegAbort: begin
        if (pwdata[0]) begin
          if (job_open && job_ring == ring) begin
            if (!job_abort) job_abort_cycle = cycle;
            job_abort = 1;
            if (reads.size() == MaxReads) ev_abort_reads = 1;
            if (job_store && !job_record_aw) begin
              if (store_open()) ev_abort_store = 1;
              else if (reads.size() == 0) job_abort_late = 1;
            end
            if (job_record_aw) ev_commit_after = 1;
          end else if (!ring_has_work(ring)) begin
            ev_abort_idle = 1;
          end
          if (ring_has_work(0) && ring_has_work(1) && ring_has_work(2) && ring_has_work(3))
            ev_abort_four = 1;
          if (prod_idle[ring] && cycle >= prod_cycle[ring] + 2 && cycle <= prod_cycle[ring] + 9)
            ev_abort_doorbell = 1;
        end
      end
      default: ;
    endcase
  endfunction

  // AXI READS
  function automatic void axi_reads();
    if (rvalid && rready && reads.size() != 0) begin
      read_t rd = reads[0];
      longint unsigned base = (rd.addr & ~64'hf) + 64'(16 * rd.beat);
      if (rd.descriptor) begin
        desc_bits[128*rd.beat+:128] = rdata;
        if (rresp != RespOkay) job_desc_error = 1;
      end else if (rresp == RespOkay) begin
        for (int i = 0; i < 16; i++) job_mem[base+64'(i)] = rdata[8*i+:8];
      end
      reads[0].beat++;
      if (rlast) reads.pop_front();
    end

    if (arvalid && arready) begin
      read_t rd;
      int ring = desc_ring(64'(araddr));
      rd.addr = 64'(araddr);
      rd.len = int'(arlen) + 1;
      rd.beat = 0;
      rd.descriptor = !job_open && ring >= 0 && arlen == 8'd3 && araddr[5:0] == 6'b0;
      if (rd.descriptor) begin
        job_open = 1;
        job_ring = ring;
        job_secure = secure[ring];
        job_desc = 1;
        job_desc_error = 0;
        job_mem.delete();
        job_abort = 0;
        job_store = 0;
        job_record_aw = 0;
        job_abort_late = 0;
        fetch_since_run = 1;
      end
      reads.push_back(rd);
    end
  endfunction

  // AXI WRITES
  function automatic void axi_writes();
    // Commit point: the first cycle with the record's AWVALID high
    if (awvalid && !aw_waiting) begin
      int ring = cpl_ring(64'(awaddr));
      if (ring >= 0 && awlen == 8'd0 && job_open && job_ring == ring) begin
        job_commit_cycle = cycle;
        if (job_abort && job_abort_cycle == cycle) ev_commit_at = 1;
      end
    end
    aw_waiting = awvalid && !awready;

    if (awvalid && awready) begin
      write_t wr;
      wr.addr = 64'(awaddr);
      wr.ring = cpl_ring(64'(awaddr));
      wr.record = wr.ring >= 0 && awlen == 8'd0;
      if (wr.record) begin
        // A record without a fetch ends a job stopped before its descriptor
        if (!job_open || job_ring != wr.ring) begin
          job_open = 1;
          job_ring = wr.ring;
          job_desc = 0;
          job_abort = 0;
          job_abort_late = 0;
        end
        job_record_aw = 1;
      end else if (job_open) begin
        job_store = 1;
      end
      aws.push_back(wr);
      bs.push_back(wr);
    end

    if (wvalid && wready) begin
      if (!w_in_burst) w_head = wdata;
      w_in_burst = !wlast;
      if (wlast) w_first.push_back(w_head);
    end

    while (aws.size() != 0 && w_first.size() != 0) begin
      write_t wr = aws.pop_front();
      logic [AxiDw-1:0] data = w_first.pop_front();
      if (wr.record) sample_record(wr.ring, data);
    end

    if (bvalid && bready && bs.size() != 0) begin
      write_t wr = bs.pop_front();
      if (wr.record) begin
        if (bresp != RespOkay) ev_record_error = 1;
        cons[wr.ring] = (cons[wr.ring] + 1) % (1 << log2size[wr.ring]);
        job_open = 0;
        job_mem.delete();
      end
    end
  endfunction

  // RESET, Q-CHANNEL AND TRNG
  function automatic void reset_fall();
    bit sweep = q_run_seen && !fetch_since_run && cycle < q_run_cycle + 64'(SweepCycles);
    reset_kind[ResetReads] = reads.size() != 0;
    reset_kind[ResetWrite] = bs.size() != 0 || w_in_burst || w_first.size() != 0;
    reset_kind[ResetKey] = km_req_prev;
    reset_kind[ResetSweep] = sweep;
    reset_kind[ResetStopped] = q_run_seen && !qacceptn_prev;
    reset_kind[ResetIdle] = !reset_kind[ResetReads] && !reset_kind[ResetWrite] &&
        !reset_kind[ResetKey] && !sweep && !reset_kind[ResetStopped] && !job_open;
  endfunction

  function automatic void power_events();
    logic [7:0] flags;
    if (!qreqn && qreqn_prev && job_open) ev_q_request_job = 1;
    if (qdeny && !qdeny_prev) begin
      if (job_open) ev_q_deny_job = 1;
      if (q_run_seen && !fetch_since_run && cycle < q_run_cycle + 64'(SweepCycles))
        ev_q_deny_sweep = 1;
      if (job_open && job_record_aw) ev_q_deny_record = 1;
    end
    if (!qacceptn && qacceptn_prev) ev_q_accept = 1;
    if (!qacceptn && qacceptn_prev && qactive && !psel) ev_q_accept_work = 1;

    // The answer comes one cycle after Q_REQUEST, the cycle of the last sample
    if (((qdeny && !qdeny_prev) || (!qacceptn && qacceptn_prev)) && prod_write_prev)
      ev_q_doorbell_request = 1;
    prod_write_prev = prod_write;

    if (!clock_on && !qacceptn && qactive) stopped_work++;
    else stopped_work = 0;
    if (stopped_work == StopCycles) ev_q_stop_work = 1;
    if (qacceptn && !qacceptn_prev && !q_run_seen) begin
      q_run_seen = 1;
      q_run_cycle = cycle;
    end
    qreqn_prev = qreqn;
    qdeny_prev = qdeny;
    qacceptn_prev = qacceptn;
    km_req_prev = km_req;

    if (trng_ready && !trng_valid) trng_wait++;
    else trng_wait = 0;
    flags = desc_flags();
    if (trng_wait == StarveCycles && job_open && job_desc && flags[FlagBlind]) begin
      if (desc_op() == OP_RSA_CRT_PRIV) ev_starve_rsa = 1;
      if (desc_op() == OP_MODEXP_SEC) ev_starve_sec = 1;
    end
  endfunction

  initial begin
    reset_state();
    foreach (offsets_seen[k]) offsets_seen[k] = '0;
    foreach (reset_kind[k]) reset_kind[k] = 0;
    clear_events();
  end

  always @(posedge clk) begin
    clear_events();
    if (!rst_n) begin
      if (rst_prev && rst_seen_high) reset_fall();
      reset_state();
      qreqn_prev = qreqn;
      qdeny_prev = qdeny;
      qacceptn_prev = qacceptn;
      km_req_prev = km_req;
    end else begin
      // First cycle after a reset: an APB setup phase must already be there
      if (!rst_prev && rst_seen_high) begin
        for (int k = 0; k < ResetKinds; k++) ev_reset[k] = reset_kind[k] && psel && !penable;
      end
      foreach (reset_kind[k]) if (!rst_prev) reset_kind[k] = 0;
      rst_seen_high = 1;
      apb_access();
      axi_reads();
      axi_writes();
      power_events();
      if (ring_has_work(0) && ring_has_work(1) && ring_has_work(2) && ring_has_work(3))
        ev_all_work = 1;
    end
    rst_prev = rst_n;
  end

  // STATUS CODES
  `RPK_COVER(status_ok, rec_valid && rec_status == ST_OK)
  `RPK_COVER(status_bad_opcode, rec_valid && rec_status == ST_BAD_OPCODE)
  `RPK_COVER(status_bad_size, rec_valid && rec_status == ST_BAD_SIZE)
  `RPK_COVER(status_bad_address, rec_valid && rec_status == ST_BAD_ADDRESS)
  `RPK_COVER(status_privilege, rec_valid && rec_status == ST_PRIVILEGE)
  `RPK_COVER(status_slot_empty, rec_valid && rec_status == ST_SLOT_EMPTY)
  `RPK_COVER(status_slot_mismatch, rec_valid && rec_status == ST_SLOT_MISMATCH)
  `RPK_COVER(status_bad_flags, rec_valid && rec_status == ST_BAD_FLAGS)
  `RPK_COVER(status_even_modulus, rec_valid && rec_status == ST_EVEN_MODULUS)
  `RPK_COVER(status_modulus_length, rec_valid && rec_status == ST_MODULUS_LENGTH)
  `RPK_COVER(status_operand_range, rec_valid && rec_status == ST_OPERAND_RANGE)
  `RPK_COVER(status_not_invertible, rec_valid && rec_status == ST_NOT_INVERTIBLE)
  `RPK_COVER(status_verify_fault, rec_valid && rec_status == ST_VERIFY_FAULT)
  `RPK_COVER(status_key_format, rec_valid && rec_status == ST_KEY_FORMAT)
  `RPK_COVER(status_entropy_timeout, rec_valid && rec_status == ST_ENTROPY_TIMEOUT)
  `RPK_COVER(status_bus_error, rec_valid && rec_status == ST_BUS_ERROR)
  `RPK_COVER(status_aborted, rec_valid && rec_status == ST_ABORTED)

  // OPCODES BY RING SECURITY
  `RPK_COVER(modmul_secure, rec_desc && rec_secure && rec_op == OP_MODMUL && rec_status == ST_OK)
  `RPK_COVER(modmul_nonsecure,
             rec_desc && !rec_secure && rec_op == OP_MODMUL && rec_status == ST_OK)
  `RPK_COVER(modexp_pub_secure,
             rec_desc && rec_secure && rec_op == OP_MODEXP_PUB && rec_status == ST_OK)
  `RPK_COVER(modexp_pub_nonsecure,
             rec_desc && !rec_secure && rec_op == OP_MODEXP_PUB && rec_status == ST_OK)
  `RPK_COVER(modinv_secure, rec_desc && rec_secure && rec_op == OP_MODINV && rec_status == ST_OK)
  `RPK_COVER(modinv_nonsecure,
             rec_desc && !rec_secure && rec_op == OP_MODINV && rec_status == ST_OK)
  `RPK_COVER(modexp_sec_secure, rec_desc && rec_secure && rec_op == OP_MODEXP_SEC &&
             !rec_flags[FlagSlotExp] && rec_status == ST_OK)
  `RPK_COVER(modexp_sec_nonsecure, rec_desc && !rec_secure && rec_op == OP_MODEXP_SEC &&
             !rec_flags[FlagSlotExp] && rec_status == ST_OK)
  `RPK_COVER(modexp_sec_slot_secure, rec_desc && rec_secure && rec_op == OP_MODEXP_SEC &&
             rec_flags[FlagSlotExp] && rec_status == ST_OK)
  `RPK_COVER(modexp_sec_slot_nonsecure, rec_desc && !rec_secure && rec_op == OP_MODEXP_SEC &&
             rec_flags[FlagSlotExp] && rec_status == ST_PRIVILEGE)
  `RPK_COVER(rsa_crt_priv_secure,
             rec_desc && rec_secure && rec_op == OP_RSA_CRT_PRIV && rec_status == ST_OK)
  `RPK_COVER(rsa_crt_priv_nonsecure,
             rec_desc && !rec_secure && rec_op == OP_RSA_CRT_PRIV && rec_status == ST_PRIVILEGE)
  `RPK_COVER(key_load_secure,
             rec_desc && rec_secure && rec_op == OP_KEY_LOAD && rec_status == ST_OK)
  `RPK_COVER(key_load_nonsecure,
             rec_desc && !rec_secure && rec_op == OP_KEY_LOAD && rec_status == ST_PRIVILEGE)
  `RPK_COVER(zeroize_secure, rec_desc && rec_secure && rec_op == OP_ZEROIZE && rec_status == ST_OK)
  `RPK_COVER(zeroize_nonsecure,
             rec_desc && !rec_secure && rec_op == OP_ZEROIZE && rec_status == ST_PRIVILEGE)

  // DECODE REJECTS BY RING SECURITY
  `RPK_COVER(reject_bad_opcode_secure, rec_desc && rec_secure && rec_status == ST_BAD_OPCODE)
  `RPK_COVER(reject_bad_opcode_nonsecure, rec_desc && !rec_secure && rec_status == ST_BAD_OPCODE)
  `RPK_COVER(reject_bad_flags_secure, rec_desc && rec_secure && rec_status == ST_BAD_FLAGS)
  `RPK_COVER(reject_bad_flags_nonsecure, rec_desc && !rec_secure && rec_status == ST_BAD_FLAGS)
  `RPK_COVER(reject_privilege_nonsecure, rec_desc && !rec_secure && rec_status == ST_PRIVILEGE)
  `RPK_COVER(reject_slot_empty_secure, rec_desc && rec_secure && rec_status == ST_SLOT_EMPTY)
  `RPK_COVER(reject_slot_mismatch_secure, rec_desc && rec_secure && rec_status == ST_SLOT_MISMATCH)
  `RPK_COVER(reject_bad_size_secure, rec_desc && rec_secure && rec_status == ST_BAD_SIZE)
  `RPK_COVER(reject_bad_size_nonsecure, rec_desc && !rec_secure && rec_status == ST_BAD_SIZE)
  `RPK_COVER(reject_bad_address_secure, rec_desc && rec_secure && rec_status == ST_BAD_ADDRESS)
  `RPK_COVER(reject_bad_address_nonsecure,
             rec_desc && !rec_secure && rec_status == ST_BAD_ADDRESS)

  // OPERAND CORNERS
  `RPK_COVER(pub_exp_zero,
             rec_operands && rec_op == OP_MODEXP_PUB && rec_status == ST_OK && rec_exp_zero)
  `RPK_COVER(pub_exp_one,
             rec_operands && rec_op == OP_MODEXP_PUB && rec_status == ST_OK && rec_exp_one)
  `RPK_COVER(pub_base_zero, rec_operands && rec_op == OP_MODEXP_PUB && rec_status == ST_OK &&
             rec_base_zero && !rec_exp_zero)
  `RPK_COVER(pub_zero_pow_zero, rec_operands && rec_op == OP_MODEXP_PUB && rec_status == ST_OK &&
             rec_base_zero && rec_exp_zero)
  `RPK_COVER(pub_base_n_minus_1,
             rec_operands && rec_op == OP_MODEXP_PUB && rec_status == ST_OK && rec_base_top)
  `RPK_COVER(pub_base_at_least_n, rec_operands && rec_op == OP_MODEXP_PUB &&
             rec_status == ST_OPERAND_RANGE && rec_base_range)
  `RPK_COVER(modmul_b_at_least_n, rec_operands && rec_op == OP_MODMUL &&
             rec_status == ST_OPERAND_RANGE && !rec_base_range && rec_b_range)
  `RPK_COVER(even_modulus, rec_operands && rec_status == ST_EVEN_MODULUS && rec_n_even)
  `RPK_COVER(one_word_modulus, rec_operands && rec_status == ST_OK && rec_words == 1)
  `RPK_COVER(sec_exp_zero,
             rec_operands && rec_op == OP_MODEXP_SEC && rec_status == ST_OK && rec_exp_zero)
  `RPK_COVER(sec_exp_one,
             rec_operands && rec_op == OP_MODEXP_SEC && rec_status == ST_OK && rec_exp_one)
  `RPK_COVER(sec_base_zero,
             rec_operands && rec_op == OP_MODEXP_SEC && rec_status == ST_OK && rec_base_zero)
  `RPK_COVER(sec_base_n_minus_1,
             rec_operands && rec_op == OP_MODEXP_SEC && rec_status == ST_OK && rec_base_top)
  `RPK_COVER(modinv_shared_factor,
             rec_operands && rec_op == OP_MODINV && rec_status == ST_NOT_INVERTIBLE)

  // SIGNED-DIGIT RECODING
  `RPK_COVER(pub_no_negative_digit, rec_operands && rec_op == OP_MODEXP_PUB &&
             rec_status == ST_OK && !rec_exp_zero && !rec_negative)
  `RPK_COVER(pub_negative_digits, rec_operands && rec_op == OP_MODEXP_PUB &&
             rec_status == ST_OK && rec_negative && !rec_rerun)
  `RPK_COVER(pub_recode_carry,
             rec_operands && rec_op == OP_MODEXP_PUB && rec_status == ST_OK && rec_carry)
  `RPK_COVER(pub_rerun_shared_factor, rec_operands && rec_op == OP_MODEXP_PUB &&
             rec_status == ST_OK && rec_rerun && rec_shared)
  `RPK_COVER(pub_rerun_base_zero, rec_operands && rec_op == OP_MODEXP_PUB &&
             rec_status == ST_OK && rec_rerun && rec_base_zero)

  // PUBLIC OPCODES AT EACH SIZE OF THE SIZED TESTS
  `define RPK_COVER_SIZE(op, code, s) \
    `RPK_COVER(op``_s``s, rec_desc && rec_op == code && rec_status == ST_OK && rec_words == s)
  `RPK_COVER_SIZE(modmul, OP_MODMUL, 1)
  `RPK_COVER_SIZE(modmul, OP_MODMUL, 2)
  `RPK_COVER_SIZE(modmul, OP_MODMUL, 3)
  `RPK_COVER_SIZE(modmul, OP_MODMUL, 5)
  `RPK_COVER_SIZE(modmul, OP_MODMUL, 16)
  `RPK_COVER_SIZE(modmul, OP_MODMUL, 24)
  `RPK_COVER_SIZE(modmul, OP_MODMUL, 32)
  `RPK_COVER_SIZE(modmul, OP_MODMUL, 48)
  `RPK_COVER_SIZE(modmul, OP_MODMUL, 63)
  `RPK_COVER_SIZE(modmul, OP_MODMUL, 64)
  `RPK_COVER_SIZE(modexp_pub, OP_MODEXP_PUB, 1)
  `RPK_COVER_SIZE(modexp_pub, OP_MODEXP_PUB, 2)
  `RPK_COVER_SIZE(modexp_pub, OP_MODEXP_PUB, 3)
  `RPK_COVER_SIZE(modexp_pub, OP_MODEXP_PUB, 5)
  `RPK_COVER_SIZE(modexp_pub, OP_MODEXP_PUB, 16)
  `RPK_COVER_SIZE(modexp_pub, OP_MODEXP_PUB, 24)
  `RPK_COVER_SIZE(modexp_pub, OP_MODEXP_PUB, 32)
  `RPK_COVER_SIZE(modexp_pub, OP_MODEXP_PUB, 48)
  `RPK_COVER_SIZE(modexp_pub, OP_MODEXP_PUB, 63)
  `RPK_COVER_SIZE(modexp_pub, OP_MODEXP_PUB, 64)
  `RPK_COVER_SIZE(modinv, OP_MODINV, 1)
  `RPK_COVER_SIZE(modinv, OP_MODINV, 2)
  `RPK_COVER_SIZE(modinv, OP_MODINV, 3)
  `RPK_COVER_SIZE(modinv, OP_MODINV, 5)
  `RPK_COVER_SIZE(modinv, OP_MODINV, 16)
  `RPK_COVER_SIZE(modinv, OP_MODINV, 24)
  `RPK_COVER_SIZE(modinv, OP_MODINV, 32)
  `RPK_COVER_SIZE(modinv, OP_MODINV, 48)
  `RPK_COVER_SIZE(modinv, OP_MODINV, 63)
  `RPK_COVER_SIZE(modinv, OP_MODINV, 64)

  // SECRET JOBS AND KEYS
  `RPK_COVER(rsa_blind_verify, rec_desc && rec_op == OP_RSA_CRT_PRIV && rec_status == ST_OK &&
             rec_flags[FlagBlind] && rec_flags[FlagVerify])
  `RPK_COVER(sec_slot_blind, rec_desc && rec_op == OP_MODEXP_SEC && rec_status == ST_OK &&
             rec_flags[FlagSlotExp] && rec_flags[FlagBlind])
  `RPK_COVER(key_load_rsa,
             rec_desc && rec_op == OP_KEY_LOAD && rec_status == ST_OK && !rec_flags[FlagKeyExp])
  `RPK_COVER(key_load_exp,
             rec_desc && rec_op == OP_KEY_LOAD && rec_status == ST_OK && rec_flags[FlagKeyExp])
  `RPK_COVER(key_load_aborted, rec_desc && rec_op == OP_KEY_LOAD && rec_status == ST_ABORTED)
  `RPK_COVER(zeroize_all,
             rec_desc && rec_op == OP_ZEROIZE && rec_status == ST_OK && rec_flags[FlagAll])
  `RPK_COVER(zeroize_aborted, rec_desc && rec_op == OP_ZEROIZE && rec_status == ST_ABORTED)
  `RPK_COVER(trng_starve_rsa_blind, ev_starve_rsa)
  `RPK_COVER(trng_starve_sec_blind, ev_starve_sec)

  // DMA
  `RPK_COVER(offsets_all_a, rec_offsets_done[0])
  `RPK_COVER(offsets_all_b, rec_offsets_done[1])
  `RPK_COVER(offsets_all_n, rec_offsets_done[2])
  `RPK_COVER(offsets_all_out, rec_offsets_done[3])
  `RPK_COVER(operand_length_one, rec_len_one)
  `RPK_COVER(operand_length_512, rec_len_max)
  `RPK_COVER(operand_length_zero, rec_len_zero)
  `RPK_COVER(operand_4k_crossing, rec_cross_in)
  `RPK_COVER(output_4k_crossing, rec_cross_out)
  `RPK_COVER(bus_error_fetch_slverr, rec_valid && rec_status == ST_BUS_ERROR && rec_fetch_error &&
             rec_bus_resp == RespSlverr)
  `RPK_COVER(bus_error_fetch_decerr, rec_valid && rec_status == ST_BUS_ERROR && rec_fetch_error &&
             rec_bus_resp == RespDecerr)
  `RPK_COVER(bus_error_load_slverr, rec_desc && rec_status == ST_BUS_ERROR && !rec_fetch_error &&
             !rec_bus_write && rec_bus_resp == RespSlverr)
  `RPK_COVER(bus_error_load_decerr, rec_desc && rec_status == ST_BUS_ERROR && !rec_fetch_error &&
             !rec_bus_write && rec_bus_resp == RespDecerr)
  `RPK_COVER(bus_error_store_slverr,
             rec_desc && rec_status == ST_BUS_ERROR && rec_bus_write && rec_bus_resp == RespSlverr)
  `RPK_COVER(bus_error_store_decerr,
             rec_desc && rec_status == ST_BUS_ERROR && rec_bus_write && rec_bus_resp == RespDecerr)
  `RPK_COVER(record_write_error, ev_record_error)

  // ABORT
  `RPK_COVER(abort_idle_ring, ev_abort_idle)
  `RPK_COVER(abort_reads_8, ev_abort_reads)
  `RPK_COVER(abort_store, ev_abort_store)
  `RPK_COVER(abort_commit_before, ev_commit_before)
  `RPK_COVER(abort_commit_at, ev_commit_at)
  `RPK_COVER(abort_commit_after, ev_commit_after)
  `RPK_COVER(abort_four_rings_busy, ev_abort_four)
  `RPK_COVER(abort_after_doorbell, ev_abort_doorbell)
  `RPK_COVER(doorbell_during_abort, ev_doorbell_abort)

  // RINGS
  `RPK_COVER(ring_phase0_4, rec_valid && rec_log2size == 2 && !rec_phase)
  `RPK_COVER(ring_phase0_1024, rec_valid && rec_log2size == 10 && !rec_phase)
  `RPK_COVER(ring_above_4g, rec_valid && rec_above_4g)
  `RPK_COVER(all_rings_work, ev_all_work)
  `RPK_COVER(disable_during_job, ev_disable_job)

  // RESET, FOLLOWED BY AN APB ACCESS IN THE FIRST CYCLE AFTER IT
  `RPK_COVER(reset_reads, ev_reset[ResetReads])
  `RPK_COVER(reset_write, ev_reset[ResetWrite])
  `RPK_COVER(reset_key_load, ev_reset[ResetKey])
  `RPK_COVER(reset_sweep, ev_reset[ResetSweep])
  `RPK_COVER(reset_stopped, ev_reset[ResetStopped])
  `RPK_COVER(reset_idle, ev_reset[ResetIdle])

  // Q-CHANNEL
  `RPK_COVER(qch_request_job, ev_q_request_job)
  `RPK_COVER(qch_deny_job, ev_q_deny_job)
  `RPK_COVER(qch_deny_sweep, ev_q_deny_sweep)
  `RPK_COVER(qch_deny_record, ev_q_deny_record)
  `RPK_COVER(qch_accept, ev_q_accept)
  `RPK_COVER(qch_doorbell_request, ev_q_doorbell_request)
  `RPK_COVER(qch_accept_work, ev_q_accept_work)
  `RPK_COVER(qch_clock_stop_work, ev_q_stop_work)

endmodule

`undef RPK_COVER_SIZE
`undef RPK_COVER
