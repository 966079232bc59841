// Unit testbench for the scratchpad against a word-array model.
module rpk_spad_tb;
  import rpk_pkg::*;

  localparam int unsigned SpadWords = 1 << SpadAw;
  localparam int unsigned HalfWords = 1 << HalfAw;
  localparam int unsigned FullSweep = 1024;
  localparam int unsigned SlotSweep = 128;
  localparam int unsigned Watchdog = 400_000;

  /* verilator lint_off PROCASSINIT */  // the clock starts low at time 0
  logic clk = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always #5 clk = ~clk;

  rpk_spad_if #(.Aw(HalfAw)) dma_port ();
  rpk_spad_if #(.Aw(SpadAw)) seq_port ();
  rpk_sweep_if sweep ();

  logic             km_req;
  logic             km_ready;
  logic             km_valid;
  logic [WordW-1:0] km_data;
  logic             km_last;

  rpk_spad u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .dma_port(dma_port.responder),
      .seq_port(seq_port.responder),
      .sweep   (sweep.spad),
      .km_req  (km_req),
      .km_valid(km_valid),
      .km_ready(km_ready),
      .km_data (km_data),
      .km_last (km_last)
  );

  // DRIVE AND SAMPLE
  /* verilator lint_off UNUSEDSIGNAL */  // clocking-block signals look unused to Verilator
  /* verilator lint_off UNDRIVEN */  // and clocking-block samples look undriven
  logic                dma_req;
  logic                dma_we;
  logic   [HalfAw-1:0] dma_addr;
  logic   [ WordW-1:0] dma_wdata;
  logic                seq_req;
  logic                seq_we;
  logic   [SpadAw-1:0] seq_addr;
  logic   [ WordW-1:0] seq_wdata;
  logic                sweep_req;
  sweep_e              sweep_kind;
  logic   [ SlotW-1:0] sweep_slot;
  logic                key_valid;
  logic   [HalfAw-1:0] key_addr;
  logic   [ WordW-1:0] key_data;
  logic                key_ready;

  assign dma_port.req   = dma_req;
  assign dma_port.we    = dma_we;
  assign dma_port.addr  = dma_addr;
  assign dma_port.wdata = dma_wdata;
  assign seq_port.req   = seq_req;
  assign seq_port.we    = seq_we;
  assign seq_port.addr  = seq_addr;
  assign seq_port.wdata = seq_wdata;
  assign sweep.req      = sweep_req;
  assign sweep.kind     = sweep_kind;
  assign sweep.slot     = sweep_slot;
  assign key_ready      = u_dut.key_write_ready;

  initial begin
    force u_dut.key_write_valid = key_valid;
    force u_dut.key_write_addr = key_addr;
    force u_dut.key_write_data = key_data;
  end

  clocking cb @(posedge clk);
    default input #1step output #1;
    output rst_n;
    output dma_req, dma_we, dma_addr, dma_wdata;
    output seq_req, seq_we, seq_addr, seq_wdata;
    output sweep_req, sweep_kind, sweep_slot;
    output key_valid, key_addr, key_data;
    input key_ready;
    input dma_gnt = dma_port.gnt, dma_rvalid = dma_port.rvalid, dma_rdata = dma_port.rdata;
    input seq_gnt = seq_port.gnt, seq_rvalid = seq_port.rvalid, seq_rdata = seq_port.rdata;
    input sweep_busy = sweep.busy, sweep_boot_done = sweep.boot_done;
    input km_req, km_ready;
  endclocking
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct {
    bit               req;
    bit               we;
    int unsigned      addr;   // scratchpad word address
    logic [WordW-1:0] wdata;
  } access_t;

  typedef struct {
    longint unsigned  due;
    int unsigned      addr;
    logic [WordW-1:0] data;
  } expect_t;

  // MODEL
  logic            [WordW-1:0] model                [SpadWords];
  expect_t                     dma_expect           [        $];
  expect_t                     seq_expect           [        $];
  access_t                     dma_now;
  access_t                     seq_now;
  bit                          sweep_now;
  bit                          key_now;
  int unsigned                 key_addr_now;
  logic            [WordW-1:0] key_data_now;
  sweep_e                      sweep_kind_now;
  int unsigned                 sweep_slot_now;
  longint unsigned             cycle;
  int unsigned                 errors;
  int unsigned                 dma_reads;
  int unsigned                 seq_reads;
  int unsigned                 dma_writes;
  int unsigned                 seq_writes;
  int unsigned                 dma_refused;
  int unsigned                 seq_refused;
  int unsigned                 vault_writes_dropped;

  localparam logic [15:0] KeyTag = 16'hc0de;  // top bits of every planted key word

  function automatic void fail(string what);
    errors++;
    $error("spad_tb: cycle %0d: %s", cycle, what);
  endfunction

  function automatic void clear_model(int unsigned first, int unsigned count);
    for (int unsigned a = first; a < first + count; a++) model[a] = '0;
  endfunction

  // A sweep request in cycle t lands after the grants of cycle t.
  function automatic void apply_sweep(sweep_e kind, int unsigned slot);
    case (kind)
      SWEEP_WORK: clear_model(0, HalfWords);
      SWEEP_SLOT: clear_model(HalfWords + slot * SlotWords, SlotWords);
      default:    clear_model(HalfWords, HalfWords);
    endcase
  endfunction

  // Checks the cycle that has just ended against the model.
  task automatic observe();
    bit same_bank;

    if (cb.km_req || cb.km_ready) fail("key-manager port open");

    // Read data
    // Before the first reset edge the read pipeline holds random state.
    if (cycle > 1 && cb.dma_rvalid) begin
      if (dma_expect.size() == 0) fail("DMA rvalid with no read");
      else begin
        expect_t e = dma_expect.pop_front();
        if (e.due != cycle) fail($sformatf("DMA read of %0d returned late or early", e.addr));
        if (cb.dma_rdata !== e.data)
          fail($sformatf("DMA read %0d: got %h, expected %h", e.addr, cb.dma_rdata, e.data));
        if (cb.dma_rdata[WordW-1-:16] == KeyTag) fail("key word on the DMA port");
      end
    end else if (dma_expect.size() != 0 && dma_expect[0].due <= cycle) fail("DMA rvalid missing");

    if (cycle > 1 && cb.seq_rvalid) begin
      if (seq_expect.size() == 0) fail("sequencer rvalid with no read");
      else begin
        expect_t e = seq_expect.pop_front();
        if (e.due != cycle) fail($sformatf("sequencer read of %0d returned late or early", e.addr));
        if (cb.seq_rdata !== e.data)
          fail($sformatf("sequencer read %0d: got %h, expected %h", e.addr, cb.seq_rdata, e.data));
      end
    end else if (seq_expect.size() != 0 && seq_expect[0].due <= cycle)
      fail("sequencer rvalid missing");

    // Grants
    if (cb.dma_gnt && !dma_now.req) fail("DMA grant without request");
    if (cb.seq_gnt && !seq_now.req) fail("sequencer grant without request");
    same_bank = dma_now.req && seq_now.req && seq_now.addr < HalfWords
        && (seq_now.addr & 1) == (dma_now.addr & 1);
    if (cb.dma_gnt && same_bank) fail("DMA granted over the sequencer");
    if (cb.sweep_busy && (cb.dma_gnt || cb.seq_gnt)) begin
      if (!cb.sweep_boot_done) fail("grant during the reset sweep");
    end
    if (!cb.sweep_busy && seq_now.req && !cb.seq_gnt) fail("sequencer refused with no sweep");
    if (!cb.sweep_busy && dma_now.req && !same_bank && !cb.dma_gnt)
      fail("DMA refused with no sweep and no conflict");

    if (seq_now.req && !cb.seq_gnt) seq_refused++;
    if (dma_now.req && !cb.dma_gnt) dma_refused++;

    // Reads see the model before this cycle's writes; grants never put a
    // read and a write on one bank in one cycle.
    if (cb.seq_gnt && !seq_now.we) begin
      seq_expect.push_back('{cycle + longint'(PortReadLat), seq_now.addr, model[seq_now.addr]});
      seq_reads++;
    end
    if (cb.dma_gnt && !dma_now.we) begin
      dma_expect.push_back('{cycle + longint'(PortReadLat), dma_now.addr, model[dma_now.addr]});
      dma_reads++;
    end
    if (cb.seq_gnt && seq_now.we) begin
      if (seq_now.addr < HalfWords) begin
        model[seq_now.addr] = seq_now.wdata;
        seq_writes++;
      end else vault_writes_dropped++;
    end
    if (cb.dma_gnt && dma_now.we) begin
      model[dma_now.addr] = dma_now.wdata;
      dma_writes++;
    end

    if (key_now && cb.key_ready) model[HalfWords+key_addr_now] = key_data_now;
    if (key_now && !cb.key_ready && !cb.sweep_busy) fail("key write refused with no sweep");
    if (!key_now && cb.key_ready) fail("key write ready with no key word");

    if (sweep_now) begin
      if (cb.sweep_busy) fail("sweep requested while busy");
      else apply_sweep(sweep_kind_now, sweep_slot_now);
    end
  endtask

  // Drives the next cycle.
  task automatic drive(access_t dma_next, access_t seq_next, bit sweep_next, sweep_e kind,
                       int unsigned slot);
    dma_now = dma_next;
    seq_now = seq_next;
    sweep_now = sweep_next;
    sweep_kind_now = kind;
    sweep_slot_now = slot;
    key_now = 1'b0;
    cb.key_valid <= 1'b0;
    cb.dma_req <= dma_next.req;
    cb.dma_we <= dma_next.we;
    cb.dma_addr <= HalfAw'(dma_next.addr);
    cb.dma_wdata <= dma_next.wdata;
    cb.seq_req <= seq_next.req;
    cb.seq_we <= seq_next.we;
    cb.seq_addr <= SpadAw'(seq_next.addr);
    cb.seq_wdata <= seq_next.wdata;
    cb.sweep_req <= sweep_next;
    cb.sweep_kind <= kind;
    cb.sweep_slot <= SlotW'(slot);
  endtask

  task automatic step(access_t dma_next, access_t seq_next, bit sweep_next = 1'b0,
                      sweep_e kind = SWEEP_WORK, int unsigned slot = 0);
    drive(dma_next, seq_next, sweep_next, kind, slot);
    @(cb);
    cycle++;
    if (cycle > longint'(Watchdog)) $fatal(1, "spad_tb: watchdog expired at cycle %0d", cycle);
    observe();
  endtask

  function automatic access_t idle();
    access_t a;
    a = '{req: 1'b0, we: 1'b0, addr: 0, wdata: '0};
    return a;
  endfunction

  // Key words enter through the vault write port, which is forced from here
  // because KEY_LOAD does not drive it yet.
  task automatic plant_keys(int unsigned seed);
    for (int unsigned a = 0; a < HalfWords; a++) begin
      logic [WordW-1:0] word;
      word = {KeyTag, 16'(a), 32'(seed) * 32'h9e37_79b1 + 32'(a)};
      do begin
        drive(idle(), idle(), 1'b0, SWEEP_WORK, 0);
        key_now = 1'b1;
        key_addr_now = a;
        key_data_now = word;
        cb.key_valid <= 1'b1;
        cb.key_addr  <= HalfAw'(a);
        cb.key_data  <= word;
        @(cb);
        cycle++;
        if (cycle > longint'(Watchdog)) $fatal(1, "spad_tb: watchdog expired at cycle %0d", cycle);
        observe();
      end while (!cb.key_ready);
    end
  endtask

  function automatic access_t random_access(int unsigned space, int unsigned percent_busy,
                                            bit allow_vault_write);
    access_t a;
    a.req  = ($urandom_range(99) < percent_busy);
    a.addr = $urandom_range(space - 1);
    a.we   = $urandom_range(1) == 1;
    if (a.addr >= HalfWords && !allow_vault_write) a.we = 1'b0;
    a.wdata = {$urandom(), $urandom()};
    a.wdata[WordW-1-:16] = 16'h5a5a;
    return a;
  endfunction

  // Runs until every read has returned.
  task automatic drain();
    while (dma_expect.size() != 0 || seq_expect.size() != 0) step(idle(), idle());
  endtask

  // Reads granted before the reset never return, except one whose rvalid
  // falls in the first reset cycle.
  task automatic apply_reset(int unsigned length);
    cb.rst_n <= 1'b0;
    for (int unsigned i = 0; i < length; i++) begin
      step(idle(), idle());
      if (cb.dma_gnt || cb.seq_gnt) fail("grant in reset");
      dma_expect.delete();
      seq_expect.delete();
    end
    clear_model(0, SpadWords);
    cb.rst_n <= 1'b1;
  endtask

  // Sends a request on every port in the first cycle after reset, then
  // counts the reset sweep.
  task automatic boot();
    int unsigned busy_cycles;
    access_t     dma_try;
    access_t     seq_try;

    dma_try = '{req: 1'b1, we: 1'b1, addr: 5, wdata: 64'h1};
    seq_try = '{req: 1'b1, we: 1'b0, addr: 7, wdata: '0};
    busy_cycles = 0;
    step(dma_try, seq_try);
    if (!cb.sweep_busy) fail("reset sweep not running after reset");
    if (cb.dma_gnt || cb.seq_gnt) fail("grant in the first cycle after reset");
    busy_cycles++;
    while (cb.sweep_busy) begin
      step(dma_try, seq_try);
      if (cb.sweep_busy) busy_cycles++;
      if (busy_cycles > FullSweep + 8) begin
        fail("reset sweep does not end");
        break;
      end
    end
    if (busy_cycles != FullSweep) fail($sformatf("reset sweep took %0d cycles", busy_cycles));
    if (!cb.sweep_boot_done) fail("boot_done low after the reset sweep");
    drain();
  endtask

  // Reads every word of the scratchpad through the sequencer and the
  // working half through the DMA.
  task automatic read_all();
    for (int unsigned a = 0; a < SpadWords; a++) begin
      access_t rd;
      rd = '{req: 1'b1, we: 1'b0, addr: a, wdata: '0};
      do step(idle(), rd); while (!cb.seq_gnt);
    end
    for (int unsigned a = 0; a < HalfWords; a++) begin
      access_t rd;
      rd = '{req: 1'b1, we: 1'b0, addr: a, wdata: '0};
      do step(rd, idle()); while (!cb.dma_gnt);
    end
    drain();
  endtask

  task automatic random_traffic(int unsigned cycles, int unsigned percent_busy, bit with_sweeps,
                                bit allow_vault_write);
    for (int unsigned i = 0; i < cycles; i++) begin
      access_t     dma_next;
      access_t     seq_next;
      bit          sweep_next;
      sweep_e      kind;
      int unsigned slot;

      dma_next = random_access(HalfWords, percent_busy, 1'b0);
      seq_next = random_access(SpadWords, percent_busy, allow_vault_write);
      sweep_next = with_sweeps && !cb.sweep_busy && !sweep_now && $urandom_range(999) == 0;
      kind = sweep_e'($urandom_range(2));
      slot = $urandom_range(NumSlots - 1);
      step(dma_next, seq_next, sweep_next, kind, slot);
    end
    drain();
  endtask

  // Times one sweep of each kind from an idle scratchpad.
  task automatic timed_sweep(sweep_e kind, int unsigned slot, int unsigned expected);
    int unsigned busy_cycles;
    busy_cycles = 0;
    step(idle(), idle(), 1'b1, kind, slot);
    step(idle(), idle());
    while (cb.sweep_busy) begin
      busy_cycles++;
      step(idle(), idle());
      if (busy_cycles > FullSweep + 8) break;
    end
    if (busy_cycles != expected)
      fail($sformatf("sweep %s took %0d cycles, expected %0d", kind.name(), busy_cycles, expected));
  endtask

  // TEST SEQUENCE
  initial begin
    int unsigned seed;
    bit          vault_write_test;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    vault_write_test = $test$plusargs("spad_vault_write_test");
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    km_valid = 1'b0;
    km_data = '0;
    km_last = 1'b0;

    // Defined values before the first clocking drive, so that the checker
    // sees reset from the first edge.
    /* verilator lint_off MULTIDRIVENPROC */  // also driven through the clocking block
    rst_n = 1'b0;
    key_valid = 1'b0;
    key_addr = '0;
    key_data = '0;
    /* verilator lint_on MULTIDRIVENPROC */
    dma_now = idle();
    seq_now = idle();

    apply_reset(4);
    boot();
    read_all();
    $display("spad_tb: reset sweep and read-back done at cycle %0d", cycle);

    plant_keys(seed);
    random_traffic(20_000, 70, 1'b0, vault_write_test);
    read_all();
    $display("spad_tb: random traffic done at cycle %0d", cycle);

    timed_sweep(SWEEP_SLOT, 5, SlotSweep);
    timed_sweep(SWEEP_WORK, 0, FullSweep);
    plant_keys(seed + 1);
    timed_sweep(SWEEP_ALL, 0, FullSweep);
    plant_keys(seed + 2);
    timed_sweep(SWEEP_SLOT, 0, SlotSweep);
    timed_sweep(SWEEP_SLOT, 7, SlotSweep);
    read_all();
    $display("spad_tb: timed sweeps done at cycle %0d", cycle);

    plant_keys(seed + 3);
    random_traffic(40_000, 90, 1'b1, vault_write_test);
    read_all();
    $display("spad_tb: traffic with sweeps done at cycle %0d", cycle);

    // Reset in mid-traffic, with reads in flight
    for (int unsigned i = 0; i < 50; i++) begin
      step(random_access(HalfWords, 90, 1'b0), random_access(SpadWords, 90, 1'b0));
    end
    apply_reset(3);
    boot();
    read_all();
    $display("spad_tb: reset in mid-traffic done at cycle %0d", cycle);

    // Reset during a sweep
    plant_keys(seed + 4);
    step(idle(), idle(), 1'b1, SWEEP_ALL, 0);
    for (int unsigned i = 0; i < 300; i++) step(idle(), random_access(HalfWords, 50, 1'b0));
    apply_reset(2);
    boot();
    read_all();

    if (vault_write_test && vault_writes_dropped == 0) fail("no vault write was attempted");

    $display(
        "spad_tb: seed %0d, %0d cycles, reads %0d DMA %0d sequencer, writes %0d DMA %0d sequencer, refused %0d DMA %0d sequencer, vault writes dropped %0d",
        seed, cycle, dma_reads, seq_reads, dma_writes, seq_writes, dma_refused, seq_refused,
        vault_writes_dropped);
    if (errors == 0) $display("spad_tb: PASS");
    else $display("spad_tb: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
