// Unit testbench for the DMA against a byte-level memory model and a scratchpad model.
module rpk_dma_tb;
  import rpk_pkg::*;

  localparam int unsigned HalfWords = 1 << HalfAw;
  localparam longint unsigned Watchdog = 4_000_000;
  localparam logic [AxiAw-1:0] LoadRegion = 40'h00_1234_0000;
  localparam logic [AxiAw-1:0] StoreRegion = 40'hc0_0000_0000;
  localparam logic [AxiAw-1:0] RecordRegion = 40'h20_0000_0000;
  localparam logic [AxiAw-1:0] FetchRegion = 40'h05_0000_0000;
  localparam int unsigned StoreSource = 1024;  // stores read words from here up
  localparam int unsigned LoadSlotWords = 128;
  localparam int unsigned DescW = 512;

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  rpk_dma_if ctl ();
  rpk_spad_if #(.Aw(HalfAw)) spad ();

  logic [AxiIdW-1:0] awid;
  logic [AxiAw-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [AxiDw-1:0] wdata;
  logic [AxiSw-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AxiIdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AxiIdW-1:0] arid;
  logic [AxiAw-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [AxiIdW-1:0] rid;
  logic [AxiDw-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  rpk_dma u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl          (ctl.dma),
      .spad         (spad.requester),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock (awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock (arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready)
  );

  rpk_dma_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awlock (awlock),
      .awcache(awcache),
      .awprot (awprot),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arlock (arlock),
      .arcache(arcache),
      .arprot (arprot),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  function automatic void fail(string what);
    errors++;
    $error("dma_tb @%0d: %s", cycle, what);
  endfunction

  // SCRATCHPAD MODEL
  logic [WordW-1:0] spad_mem[HalfWords];
  int unsigned spad_writers[HalfWords];  // LOADs in flight that may write the word
  int unsigned gnt_pct = 80;
  logic gnt_roll;
  logic read_valid_1;
  logic read_valid_2;
  logic [WordW-1:0] read_data_1;
  logic [WordW-1:0] read_data_2;

  assign spad.gnt = spad.req && gnt_roll;
  assign spad.rvalid = read_valid_2;
  assign spad.rdata = read_data_2;

  always @(posedge clk) begin
    gnt_roll <= ($urandom_range(99) < gnt_pct);
    if (!rst_n) begin
      read_valid_1 <= 1'b0;
      read_valid_2 <= 1'b0;
    end else begin
      read_valid_1 <= spad.req && spad.gnt && !spad.we;
      read_data_1  <= spad_mem[spad.addr];
      read_valid_2 <= read_valid_1;
      read_data_2  <= read_data_1;
      if (spad.req && spad.gnt && spad.we) begin
        if (spad_writers[spad.addr] == 0)
          fail($sformatf("scratchpad write to word %0d outside every LOAD", spad.addr));
        spad_mem[spad.addr] = spad.wdata;
      end
    end
  end

  // EXPECTATIONS
  class expect_c;
    dma_op_e op;
    logic [AxiAw-1:0] addr;
    int unsigned len;
    int unsigned base;
    int unsigned words;
    bit err;
    bit err_write;
    logic [1:0] resp;
    bit aborted;  // outcome undefined, only the done pulse is checked
    bit desc_seen;
    logic [DescW-1:0] desc;
    logic [WordW-1:0] load_words[$];
    byte unsigned store_bytes[$];
    byte unsigned guard_low[$];
    byte unsigned guard_high[$];
    logic [127:0] record;
    int unsigned rises_at_accept;
  endclass

  expect_c expected[$];
  int unsigned record_rises = 0;
  int unsigned done_count = 0;
  int unsigned accept_count = 0;

  function automatic int unsigned beats_of(logic [AxiAw-1:0] addr, int unsigned len);
    if (len == 0) return 0;
    return ((addr[3:0] + len - 1) >> 4) + 1;
  endfunction

  function automatic void expect_errors(expect_c e, int unsigned beats, bit write);
    logic [AxiAw-1:0] line;
    line = {e.addr[AxiAw-1:4], 4'h0};
    e.err = 0;
    e.err_write = 0;
    e.resp = RespOkay;
    for (int unsigned k = 0; k < beats; k++) begin
      if (u_mem.line_resp(line + 16 * k) != RespOkay) begin
        e.err = 1;
        e.err_write = write;
        e.resp = u_mem.error_resp;
      end
    end
  endfunction

  // Byte i of a big-endian operand of len bytes is bit-byte len-1-i of the value.
  function automatic expect_c make_expect(dma_cmd_t c);
    expect_c e = new();
    e.op = c.op;
    e.addr = c.addr;
    e.len = c.len;
    e.base = c.base;
    e.words = c.words;
    e.aborted = 0;
    e.desc_seen = 0;
    unique case (c.op)
      DMA_FETCH: begin
        for (int k = 0; k < 64; k++) e.desc[8*k+:8] = u_mem.peek(c.addr + k);
        expect_errors(e, 4, 0);
      end
      DMA_LOAD: begin
        for (int unsigned w = 0; w < c.words; w++) begin
          logic [WordW-1:0] value;
          value = '0;
          for (int unsigned k = 0; k < 8; k++) begin
            int unsigned position;
            position = 8 * w + k;
            if (position < c.len) value[8*k+:8] = u_mem.peek(c.addr + c.len - 1 - position);
          end
          e.load_words.push_back(value);
        end
        for (int unsigned w = 0; w < c.words; w++) spad_writers[c.base+w]++;
        expect_errors(e, beats_of(c.addr, c.len), 0);
      end
      DMA_STORE: begin
        for (int unsigned i = 0; i < c.len; i++) begin
          int unsigned position;
          logic [WordW-1:0] word;
          position = c.len - 1 - i;
          word = spad_mem[c.base+position/8];
          e.store_bytes.push_back(word[8*(position%8)+:8]);
        end
        for (int k = 16; k > 0; k--) e.guard_low.push_back(u_mem.peek(c.addr - k));
        for (int k = 0; k < 16; k++) e.guard_high.push_back(u_mem.peek(c.addr + c.len + k));
        expect_errors(e, beats_of(c.addr, c.len), 1);
      end
      DMA_RECORD: begin
        e.record = c.record;
        expect_errors(e, 1, 1);
      end
      default: ;
    endcase
    return e;
  endfunction

  function automatic void check_done(expect_c e);
    if (e.op == DMA_LOAD) begin
      for (int unsigned w = 0; w < e.words; w++) spad_writers[e.base+w]--;
    end
    if (e.aborted) return;
    if (ctl.err !== e.err || (e.err && (ctl.err_write !== e.err_write || ctl.err_resp !== e.resp)))
      fail($sformatf(
           "%s at %h: err %0d write %0d resp %0d, expected %0d %0d %0d",
           e.op.name(),
           e.addr,
           ctl.err,
           ctl.err_write,
           ctl.err_resp,
           e.err,
           e.err_write,
           e.resp
           ));
    unique case (e.op)
      DMA_FETCH:
      if (!e.desc_seen) fail($sformatf("FETCH at %h done without its descriptor", e.addr));
      DMA_LOAD: begin
        if (e.err) return;
        for (int unsigned w = 0; w < e.words; w++) begin
          if (spad_mem[e.base+w] !== e.load_words[w])
            fail($sformatf(
                 "LOAD %h len %0d word %0d: %h, expected %h",
                 e.addr,
                 e.len,
                 w,
                 spad_mem[e.base+w],
                 e.load_words[w]
                 ));
        end
      end
      DMA_STORE: begin
        if (e.err) return;
        for (int unsigned i = 0; i < e.len; i++) begin
          if (u_mem.peek(e.addr + i) != e.store_bytes[i])
            fail($sformatf(
                 "STORE %h len %0d byte %0d: %h, expected %h",
                 e.addr,
                 e.len,
                 i,
                 u_mem.peek(
                     e.addr + i
                 ),
                 e.store_bytes[i]
                 ));
        end
        for (int k = 0; k < 16; k++) begin
          if (u_mem.peek(
                  e.addr - 16 + k
              ) != e.guard_low[k] || u_mem.peek(
                  e.addr + e.len + k
              ) != e.guard_high[k])
            fail($sformatf("STORE %h len %0d wrote outside its bytes", e.addr, e.len));
        end
      end
      DMA_RECORD: begin
        if (record_rises <= e.rises_at_accept) fail("RECORD done without record_issued");
        if (e.err) return;
        for (int k = 0; k < 16; k++) begin
          if (u_mem.peek(e.addr + k) != e.record[8*k+:8])
            fail($sformatf("RECORD %h byte %0d", e.addr, k));
        end
      end
      default: ;
    endcase
  endfunction

  // RESET
  // No channel may start or accept a transfer while the DMA is in reset.
  always @(posedge clk) begin
    if (!rst_n && (arvalid || awvalid || wvalid || rready || bready))
      fail("a valid or ready output high in reset");
  end

  // COMPLETION MONITOR
  bit record_aw_seen = 0;
  longint unsigned last_w_cycle = 0;
  always @(posedge clk) if (wvalid && wready) last_w_cycle <= cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ctl.desc_valid) begin
        if (expected.size() == 0 || expected[0].op != DMA_FETCH)
          fail("desc_valid without a FETCH at the head");
        else begin
          expected[0].desc_seen = 1;
          if (!expected[0].aborted && ctl.desc_data !== expected[0].desc)
            fail($sformatf("FETCH at %h: descriptor mismatch", expected[0].addr));
        end
      end
      if (ctl.done) begin
        if (expected.size() == 0) fail("done without a command");
        else check_done(expected.pop_front());
        done_count++;
      end

      // commit point
      if (ctl.record_issued && !record_aw_seen) begin
        if (!(awvalid && awaddr[AxiAw-1:32] == RecordRegion[AxiAw-1:32]))
          fail("record_issued raised without the RECORD AW");
        record_rises++;
      end
      if (ctl.cmd_valid && ctl.cmd_ready) record_aw_seen <= 1'b0;
      else if (ctl.record_issued) record_aw_seen <= 1'b1;
      if (ctl.cmd_valid && ctl.cmd_ready) accept_count++;
    end
  end

  // HOST DRIVER
  task automatic send(dma_cmd_t c);
    expect_c e;
    @(negedge clk);
    ctl.cmd = c;
    ctl.cmd_valid = 1'b1;
    e = make_expect(c);
    do @(posedge clk); while (!ctl.cmd_ready);
    e.rises_at_accept = record_rises;
    expected.push_back(e);
    @(negedge clk);
    ctl.cmd_valid = 1'b0;
  endtask

  function automatic dma_cmd_t command(dma_op_e op, logic [AxiAw-1:0] addr, int unsigned len,
                                       int unsigned base, int unsigned words);
    dma_cmd_t c;
    c = '0;
    c.op = op;
    c.nonsecure = u_mem.expected_prot[1];
    c.addr = addr;
    c.len = 16'(len);
    c.base = HalfAw'(base);
    c.words = LenW'(words);
    return c;
  endfunction

  task automatic drain(string test);
    longint unsigned start = cycle;
    while (expected.size() != 0 || !ctl.idle) begin
      @(posedge clk);
      if (cycle - start > 200_000) begin
        fail($sformatf("%s: not idle after 200,000 cycles, %0d commands open", test, expected.size()
             ));
        $finish;
      end
    end
    repeat (4) @(posedge clk);
    if (!u_mem.empty()) fail($sformatf("%s: memory still has open transactions", test));
  endtask

  function automatic int unsigned words_of(int unsigned len);
    return (len + 7) / 8;
  endfunction

  // A LOAD into one of eight scratchpad slots, so up to eight in flight never share a word.
  int unsigned load_slot = 0;
  task automatic load(logic [AxiAw-1:0] addr, int unsigned len, int unsigned extra);
    int unsigned words;
    int unsigned base;
    words = words_of(len) + extra;
    if (words > 64) words = 64;
    base = (load_slot % 8) * LoadSlotWords + $urandom_range(LoadSlotWords - words);
    load_slot++;
    send(command(DMA_LOAD, addr, len, base, words));
  endtask

  task automatic store(logic [AxiAw-1:0] addr, int unsigned len);
    int unsigned base;
    base = StoreSource + $urandom_range(HalfWords - StoreSource - words_of(len));
    send(command(DMA_STORE, addr, len, base, 0));
  endtask

  int unsigned store_page = 0;
  function automatic logic [AxiAw-1:0] store_target(int unsigned back);
    // every other page, so that queued stores never touch each other's guard bytes
    store_page += 2;
    return StoreRegion + AxiAw'(store_page) * 40'h1000 + 40'h1000 - AxiAw'(back);
  endfunction

  int unsigned load_page = 0;
  function automatic logic [AxiAw-1:0] load_source(int unsigned back);
    load_page++;
    return LoadRegion + AxiAw'(load_page) * 40'h1000 + 40'h1000 - AxiAw'(back);
  endfunction

  task automatic fetch(logic [AxiAw-1:0] addr);
    send(command(DMA_FETCH, addr, 0, 0, 0));
  endtask

  int unsigned record_index = 0;
  task automatic record();
    dma_cmd_t c;
    c = command(DMA_RECORD, RecordRegion + AxiAw'(16 * record_index), 0, 0, 0);
    c.record = {$urandom, $urandom, $urandom, $urandom};
    record_index++;
    send(c);
  endtask

  task automatic memory_timing(int unsigned ready_pct, int unsigned lat_min, int unsigned lat_max);
    u_mem.ar_ready_pct = ready_pct;
    u_mem.aw_ready_pct = ready_pct;
    u_mem.w_ready_pct  = ready_pct;
    u_mem.r_valid_pct  = ready_pct;
    u_mem.b_valid_pct  = ready_pct;
    u_mem.latency_min  = lat_min;
    u_mem.latency_max  = lat_max;
  endtask

  task automatic clear_errors();
    u_mem.error_lo = '1;
    u_mem.error_hi = '0;
  endtask

  task automatic report(string test, int unsigned errors_before);
    if (errors == errors_before && u_mem.errors == 0) $display("RESULT PASS dma_%s", test);
    else $display("RESULT FAIL dma_%s", test);
  endtask

  // TESTS
  task automatic test_fetch();
    for (int k = 0; k < 16; k++) fetch(FetchRegion + AxiAw'(64 * $urandom_range(4095)));
    fetch(FetchRegion + 40'h0fc0);  // last descriptor of a page
    drain("fetch");
  endtask

  task automatic test_load_lengths();
    for (int unsigned len = 0; len <= 512; len++) begin
      load(load_source(16 * $urandom_range(64) + (len * 7) % 16), len, len % 3);
    end
    for (int unsigned offset = 0; offset < 16; offset++) begin
      for (int unsigned len = 1; len <= 24; len++) load(load_source(256 - offset), len, 0);
      for (int unsigned len = 500; len <= 512; len++) load(load_source(2048 - offset), len, 0);
    end
    drain("load_lengths");
  endtask

  task automatic test_store_lengths();
    for (int unsigned len = 1; len <= 512; len++) begin
      store(store_target(1024 + 16 * $urandom_range(64) - (len * 7) % 16), len);
    end
    for (int unsigned offset = 0; offset < 16; offset++) begin
      for (int unsigned len = 1; len <= 24; len++) store(store_target(1024 - offset), len);
      for (int unsigned len = 500; len <= 512; len++) store(store_target(2048 - offset), len);
    end
    drain("store_lengths");
  endtask

  // Every start from 1 to 48 bytes below a 4 KiB boundary, with a full-size operand.
  task automatic test_page_crossing();
    for (int unsigned back = 1; back <= 48; back++) begin
      load(load_source(back), 512, 0);
      load(load_source(back + 256), 300, 2);
    end
    for (int unsigned back = 1; back <= 48; back++) begin
      store(store_target(back), 512);
      store(store_target(back + 256), 300);
    end
    drain("page_crossing");
  endtask

  task automatic test_queued_loads();
    memory_timing(90, 150, 200);
    u_mem.ar_open_max = 0;
    load(load_source(3), 512, 0);
    load(load_source(700), 512, 0);
    load(load_source(1500), 512, 0);
    load(load_source(9), 400, 0);
    drain("queued_loads");
    if (u_mem.ar_open_max != 8)
      fail($sformatf("queued loads reached %0d open reads, expected 8", u_mem.ar_open_max));
    memory_timing(70, 2, 20);
  endtask

  task automatic test_errors();
    logic [AxiAw-1:0] addr;
    for (int k = 0; k < 8; k++) begin
      u_mem.error_resp = (k % 2) ? RespDecerr : RespSlverr;

      addr = FetchRegion + AxiAw'(64 * (100 + k));
      u_mem.error_lo = addr + AxiAw'(16 * (k % 4));
      u_mem.error_hi = u_mem.error_lo;
      fetch(addr);
      drain("errors");

      addr = load_source(1000);
      u_mem.error_lo = {addr[AxiAw-1:4], 4'h0} + AxiAw'(16 * (3 * k));
      u_mem.error_hi = u_mem.error_lo + 16 * k;
      load(addr, 400, 1);
      drain("errors");

      addr = store_target(1000);
      u_mem.error_lo = {addr[AxiAw-1:4], 4'h0} + AxiAw'(16 * (3 * k + 2));
      u_mem.error_hi = u_mem.error_lo;
      store(addr, 450);
      drain("errors");

      u_mem.error_lo = RecordRegion + AxiAw'(16 * record_index);
      u_mem.error_hi = u_mem.error_lo;
      record();
      drain("errors");
    end

    // An error in the middle command of a queue must mark that command alone.
    memory_timing(90, 60, 100);
    addr = load_source(900);
    u_mem.error_resp = RespSlverr;
    u_mem.error_lo = {addr[AxiAw-1:4], 4'h0} + 40'h40;
    u_mem.error_hi = u_mem.error_lo;
    load(load_source(800), 512, 0);
    load(addr, 512, 0);
    load(load_source(700), 512, 0);
    drain("errors");
    addr = store_target(900);
    u_mem.error_resp = RespDecerr;
    u_mem.error_lo = {addr[AxiAw-1:4], 4'h0} + 40'h100;
    u_mem.error_hi = u_mem.error_lo;
    store(addr, 512);
    store(store_target(800), 512);
    drain("errors");
    memory_timing(70, 2, 20);
    clear_errors();
  endtask

  task automatic test_records();
    for (int k = 0; k < 8; k++) begin
      store(store_target(200 + k), 100 + k);
      record();
    end
    drain("records");
  endtask

  task automatic test_abort_reads();
    memory_timing(90, 150, 200);
    u_mem.ar_open_max = 0;
    fetch(FetchRegion + 40'h1000);
    load(load_source(5), 512, 0);
    load(load_source(700), 512, 0);
    load(load_source(1300), 512, 0);
    fork
      begin
        longint unsigned start = cycle;
        while (u_mem.ar_open < 8 && cycle - start < 20_000) @(posedge clk);
      end
    join
    if (u_mem.ar_open != 8)
      fail($sformatf("abort_reads: only %0d reads open previous_errors abort", u_mem.ar_open));
    foreach (expected[k]) expected[k].aborted = 1;
    @(negedge clk);
    ctl.abort = 1'b1;
    @(posedge clk);
    while (!ctl.idle || expected.size() != 0) begin
      @(posedge clk);
      if (ctl.cmd_ready) fail("cmd_ready high during abort");
    end
    @(negedge clk);
    ctl.abort = 1'b0;
    if (!u_mem.empty()) fail("abort_reads: transactions open after idle");
    memory_timing(70, 2, 20);
    load(load_source(77), 333, 3);
    drain("abort_reads");
  endtask

  task automatic test_abort_store();
    logic [AxiAw-1:0] addr;
    byte unsigned old_bytes[$];
    int unsigned base;
    int unsigned zero_before;
    memory_timing(30, 20, 60);
    u_mem.w_ready_pct = 15;
    u_mem.aw_ready_pct = 5;
    u_mem.aw_waits_for_w = 1'b1;
    addr = store_target(600) + 7;
    for (int k = -16; k < 528; k++) old_bytes.push_back(u_mem.peek(addr + k));
    zero_before = u_mem.zero_strobe_beats;
    store(addr, 512);
    begin
      longint unsigned start = cycle;
      do
      @(posedge clk);
      while (!(awvalid && !awready && u_mem.write_queue.size() > 0) && cycle - start < 20_000);
    end
    if (!(awvalid && !awready)) fail("abort_store: no AW waiting at the abort");
    foreach (expected[k]) expected[k].aborted = 1;
    @(negedge clk);
    ctl.abort = 1'b1;
    while (!ctl.idle || expected.size() != 0) @(posedge clk);
    @(negedge clk);
    ctl.abort = 1'b0;
    if (!u_mem.empty()) fail("abort_store: transactions open after idle");
    if (u_mem.zero_strobe_beats == zero_before) fail("abort_store: no zero-strobe beat was sent");
    // Every byte is either old or new, and nothing outside the operand changed.
    for (int k = -16; k < 528; k++) begin
      byte unsigned now;
      now = u_mem.peek(addr + k);
      if ((k < 0 || k >= 512) && now != old_bytes[k+16])
        fail($sformatf("abort_store: byte %0d outside changed", k));
    end
    u_mem.aw_waits_for_w = 1'b0;
    memory_timing(70, 2, 20);
    store(store_target(300), 257);
    record();
    drain("abort_store");
  endtask

  // ABORT SWEEP
  int unsigned aborts_with_work = 0;

  // Abort whatever is open and wait until the DMA is idle again.
  task automatic abort_open(string test);
    longint unsigned start;
    foreach (expected[k]) expected[k].aborted = 1;
    @(negedge clk);
    if (!ctl.idle) aborts_with_work++;
    ctl.abort = 1'b1;
    start = cycle;
    @(posedge clk);
    while (!ctl.idle || expected.size() != 0) begin
      @(posedge clk);
      if (ctl.cmd_ready) fail($sformatf("%s: cmd_ready high during abort", test));
      if (cycle - start > 100_000) begin
        fail($sformatf("%s: abort not finished after 100,000 cycles", test));
        $finish;
      end
    end
    @(negedge clk);
    ctl.abort = 1'b0;
    if (!u_mem.empty()) fail($sformatf("%s: transactions open after the abort", test));
  endtask

  // A read group (FETCH and two LOADs) and a write group (STORE and RECORD)
  // are each aborted 0 to span-1 cycles after their last command was
  // accepted, so that the abort meets every phase of both sides. A clean
  // LOAD, STORE and RECORD after every abort must be exact.
  task automatic test_abort_sweep(int unsigned span);
    int unsigned zero_before;
    zero_before = u_mem.zero_strobe_beats;
    aborts_with_work = 0;
    for (int unsigned delay = 0; delay < span; delay++) begin
      memory_timing($urandom_range(100, 30), $urandom_range(10), $urandom_range(60, 10));
      gnt_pct = $urandom_range(100, 30);
      u_mem.aw_waits_for_w = 1'($urandom_range(1));

      fetch(FetchRegion + AxiAw'(64 * $urandom_range(4095)));
      load(load_source($urandom_range(4095, 1)), $urandom_range(512), $urandom_range(3));
      load(load_source($urandom_range(4095, 1)), $urandom_range(512, 1), 0);
      repeat (delay) @(posedge clk);
      abort_open("abort_sweep");

      store(store_target($urandom_range(4095, 1)), $urandom_range(512, 1));
      record();
      repeat (delay) @(posedge clk);
      abort_open("abort_sweep");

      load(load_source($urandom_range(4095, 1)), $urandom_range(512, 1), $urandom_range(3));
      store(store_target($urandom_range(4095, 1)), $urandom_range(512, 1));
      record();
      drain("abort_sweep");
    end
    // Most aborts must meet open work, and some must owe W beats.
    $display("abort_sweep: %0d of %0d aborts met open work, %0d zero-strobe beats",
             aborts_with_work, 2 * span, u_mem.zero_strobe_beats - zero_before);
    if (aborts_with_work < span) fail("abort_sweep: too few aborts met open work");
    if (u_mem.zero_strobe_beats == zero_before) fail("abort_sweep: no zero-strobe beat was sent");
    u_mem.aw_waits_for_w = 1'b0;
    memory_timing(70, 2, 20);
    gnt_pct = 80;
  endtask

  // The memory model sees the same reset and drops what it holds.
  task automatic pulse_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    // Commands open at the reset end without a done pulse.
    done_count += expected.size();
    expected.delete();
    foreach (spad_writers[k]) spad_writers[k] = 0;
    // Release just after an edge so that the next command is valid in the
    // first cycle out of reset.
    @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic test_reset();
    int unsigned w_mark;
    memory_timing(70, 30, 60);
    load(load_source(11), 512, 0);
    repeat (40) @(posedge clk);
    pulse_reset();
    load(load_source(13), 200, 1);
    drain("reset");

    u_mem.w_ready_pct = 30;
    w_mark = u_mem.w_beats;
    store(store_target(500), 512);
    while (u_mem.w_beats < w_mark + 5) @(posedge clk);
    pulse_reset();
    store(store_target(300), 129);
    record();
    drain("reset");
    memory_timing(70, 2, 20);
  endtask

  // A 512-byte stream must keep up one beat every two cycles with an always-ready memory.
  task automatic test_throughput();
    longint unsigned first_beat;
    longint unsigned last_beat;
    memory_timing(100, 2, 2);
    gnt_pct = 100;
    load(load_source(4096 - 1024), 512, 0);
    wait (rvalid && rready);
    first_beat = cycle;
    drain("throughput");
    last_beat = cycle - 4;
    $display("throughput: LOAD of 32 beats in %0d cycles from the first R beat to done",
             last_beat - first_beat);
    if (last_beat - first_beat > 2 * 32 + 8)
      fail($sformatf("LOAD of 32 beats took %0d cycles from the first beat", last_beat - first_beat
           ));
    store(store_target(2048), 512);
    wait (wvalid && wready);
    first_beat = cycle;
    drain("throughput");
    $display("throughput: STORE of 32 beats in %0d cycles from the first to the last W beat",
             last_w_cycle - first_beat);
    if (last_w_cycle - first_beat > 2 * 32 + 8)
      fail($sformatf(
           "STORE of 32 beats took %0d cycles from the first beat", last_w_cycle - first_beat));
    memory_timing(70, 2, 20);
    gnt_pct = 80;
  endtask

  task automatic test_random(int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned pick;
      pick = $urandom_range(9);
      if (k % 50 == 0)
        memory_timing($urandom_range(100, 20), $urandom_range(10), $urandom_range(80, 10));
      gnt_pct = $urandom_range(100, 30);
      u_mem.expected_prot = {1'b0, 1'($urandom_range(1)), 1'b0};
      if (pick < 4)
        load(load_source($urandom_range(4095, 1)), $urandom_range(512), $urandom_range(3));
      else if (pick < 7) store(store_target($urandom_range(4095, 1)), $urandom_range(512, 1));
      else if (pick < 8) fetch(FetchRegion + AxiAw'(64 * $urandom_range(1 << 20)));
      else record();
      // The port carries one security level per command, so drain previous_errors it changes.
      drain("random");
    end
    u_mem.expected_prot = 3'b000;
    memory_timing(70, 2, 20);
    gnt_pct = 80;
  endtask

  // queued commands of mixed kinds with no drain in between
  task automatic test_mixed_queue(int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned pick;
      pick = $urandom_range(9);
      if (pick < 4)
        load(load_source($urandom_range(4095, 1)), $urandom_range(512), $urandom_range(3));
      else if (pick < 7) store(store_target($urandom_range(4095, 1)), $urandom_range(512, 1));
      else if (pick < 8) fetch(FetchRegion + AxiAw'(64 * $urandom_range(1 << 20)));
      else record();
    end
    drain("mixed_queue");
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    int unsigned previous_errors;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    ctl.cmd = '0;
    ctl.cmd_valid = 1'b0;
    ctl.abort = 1'b0;
    foreach (spad_mem[k]) spad_mem[k] = {$urandom, $urandom};
    foreach (spad_writers[k]) spad_writers[k] = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    previous_errors = errors;
    test_fetch();
    report("fetch", previous_errors);
    previous_errors = errors;
    test_load_lengths();
    report("load_lengths", previous_errors);
    previous_errors = errors;
    test_store_lengths();
    report("store_lengths", previous_errors);
    previous_errors = errors;
    test_page_crossing();
    report("page_crossing", previous_errors);
    previous_errors = errors;
    test_queued_loads();
    report("queued_loads", previous_errors);
    previous_errors = errors;
    test_errors();
    report("errors", previous_errors);
    previous_errors = errors;
    test_records();
    report("records", previous_errors);
    previous_errors = errors;
    test_abort_reads();
    report("abort_reads", previous_errors);
    previous_errors = errors;
    test_abort_store();
    report("abort_store", previous_errors);
    previous_errors = errors;
    test_reset();
    report("reset", previous_errors);
    previous_errors = errors;
    test_throughput();
    report("throughput", previous_errors);
    previous_errors = errors;
    test_random(300);
    report("random", previous_errors);
    previous_errors = errors;
    test_mixed_queue(200);
    report("mixed_queue", previous_errors);
    previous_errors = errors;
    test_abort_sweep(120);
    report("abort_sweep", previous_errors);

    if (errors == 0 && u_mem.errors == 0 && done_count == accept_count)
      $display("RESULT PASS dma_unit");
    else
      $display(
          "RESULT FAIL dma_unit (%0d testbench errors, %0d memory errors)", errors, u_mem.errors
      );
    $finish;
  end

  initial begin
    wait (cycle > Watchdog);
    $display("RESULT FAIL dma_unit (watchdog at %0d cycles)", Watchdog);
    $finish;
  end

endmodule
