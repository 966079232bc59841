// Vault words in the sequencer's mover never reach a scratchpad write, as immediate assertions.
module rpk_fw_mover_props
  import rpk_pkg::*;
  import rpk_expseq_pkg::*;
#(
    parameter  int unsigned Depth = 4,
    localparam int unsigned PtrW  = $clog2(Depth),
    localparam int unsigned FillW = PtrW + 1
) (
    input logic clk,
    input logic rst_n,

    input logic     start,
    input ep_kind_e src_kind,
    input logic     busy,
    input logic     flush,
    input logic     wipe,

    input ep_kind_e            src_kind_held,
    input logic                push,
    input logic     [PtrW-1:0] tail,
    input logic     [PtrW-1:0] head,

    input logic spad_req,
    input logic spad_we,

    input logic                   active,
    input logic [      FillW-1:0] fill,
    input logic [      FillW-1:0] in_flight,
    input logic [       LenW-1:0] count,
    input logic [       LenW-1:0] read_index,
    input logic [       LenW-1:0] write_index
);

  // The proof starts in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) started_q <= 1'b1;
  end

  // The sequencer starts a transfer only while the mover is idle.
  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (!(start && busy));
  end

  // VAULT TRANSFER
  // A flush wins over a start in the same cycle.
  logic vault_transfer_q;

  always_ff @(posedge clk) begin
    if (!rst_n) vault_transfer_q <= 1'b0;
    else if (start && !flush) vault_transfer_q <= src_kind == EP_VAULT;
  end

  // WORD TAINT
  // Every FIFO entry remembers whether its word came from the vault.
  logic [Depth-1:0] taint_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < Depth; i++) begin
      if (wipe) taint_q[i] <= 1'b0;
      else if (push && tail == PtrW'(i)) taint_q[i] <= src_kind_held == EP_VAULT;
    end
  end

  // INDUCTION INVARIANTS
  // Words in the FIFO all belong to the running transfer, and an idle mover
  // holds none.
  always_comb begin
    if (started_q && rst_n) begin
      assert (vault_transfer_q == (src_kind_held == EP_VAULT));
      assert (active || (fill == '0 && in_flight == '0));
      assert (fill <= FillW'(Depth) && PtrW'(tail - head) == PtrW'(fill));
      assert (!active || (read_index <= count && write_index <= read_index
          && LenW'(fill) + LenW'(in_flight) <= read_index - write_index));
      for (int i = 0; i < Depth; i++) begin
        assert (PtrW'(PtrW'(i) - head) >= fill || !taint_q[i] || vault_transfer_q);
      end
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      assert (!(spad_req && spad_we && vault_transfer_q));
      assert (!(spad_req && spad_we && taint_q[head]));
    end
  end

endmodule

bind rpk_expseq_mover rpk_fw_mover_props #(
    .Depth(Depth)
) u_fw_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .src_kind     (src_kind),
    .busy         (busy),
    .flush        (flush),
    .wipe         (wipe),
    .src_kind_held(src_kind_q),
    .push         (push),
    .tail         (tail_q),
    .head         (head_q),
    .spad_req     (spad_req),
    .spad_we      (spad_we),
    .active       (active_q),
    .fill         (fill_q),
    .in_flight    (in_flight),
    .count        (count_q),
    .read_index   (read_index_q),
    .write_index  (write_index_q)
);
