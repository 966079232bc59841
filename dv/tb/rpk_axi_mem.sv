module rpk_axi_mem
  import rpk_pkg::*;
  import rpk_tb_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input longint unsigned cycle,

    input  logic [AxiIdW-1:0] s_axi_awid,
    input  logic [ AxiAw-1:0] s_axi_awaddr,
    input  logic [       7:0] s_axi_awlen,
    input  logic [       2:0] s_axi_awsize,
    input  logic [       1:0] s_axi_awburst,
    input  logic              s_axi_awlock,
    input  logic [       3:0] s_axi_awcache,
    input  logic [       2:0] s_axi_awprot,
    input  logic              s_axi_awvalid,
    output logic              s_axi_awready,

    input  logic [AxiDw-1:0] s_axi_wdata,
    input  logic [AxiSw-1:0] s_axi_wstrb,
    input  logic             s_axi_wlast,
    input  logic             s_axi_wvalid,
    output logic             s_axi_wready,

    output logic [AxiIdW-1:0] s_axi_bid,
    output logic [       1:0] s_axi_bresp,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready,

    input  logic [AxiIdW-1:0] s_axi_arid,
    input  logic [ AxiAw-1:0] s_axi_araddr,
    input  logic [       7:0] s_axi_arlen,
    input  logic [       2:0] s_axi_arsize,
    input  logic [       1:0] s_axi_arburst,
    input  logic              s_axi_arlock,
    input  logic [       3:0] s_axi_arcache,
    input  logic [       2:0] s_axi_arprot,
    input  logic              s_axi_arvalid,
    output logic              s_axi_arready,

    output logic [AxiIdW-1:0] s_axi_rid,
    output logic [ AxiDw-1:0] s_axi_rdata,
    output logic [       1:0] s_axi_rresp,
    output logic              s_axi_rlast,
    output logic              s_axi_rvalid,
    input  logic              s_axi_rready
);

  /* verilator lint_off BLKSEQ */  // model state is updated in order inside one clocked process
  /* verilator lint_off PROCASSINIT */  // models are not reset with the DUT and start from declared values

  localparam int unsigned BeatBytes = AxiDw / 8;
  localparam longint unsigned BeatMask = 64'(BeatBytes - 1);
  localparam longint unsigned PageMask = 64'hfff;

  // TYPES
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned due;   // first cycle the first beat may be presented
  } read_burst_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    logic [1:0]      resp;
  } write_burst_t;

  typedef struct {
    logic [AxiDw-1:0] data;
    logic [AxiSw-1:0] strb;
    logic             last;
    longint unsigned  cycle;
  } w_beat_t;

  typedef struct {
    logic [1:0]      resp;
    longint unsigned due;
  } write_resp_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    logic [1:0]      resp;
    bit              on_read;
    bit              on_write;
  } error_range_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    byte             value;
  } fill_range_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } legal_range_t;

  // STORAGE AND CONFIGURATION
  byte                         mem                          [longint unsigned];
  fill_range_t                 fills                        [$];
  error_range_t                errors                       [$];
  legal_range_t                legal                        [$];

  int unsigned                 latency_min = 1;
  int unsigned                 latency_max = 16;
  bit                          fixed_mode = 0;
  int unsigned                 fixed_latency = 1;
  int unsigned                 backpressure = 0;  // percent
  bit                          aw_waits_for_w = 0;
  /* verilator lint_off UNUSEDSIGNAL */  // passed by reference, which lint does not follow
  longint unsigned             rng_state = 64'h4d45_4d00;
  /* verilator lint_on UNUSEDSIGNAL */

  // TRANSACTIONS IN FLIGHT
  read_burst_t                 reads                        [$];
  write_burst_t                writes                       [$];  // AWs still owed W beats
  w_beat_t                     w_pending                    [$];  // W beats ahead of their AW
  write_resp_t                 responses                    [$];

  // LOGS AND STATISTICS
  axi_addr_rec_t               ar_log                       [$];
  axi_addr_rec_t               aw_log                       [$];
  axi_w_rec_t                  w_log                        [$];
  int unsigned                 reads_outstanding = 0;
  int unsigned                 writes_outstanding = 0;
  int unsigned                 max_reads_outstanding = 0;
  int unsigned                 max_writes_outstanding = 0;
  int unsigned                 error_count = 0;

  // OUTPUT STATE
  logic                        ar_ready = 0;
  logic                        aw_ready = 0;
  logic                        w_ready = 0;
  logic                        r_valid = 0;
  logic            [AxiDw-1:0] r_data = '0;
  logic            [      1:0] r_resp = '0;
  logic                        r_last = 0;
  logic                        b_valid = 0;
  logic            [      1:0] b_resp = '0;

  // ERROR PATH
  function automatic void model_error(string msg);
    error_count++;
    $display("ERROR: axi memory: %s (cycle %0d)", msg, cycle);
  endfunction

  // RANDOM DRAWS
  function automatic void set_seed(int unsigned seed);
    rng_state = stream_seed(seed, 64'h4d45_4d00);
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    if (limit == 0) return 0;
    return int'(splitmix_next(rng_state) % 64'(limit));
  endfunction

  function automatic bit draw_gap();
    if (fixed_mode || backpressure == 0) return 0;
    return random_below(100) < backpressure;
  endfunction

  function automatic int unsigned draw_latency();
    if (fixed_mode) return fixed_latency;
    return latency_min + random_below(latency_max - latency_min + 1);
  endfunction

  // BACKDOOR ACCESS
  function automatic void write_byte(longint addr, byte data);
    mem[addr] = data;
  endfunction

  function automatic byte read_byte(longint addr);
    if (mem.exists(addr)) return mem[addr];
    for (int i = fills.size() - 1; i >= 0; i--) begin
      if (addr >= fills[i].lo && addr <= fills[i].hi) return fills[i].value;
    end
    return 8'h00;
  endfunction

  function automatic void write_bytes(longint addr, byte data[$]);
    foreach (data[i]) mem[addr+64'(i)] = data[i];
  endfunction

  function automatic void read_bytes(longint addr, int len, output byte data[$]);
    data = {};
    for (int i = 0; i < len; i++) data.push_back(read_byte(addr + 64'(i)));
  endfunction

  // Eight written bytes in a row that read as the word, first byte most
  // significant
  function automatic bit holds_word(logic [63:0] word);
    foreach (mem[addr]) begin
      bit found = 1;
      for (int k = 0; k < 8 && found; k++)
        found = mem.exists(addr + 64'(k)) && mem[addr+64'(k)] == byte'(word[8*(7-k)+:8]);
      if (found) return 1;
    end
    return 0;
  endfunction

  function automatic void fill(longint addr, int len, byte value);
    for (int i = 0; i < len; i++) mem[addr+64'(i)] = value;
  endfunction

  // Unwritten bytes in [lo, hi] read as value; a later region wins
  function automatic void set_region_fill(longint lo, longint hi, byte value);
    fills.push_back('{lo: lo, hi: hi, value: value});
  endfunction

  // CONFIGURATION
  function automatic void set_latency(int min, int max);
    if (min < 1 || max < min) begin
      model_error($sformatf("set_latency(%0d, %0d) needs 1 <= min <= max", min, max));
      return;
    end
    fixed_mode  = 0;
    latency_min = min;
    latency_max = max;
  endfunction

  function automatic void set_fixed_latency(int cycles);
    if (cycles < 1) begin
      model_error($sformatf("set_fixed_latency(%0d) needs at least 1", cycles));
      return;
    end
    fixed_mode    = 1;
    fixed_latency = cycles;
    backpressure  = 0;
  endfunction

  function automatic void set_backpressure(int percent);
    if (percent < 0 || percent > 99) begin
      model_error($sformatf("set_backpressure(%0d) needs 0 to 99", percent));
      return;
    end
    backpressure = percent;
    if (percent != 0) fixed_mode = 0;
  endfunction

  function automatic void set_aw_waits_for_w(bit on);
    aw_waits_for_w = on;
  endfunction

  function automatic void add_error(longint lo, longint hi, bit [1:0] resp, bit on_read,
                                    bit on_write);
    if (resp != RespSlverr && resp != RespDecerr) begin
      model_error($sformatf("add_error response %0d is neither SLVERR nor DECERR", resp));
      return;
    end
    errors.push_back('{lo: lo, hi: hi, resp: resp, on_read: on_read, on_write: on_write});
  endfunction

  function automatic void clear_errors();
    errors.delete();
  endfunction

  function automatic void set_legal_range(longint lo, longint hi);
    legal.delete();
    legal.push_back('{lo: lo, hi: hi});
  endfunction

  function automatic void add_legal_range(longint lo, longint hi);
    legal.push_back('{lo: lo, hi: hi});
  endfunction

  function automatic void clear_legal_ranges();
    legal.delete();
  endfunction

  function automatic void clear_logs();
    ar_log.delete();
    aw_log.delete();
    w_log.delete();
    max_reads_outstanding  = reads_outstanding;
    max_writes_outstanding = writes_outstanding;
  endfunction

  function automatic void drop_in_flight();
    reads.delete();
    writes.delete();
    w_pending.delete();
    responses.delete();
    reads_outstanding  = 0;
    writes_outstanding = 0;
    ar_ready           = 0;
    aw_ready           = 0;
    w_ready            = 0;
    r_valid            = 0;
    r_last             = 0;
    b_valid            = 0;
  endfunction

  // Back to the state after elaboration, contents and configuration included
  function automatic void reset_model();
    drop_in_flight();
    mem.delete();
    fills.delete();
    errors.delete();
    legal.delete();
    latency_min            = 1;
    latency_max            = 16;
    fixed_mode             = 0;
    fixed_latency          = 1;
    backpressure           = 0;
    aw_waits_for_w         = 0;
    max_reads_outstanding  = 0;
    max_writes_outstanding = 0;
    clear_logs();
  endfunction

  function automatic void final_check();
    if (w_pending.size() != 0)
      model_error($sformatf("%0d W beats never got an AW", w_pending.size()));
  endfunction

  // RANGE LOOKUPS
  function automatic logic [1:0] error_resp(longint unsigned lo, longint unsigned hi, bit is_write);
    foreach (errors[i]) begin
      if (is_write ? !errors[i].on_write : !errors[i].on_read) continue;
      if (lo <= errors[i].hi && hi >= errors[i].lo) return errors[i].resp;
    end
    return RespOkay;
  endfunction

  function automatic bit is_legal(longint unsigned lo, longint unsigned hi);
    if (legal.size() == 0) return 1;
    foreach (legal[i]) if (lo >= legal[i].lo && hi <= legal[i].hi) return 1;
    return 0;
  endfunction

  function automatic longint unsigned beat_base(longint unsigned addr, int unsigned beat);
    return (addr & ~BeatMask) + 64'(beat) * 64'(BeatBytes);
  endfunction

  // ADDRESS CHANNEL CHECKS
  function automatic void check_request(string channel, logic [AxiIdW-1:0] id,
                                        longint unsigned addr, int unsigned len, int unsigned size,
                                        int unsigned burst, logic lock);
    longint unsigned last_base;
    if (lock) model_error($sformatf("%s requests an exclusive access", channel));
    if (id != '0) model_error($sformatf("%s id %0d is not 0", channel, id));
    if (size != 4) model_error($sformatf("%s size %0d is not 16 bytes", channel, size));
    if (burst != 1) model_error($sformatf("%s burst type %0d is not INCR", channel, burst));
    if (len > 15) model_error($sformatf("%s len %0d is over 15", channel, len));
    last_base = beat_base(addr, len);
    if ((addr & ~PageMask) != (last_base & ~PageMask))
      model_error($sformatf("%s at 0x%0h with len %0d crosses 4 KiB", channel, addr, len));
  endfunction

  // READ CHANNELS
  function automatic void accept_read();
    longint unsigned addr = 64'(s_axi_araddr);
    int unsigned len = int'(s_axi_arlen);

    check_request("AR", s_axi_arid, addr, len, int'(s_axi_arsize), int'(s_axi_arburst),
                  s_axi_arlock);
    if (!is_legal(addr, beat_base(addr, len) + BeatMask))
      model_error($sformatf("AR at 0x%0h with len %0d is outside the legal ranges", addr, len));

    ar_log.push_back('{addr: addr, len: len, size: int'(s_axi_arsize),
                     burst: int'(s_axi_arburst), prot: int'(s_axi_arprot),
                     cache: int'(s_axi_arcache), cycle: cycle});
    reads.push_back('{addr: addr, len: len, beat: 0, due: cycle + 64'(draw_latency())});
    reads_outstanding++;
    if (reads_outstanding > max_reads_outstanding) max_reads_outstanding = reads_outstanding;
  endfunction

  function automatic void finish_read_beat();
    r_valid = 0;
    if (reads[0].beat == reads[0].len) begin
      void'(reads.pop_front());
      reads_outstanding--;
    end else begin
      reads[0].beat++;
    end
  endfunction

  // The first beat may be presented in cycle due, that is `latency` cycles
  // after the AR handshake cycle. Later beats follow without a gap unless
  // backpressure is set.
  function automatic void present_read_beat();
    longint unsigned base;
    longint unsigned first;
    if (r_valid || reads.size() == 0) return;
    if (reads[0].beat == 0 && cycle + 1 < reads[0].due) return;
    if (draw_gap()) return;

    base  = beat_base(reads[0].addr, reads[0].beat);
    first = (reads[0].beat == 0) ? reads[0].addr : base;
    for (int i = 0; i < BeatBytes; i++) r_data[8*i+:8] = read_byte(base + 64'(i));
    r_resp = error_resp(first, base + BeatMask, 0);
    if (r_resp != RespOkay) begin
      for (int i = 0; i < AxiDw / 64; i++) r_data[64*i+:64] = splitmix_next(rng_state);
    end
    r_last  = (reads[0].beat == reads[0].len);
    r_valid = 1;
  endfunction

  // WRITE CHANNELS
  function automatic void accept_write();
    longint unsigned addr = 64'(s_axi_awaddr);
    int unsigned len = int'(s_axi_awlen);

    check_request("AW", s_axi_awid, addr, len, int'(s_axi_awsize), int'(s_axi_awburst),
                  s_axi_awlock);
    aw_log.push_back('{addr: addr, len: len, size: int'(s_axi_awsize),
                     burst: int'(s_axi_awburst), prot: int'(s_axi_awprot),
                     cache: int'(s_axi_awcache), cycle: cycle});
    writes.push_back('{addr: addr, len: len, beat: 0, resp: RespOkay});
    writes_outstanding++;
    if (writes_outstanding > max_writes_outstanding) max_writes_outstanding = writes_outstanding;
  endfunction

  // Beats that touch an error range are not written
  function automatic void apply_beat(w_beat_t beat);
    longint unsigned base = beat_base(writes[0].addr, writes[0].beat);
    logic [1:0] resp = RespOkay;
    bit outside = 0;

    if (beat.last != (writes[0].beat == writes[0].len))
      model_error($sformatf(
                  "WLAST %0d on beat %0d of a burst with len %0d at 0x%0h",
                  beat.last,
                  writes[0].beat,
                  writes[0].len,
                  writes[0].addr
                  ));

    if (beat.strb != '0) resp = error_resp(base, base + BeatMask, 1);
    if (resp != RespOkay && writes[0].resp == RespOkay) writes[0].resp = resp;
    for (int i = 0; i < BeatBytes; i++) begin
      if (!beat.strb[i]) continue;
      if (!is_legal(base + 64'(i), base + 64'(i))) outside = 1;
      if (resp == RespOkay) mem[base+64'(i)] = byte'(beat.data[8*i+:8]);
    end
    if (outside)
      model_error($sformatf("W beat at 0x%0h strobes bytes outside the legal ranges", base));

    w_log.push_back('{addr: base, strb: beat.strb, data: beat.data, cycle: beat.cycle});
    writes[0].beat++;
  endfunction

  // W beats follow AW order, so the oldest AW still owed data takes them
  function automatic void match_write_data();
    while (writes.size() != 0 && w_pending.size() != 0) begin
      apply_beat(w_pending.pop_front());
      if (writes[0].beat > writes[0].len) begin
        responses.push_back('{resp: writes[0].resp, due: cycle + 64'(draw_latency())});
        void'(writes.pop_front());
      end
    end
  endfunction

  function automatic void present_write_response();
    if (b_valid || responses.size() == 0) return;
    if (cycle + 1 < responses[0].due) return;
    if (draw_gap()) return;
    b_resp  = responses[0].resp;
    b_valid = 1;
  endfunction

  function automatic void finish_write_response();
    b_valid = 0;
    void'(responses.pop_front());
    writes_outstanding--;
  endfunction

  // READY CHOICE
  // With aw_waits_for_w, AWREADY rises only once a W beat of the burst that
  // this AW will own has been accepted or is being presented.
  function automatic void choose_ready(bit w_taken);
    bit w_seen;
    w_seen   = w_pending.size() != 0 || (s_axi_wvalid && !w_taken && writes.size() == 0);
    ar_ready = !draw_gap();
    w_ready  = !draw_gap();
    aw_ready = !draw_gap() && (!aw_waits_for_w || w_seen);
  endfunction

  // CLOCKED BEHAVIOUR
  always @(posedge clk) begin
    bit w_taken;
    if (!rst_n) begin
      drop_in_flight();
    end else begin
      w_taken = s_axi_wvalid && w_ready;
      if (r_valid && s_axi_rready) finish_read_beat();
      if (b_valid && s_axi_bready) finish_write_response();
      if (s_axi_arvalid && ar_ready) accept_read();
      if (s_axi_awvalid && aw_ready) accept_write();
      if (w_taken)
        w_pending.push_back('{data: s_axi_wdata, strb: s_axi_wstrb, last: s_axi_wlast,
                            cycle: cycle});
      match_write_data();
      present_read_beat();
      present_write_response();
      choose_ready(w_taken);
    end

    s_axi_arready <= ar_ready;
    s_axi_awready <= aw_ready;
    s_axi_wready  <= w_ready;
    s_axi_rvalid  <= r_valid;
    s_axi_rdata   <= r_data;
    s_axi_rresp   <= r_resp;
    s_axi_rlast   <= r_last;
    s_axi_bvalid  <= b_valid;
    s_axi_bresp   <= b_resp;
  end

  assign s_axi_rid = '0;
  assign s_axi_bid = '0;

endmodule
