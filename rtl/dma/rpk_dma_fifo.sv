// Small flop FIFO for DMA commands, bursts and beats.
module rpk_dma_fifo #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 2,
    localparam int unsigned PtrW   = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    input  logic              push,
    input  logic [ Width-1:0] push_data,
    input  logic              pop,
    output logic [ Width-1:0] head,
    output logic              empty,
    output logic              full,
    output logic [CountW-1:0] count
);

  // Depth must be a power of two so that the pointers wrap on their own.
  if ((1 << PtrW) != Depth || Depth < 2) begin : g_bad_depth
    $error("rpk_dma_fifo: Depth must be a power of two, at least 2");
  end

  logic [Width-1:0] slots[Depth];
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) write_ptr_q <= write_ptr_q + PtrW'(1);
      if (pop) read_ptr_q <= read_ptr_q + PtrW'(1);
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) slots[write_ptr_q] <= push_data;
  end

  assign head  = slots[read_ptr_q];
  assign empty = (count_q == '0);
  assign full  = (count_q == CountW'(Depth));
  assign count = count_q;

endmodule
