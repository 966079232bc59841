module rpk_apb_checker
  import rpk_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [ApbAw-1:0] paddr,
    input logic             psel,
    input logic             penable,
    input logic             pwrite,
    input logic [ApbDw-1:0] pwdata,
    input logic [      3:0] pstrb,
    input logic [      2:0] pprot,
    input logic             pready,
    input logic [ApbDw-1:0] prdata,
    input logic             pslverr
);

  /* verilator lint_off PROCASSINIT */  // the cycle count starts from its declared value

  int unsigned error_count = 0;
  longint unsigned cycle = 0;  // same count as the testbench's

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    error_count++;
    $display("ERROR: apb checker: %s (cycle %0d)", msg, cycle);
  endfunction

  // COMPLETER
  pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else fail("PREADY high in reset");

  pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else fail("PREADY high outside an access phase");

  no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> pready)
  else fail($sformatf("wait state on the access to 0x%03h (write %0d)", paddr, pwrite));

  error_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && !pwrite && pslverr |-> prdata == '0)
  else fail($sformatf("read of 0x%03h with PSLVERR returned 0x%08h", paddr, prdata));

  // REQUESTER
  enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else fail("PENABLE without PSEL");

  setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && !penable |=> psel && penable && $stable(
      {paddr, pwrite, pwdata, pstrb, pprot}
  ))
  else fail("setup phase not followed by its access phase");

  access_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable &&
    $stable(
      {paddr, pwrite, pwdata, pstrb, pprot}
  ))
  else fail("access phase changed before PREADY");

  access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable)
  else fail("PENABLE still high after a completed transfer");

  read_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == 4'h0)
  else fail("PSTRB set on a read");

endmodule
