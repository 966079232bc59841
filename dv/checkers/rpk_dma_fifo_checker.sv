// Overflow and underflow assertions for the DMA's flop FIFOs.
module rpk_dma_fifo_checker (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic push,
    input logic pop,
    input logic empty,
    input logic full
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) push |-> !full || pop);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pop |-> !empty);

endmodule

bind rpk_dma_fifo rpk_dma_fifo_checker u_fifo_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full)
);
