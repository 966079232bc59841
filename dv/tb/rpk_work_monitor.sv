module rpk_work_monitor
  import rpk_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input longint unsigned               cycle,
    input logic [1:0]                    bank_we,
    input logic [1:0][BankAw-1:0]        bank_addr,
    input logic [1:0][       WordW-1:0] bank_wdata
);

  /* verilator lint_off BLKSEQ */  // monitor state is updated in order inside one clocked process
  /* verilator lint_off PROCASSINIT */  // not reset with the DUT, watched words outlive a reset

  string       watched[logic [63:0]];  // word and why it is watched

  int unsigned writes_seen = 0;
  int unsigned leaks = 0;
  int unsigned excused = 0;
  int unsigned error_count = 0;

  // Zero is written by every sweep, so it is never watched
  function automatic void watch(logic [63:0] word, string why);
    if (word != '0) watched[word] = why;
  endfunction

  // Self-test only: hand over the errors made so far
  function automatic int claim_leaks();
    int count = int'(error_count);
    error_count = 0;
    return count;
  endfunction

  // Working word address of bank b, row r (word address bit 0 picks the bank)
  function automatic int word_address(int bank, logic [BankAw-1:0] row);
    return 2 * int'(row) + bank;
  endfunction

  // MONITOR
  // A watched word that the test also placed in memory reaches the working
  // half legitimately through the DMA, so it is counted but not reported.
  always @(posedge clk) begin
    if (rst_n)
      for (int b = 0; b < 2; b++)
      if (bank_we[b]) begin
        writes_seen++;
        if (watched.exists(bank_wdata[b])) begin
          if (rpk_tb.u_mem.holds_word(bank_wdata[b])) begin
            excused++;
          end else begin
            leaks++;
            error_count++;
            $display("ERROR: work monitor: %016h (%s) written to working word %0d (cycle %0d)",
                     bank_wdata[b], watched[bank_wdata[b]],
                     word_address(b, bank_addr[b]), cycle);
          end
        end
      end
  end

  function automatic void summary();
    $display("WORKMON watched=%0d writes_seen=%0d leaks=%0d excused=%0d errors=%0d",
             watched.size(), writes_seen, leaks, excused, error_count);
  endfunction

endmodule
