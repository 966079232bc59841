module rpk_key_scoreboard
  import rpk_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input longint unsigned         cycle,
    input logic                    km_valid,
    input logic                    km_ready,
    input logic        [WordW-1:0] km_data,
    input logic                    wvalid,
    input logic                    wready,
    input logic        [AxiDw-1:0] wdata,
    input logic        [AxiSw-1:0] wstrb,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic                    pready,
    input logic        [ApbDw-1:0] prdata
);

  /* verilator lint_off BLKSEQ */  // scoreboard state is updated in order inside one clocked process
  /* verilator lint_off PROCASSINIT */  // not reset with the DUT, key words outlive a reset

  // A word with fewer than MinOnes or more than MaxOnes set bits is skipped,
  // because such a value (an RSA e, a zero word, the all-ones words of an
  // RFC 7919 modulus) occurs in ordinary data by chance. A 32-bit half is
  // skipped by the same rule scaled to 32 bits.
  localparam int MinOnes = 16;
  localparam int MaxOnes = 48;

  bit          key_words    [logic [63:0]];  // word and byte-swapped word
  bit          key_halves   [logic [31:0]];
  string       exempt_why   [logic [63:0]];
  logic  [7:0] stream_tail  [$];  // last seven strobed W bytes

  int unsigned words_taken = 0;
  int unsigned words_skipped = 0;
  int unsigned beats_checked = 0;
  int unsigned reads_checked = 0;
  int unsigned error_count = 0;

  // HELPERS
  function automatic logic [63:0] byte_swap(logic [63:0] w);
    logic [63:0] r;
    for (int i = 0; i < 8; i++) r[8*i+:8] = w[8*(7-i)+:8];
    return r;
  endfunction

  function automatic bit meaningful(logic [63:0] w, int width);
    int ones = $countones(w);
    return ones >= MinOnes * width / 64 && ones <= MaxOnes * width / 64;
  endfunction

  function automatic void report(string msg);
    error_count++;
    $display("ERROR: key scoreboard: %s (cycle %0d)", msg, cycle);
  endfunction

  // A test may exempt one public word (for example a word of an RSA modulus
  // that a result legitimately repeats). The reason goes into the log.
  function automatic void exempt(logic [63:0] w, string why);
    exempt_why[w] = why;
    exempt_why[byte_swap(w)] = why;
    $display("NOTE: key scoreboard: word %016h exempt, %s", w, why);
  endfunction

  function automatic void add_half(logic [63:0] h);
    if (meaningful(h, 32)) key_halves[h[31:0]] = 1;
  endfunction

  function automatic void add_word(logic [63:0] w);
    words_taken++;
    if (!meaningful(w, 64)) begin
      words_skipped++;
      return;
    end
    key_words[w] = 1;
    key_words[byte_swap(w)] = 1;
    add_half(w[31:0]);
    add_half(w[63:32]);
    add_half(byte_swap(w) >> 32);
    add_half(byte_swap(w) & 64'hffff_ffff);
  endfunction

  function automatic bit is_key(logic [63:0] w);
    return key_words.exists(w) && !exempt_why.exists(w);
  endfunction

  // Windows of eight bytes, the first byte most significant
  function automatic void check_bytes(logic [7:0] bytes[$], string where);
    for (int i = 0; i + 8 <= bytes.size(); i++) begin
      logic [63:0] w;
      for (int k = 0; k < 8; k++) w[8*(7-k)+:8] = bytes[i+k];
      if (is_key(w)) report($sformatf("key word %016h in %s at byte %0d", w, where, i));
    end
  endfunction

  // MONITOR
  always @(posedge clk) begin
    if (rst_n && km_valid && km_ready) add_word(km_data);

    // Every lane of a W beat, strobed or not, then the strobed byte stream
    // across beats
    if (rst_n && wvalid && wready && key_words.size() != 0) begin
      logic [7:0] lanes[$];
      logic [7:0] stream[$];
      beats_checked++;
      lanes.delete();
      for (int lane = 0; lane < AxiSw; lane++) lanes.push_back(wdata[8*lane+:8]);
      check_bytes(lanes, "W beat");
      stream = stream_tail;
      for (int lane = 0; lane < AxiSw; lane++) if (wstrb[lane]) stream.push_back(wdata[8*lane+:8]);
      if (stream.size() > stream_tail.size()) check_bytes(stream, "written byte stream");
      while (stream.size() > 7) void'(stream.pop_front());
      stream_tail = stream;
    end

    if (rst_n && psel && penable && pready && !pwrite) begin
      reads_checked++;
      if (key_halves.exists(prdata)) report($sformatf("key half %08h on PRDATA", prdata));
    end
  end

  // Self-test only: forget every key word and hand over the reports made
  // so far, so a test can count the leaks it planted
  function automatic int claim_reports();
    int count = int'(error_count);
    key_words.delete();
    key_halves.delete();
    stream_tail.delete();
    error_count = 0;
    return count;
  endfunction

  function automatic void summary();
    $display("KEYSB words_taken=%0d words_skipped=%0d beats_checked=%0d reads_checked=%0d errors=%0d",
             words_taken, words_skipped, beats_checked, reads_checked, error_count);
  endfunction

endmodule
