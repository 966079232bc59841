// Register-file reads of an idle multiplier, bound into every rpk_mont.
module rpk_mont_idle_check (
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic clear,
    input logic t_re,
    input logic tn_re
);

  // An instance that is not busy must leave both accumulator files alone,
  // because every read there costs power and none of it is ever used. The
  // clear is the exception, as it reads word 0 to empty the read registers.
  a_no_read_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && !clear |-> !t_re && !tn_re)
  else $error("rpk_mont %m: accumulator read while idle");

endmodule

bind rpk_mont rpk_mont_idle_check u_idle_check (
    .clk  (clk),
    .rst_n(rst_n),
    .busy (busy),
    .clear(clear_we),
    .t_re (t_re),
    .tn_re(tn_out_re || clear_read)
);
