// Skid FIFO and read-return assertions of the sequencer's mover.
module rpk_expseq_mover_checker
  import rpk_pkg::*;
  import rpk_expseq_pkg::*;
#(
    parameter  int unsigned Depth = 4,
    localparam int unsigned FillW = $clog2(Depth) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic             flush,
    input logic             active,
    input logic [ LenW-1:0] count,
    input logic [ LenW-1:0] read_index,
    input logic [ LenW-1:0] write_index,
    input logic [FillW-1:0] fill,
    input logic [FillW-1:0] in_flight,
    input ep_kind_e         src_kind,
    input logic             push,
    input logic [WordW-1:0] push_data,
    input logic             pop,
    input logic             pipe_last,
    input logic             src_rvalid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // FIFO
  a_credit_bound :
  assert property (fill + in_flight <= FillW'(Depth));
  a_no_pop_empty :
  assert property (pop |-> fill != '0);
  a_no_push_full :
  assert property (push |-> fill < FillW'(Depth) || pop);

  // TRANSFER
  a_index_order :
  assert property (active |-> write_index <= read_index && read_index <= count);
  a_no_write_idle :
  assert property (pop |-> active);

  // An exponent blinding factor is never 0.
  a_blind_word_odd :
  assert property (push && src_kind == EP_BLIND |-> push_data[WordW-1] && push_data[0]);

  // Every granted read returns after the fixed read latency.
  a_read_returns :
  assert property (pipe_last && !flush |-> src_rvalid);

endmodule

bind rpk_expseq_mover rpk_expseq_mover_checker #(
    .Depth(Depth)
) u_mover_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .active     (active_q),
    .count      (count_q),
    .read_index (read_index_q),
    .write_index(write_index_q),
    .fill       (fill_q),
    .in_flight  (in_flight),
    .src_kind   (src_kind_q),
    .push       (push),
    .push_data  (push_data),
    .pop        (pop),
    .pipe_last  (pipe_q[PortReadLat-1]),
    .src_rvalid (src_rvalid)
);
