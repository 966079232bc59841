// Byte-addressed AXI4 subordinate with random latency, backpressure and error windows.
module rpk_dma_axi_mem
  import rpk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [AxiIdW-1:0] awid,
    input  logic [ AxiAw-1:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic [       2:0] awsize,
    input  logic [       1:0] awburst,
    input  logic              awlock,
    input  logic [       3:0] awcache,
    input  logic [       2:0] awprot,
    input  logic              awvalid,
    output logic              awready,

    input  logic [AxiDw-1:0] wdata,
    input  logic [AxiSw-1:0] wstrb,
    input  logic             wlast,
    input  logic             wvalid,
    output logic             wready,

    output logic [AxiIdW-1:0] bid,
    output logic [       1:0] bresp,
    output logic              bvalid,
    input  logic              bready,

    input  logic [AxiIdW-1:0] arid,
    input  logic [ AxiAw-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    input  logic              arlock,
    input  logic [       3:0] arcache,
    input  logic [       2:0] arprot,
    input  logic              arvalid,
    output logic              arready,

    output logic [AxiIdW-1:0] rid,
    output logic [ AxiDw-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast,
    output logic              rvalid,
    input  logic              rready
);

  // SETTINGS
  // Percentages are chances per cycle. The testbench changes them between tests.
  int unsigned ar_ready_pct = 70;
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct = 70;
  int unsigned r_valid_pct = 80;
  int unsigned b_valid_pct = 80;
  int unsigned latency_min = 2;
  int unsigned latency_max = 20;
  bit aw_waits_for_w = 1'b0;  // AWREADY only once W data of the burst has arrived
  logic [2:0] expected_prot = 3'b000;

  // Lines (16-byte addresses) in [error_lo, error_hi] answer with error_resp.
  logic [AxiAw-1:0] error_lo = '1;
  logic [AxiAw-1:0] error_hi = '0;
  logic [1:0] error_resp = RespSlverr;

  // STATISTICS
  int unsigned errors = 0;
  int unsigned ar_open = 0;
  int unsigned ar_open_max = 0;
  int unsigned aw_open = 0;
  int unsigned aw_open_max = 0;
  int unsigned zero_strobe_beats = 0;
  int unsigned w_beats = 0;

  // MEMORY
  byte unsigned mem[logic [AxiAw-1:0]];

  function automatic byte unsigned background(logic [AxiAw-1:0] addr);
    logic [AxiAw-1:0] mixed;
    mixed = addr * 40'd2654435761;
    return byte'(mixed[15:8] ^ addr[7:0] ^ addr[19:12]);
  endfunction

  function automatic byte unsigned peek(logic [AxiAw-1:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return background(addr);
  endfunction

  function automatic void poke(logic [AxiAw-1:0] addr, byte unsigned value);
    mem[addr] = value;
  endfunction

  function automatic logic [1:0] line_resp(logic [AxiAw-1:0] addr);
    logic [AxiAw-1:0] line;
    line = {addr[AxiAw-1:4], 4'h0};
    if (line >= error_lo && line <= error_hi) return error_resp;
    return RespOkay;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("axi_mem: %s", what);
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic void check_address(string channel, logic [AxiAw-1:0] addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst, logic lock,
                                        logic [3:0] cache, logic [2:0] prot, logic [AxiIdW-1:0] id);
    if (addr[3:0] != 4'h0) fail($sformatf("%s address %h not beat aligned", channel, addr));
    if (len > 8'd15) fail($sformatf("%s burst of %0d beats", channel, len + 1));
    if ((addr[11:0] + ((len + 1) << 4)) > 4096)
      fail($sformatf("%s burst at %h crosses 4 KiB", channel, addr));
    if (size != 3'b100 || burst != 2'b01 || lock || cache != 4'b0010 || id != '0)
      fail($sformatf(
           "%s attributes size %0d burst %0d lock %0d cache %h id %0d",
           channel,
           size,
           burst,
           lock,
           cache,
           id
           ));
    if (prot != expected_prot)
      fail($sformatf("%s prot %b, expected %b", channel, prot, expected_prot));
  endfunction

  // READ CHANNEL
  typedef struct {
    logic [AxiAw-1:0] addr;
    int unsigned beats;
    longint unsigned ready_at;
  } burst_t;

  burst_t read_queue[$];
  burst_t write_queue[$];
  longint unsigned cycle = 0;
  int unsigned read_beat = 0;

  typedef struct {
    logic [AxiDw-1:0] data;
    logic [AxiSw-1:0] strb;
    logic last;
  } wbeat_t;

  wbeat_t wbeats[$];

  typedef struct {
    logic [1:0] resp;
    longint unsigned ready_at;
  } bresp_t;

  bresp_t responses[$];

  function automatic longint unsigned due();
    return cycle + longint'($urandom_range(latency_max, latency_min));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      read_queue.delete();
      write_queue.delete();
      wbeats.delete();
      responses.delete();
      read_beat = 0;
      ar_open   = 0;
      aw_open   = 0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      // address and data accepted in the cycle that ends here
      if (arvalid && arready) begin
        burst_t b;
        check_address("AR", araddr, arlen, arsize, arburst, arlock, arcache, arprot, arid);
        b.addr = araddr;
        b.beats = arlen + 1;
        b.ready_at = due();
        read_queue.push_back(b);
        ar_open++;
        if (ar_open > ar_open_max) ar_open_max = ar_open;
        if (ar_open > 8) fail("more than eight reads open");
      end
      if (awvalid && awready) begin
        burst_t b;
        check_address("AW", awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awid);
        b.addr = awaddr;
        b.beats = awlen + 1;
        b.ready_at = 0;
        write_queue.push_back(b);
        aw_open++;
        if (aw_open > aw_open_max) aw_open_max = aw_open;
        if (aw_open > 8) fail("more than eight writes open");
      end
      if (wvalid && wready) begin
        wbeat_t w;
        w.data = wdata;
        w.strb = wstrb;
        w.last = wlast;
        wbeats.push_back(w);
        w_beats++;
        if (wstrb == '0) zero_strobe_beats++;
      end
      if (rvalid && rready) begin
        read_beat++;
        if (rlast) begin
          void'(read_queue.pop_front());
          read_beat = 0;
          ar_open--;
        end
      end
      if (bvalid && bready) begin
        void'(responses.pop_front());
        aw_open--;
      end

      // Complete a write burst once all of its beats are here.
      if (write_queue.size() != 0 && wbeats.size() >= write_queue[0].beats) begin
        burst_t b;
        bresp_t r;
        b = write_queue.pop_front();
        r.resp = RespOkay;
        for (int unsigned k = 0; k < b.beats; k++) begin
          if (line_resp(b.addr + 16 * k) != RespOkay && r.resp == RespOkay)
            r.resp = line_resp(b.addr + 16 * k);
        end
        for (int unsigned k = 0; k < b.beats; k++) begin
          wbeat_t w;
          w = wbeats.pop_front();
          if (w.last != (k == b.beats - 1))
            fail($sformatf("WLAST %0d on beat %0d of %0d at %h", w.last, k, b.beats, b.addr));
          if (r.resp == RespOkay) begin
            for (int n = 0; n < AxiSw; n++) begin
              if (w.strb[n]) poke(b.addr + 16 * k + n, w.data[8*n+:8]);
            end
          end
        end
        r.ready_at = due();
        responses.push_back(r);
      end

      // READY SIGNALS
      arready <= chance(ar_ready_pct);
      wready  <= chance(w_ready_pct);
      awready <= chance(aw_ready_pct) && (!aw_waits_for_w || wbeats.size() > 0 || wvalid);

      // R CHANNEL
      if (!rvalid || rready) begin
        rvalid <= 1'b0;
        if (read_queue.size() != 0 && read_queue[0].ready_at <= cycle && chance(r_valid_pct)) begin
          logic [AxiAw-1:0] beat_addr;
          beat_addr = read_queue[0].addr + 16 * read_beat;
          for (int n = 0; n < AxiSw; n++) rdata[8*n+:8] <= peek(beat_addr + n);
          rresp  <= line_resp(beat_addr);
          rlast  <= (read_beat == read_queue[0].beats - 1);
          rvalid <= 1'b1;
        end
      end

      // B CHANNEL
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        if (responses.size() != 0 && responses[0].ready_at <= cycle && chance(b_valid_pct)) begin
          bresp  <= responses[0].resp;
          bvalid <= 1'b1;
        end
      end
    end
  end

  assign bid = '0;
  assign rid = '0;

  // OPEN TRANSACTIONS
  function automatic bit empty();
    return read_queue.size() == 0 && write_queue.size() == 0 && wbeats.size() == 0
        && responses.size() == 0 && !rvalid && !bvalid;
  endfunction

endmodule
