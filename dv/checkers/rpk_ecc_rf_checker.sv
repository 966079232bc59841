// Write, read and clear rules of the elliptic-curve register file.
module rpk_ecc_rf_checker
  import rpk_pkg::*;
  import rpk_ecc_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     clear,
    input logic                     clearing,
    input logic [              3:0] wr_en,          // mont0, mont1, ALU, DMA
    input logic [RegW+RegWordW-1:0] wr_addr   [4],
    input logic [        WordW-1:0] wr_data   [4],
    input logic [              2:0] rd_en,          // mont0, mont1, ALU
    input logic [RegW+RegWordW-1:0] rd_addr_a [3],
    input logic [RegW+RegWordW-1:0] rd_addr_b [3],
    input logic [        WordW-1:0] rd_data_a [3],
    input logic [        WordW-1:0] rd_data_b [3],
    input logic                     dma_req,
    input logic                     dma_gnt,
    input logic                     dma_we,
    input logic                     dma_rvalid
);

  localparam int unsigned NumWords = NumRegs * RegWords;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ONE WRITER PER WORD
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < 4; k++) begin
        for (int l = k + 1; l < 4; l++) begin
          assert (!(wr_en[k] && wr_en[l] && wr_addr[k] == wr_addr[l]))
          else $error("writers %0d and %0d meet on word %h", k, l, wr_addr[k]);
        end
      end
    end
  end

  // SHADOW COPY
  // The checker keeps its own copy of the 256 words from the write ports and
  // the clear. Every unit read must return the word as it stands after the
  // writes of its own cycle, so a lost or misplaced write shows at its next
  // read, and after a clear every read returns zero.
  logic [WordW-1:0] shadow[NumWords];
  logic [WordW-1:0] expect_a_q[3], expect_b_q[3];
  logic [2:0] rd_en_q;
  logic checking_q;
  logic cleared_q;  // the shadow copy is known from the first clear on

  function automatic logic [WordW-1:0] after_writes(logic [RegW+RegWordW-1:0] addr);
    logic [WordW-1:0] value;
    value = shadow[addr];
    for (int k = 3; k >= 0; k--) begin
      if (wr_en[k] && wr_addr[k] == addr) value = wr_data[k];
    end
    return value;
  endfunction

  always_ff @(posedge clk) begin
    checking_q <= rst_n;
    rd_en_q    <= rd_en;
    if (!rst_n) cleared_q <= 1'b0;
    else if (clearing) cleared_q <= 1'b1;
    for (int p = 0; p < 3; p++) begin
      expect_a_q[p] <= clearing ? '0 : after_writes(rd_addr_a[p]);
      expect_b_q[p] <= clearing ? '0 : after_writes(rd_addr_b[p]);
    end
    if (clearing) begin
      for (int w = 0; w < NumWords; w++) shadow[w] <= '0;
    end else begin
      for (int k = 3; k >= 0; k--) begin
        if (wr_en[k]) shadow[wr_addr[k]] <= wr_data[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && checking_q && cleared_q) begin
      for (int p = 0; p < 3; p++) begin
        if (rd_en_q[p]) begin
          assert (rd_data_a[p] == expect_a_q[p] && rd_data_b[p] == expect_b_q[p])
          else
            $error(
                "port %0d read %h %h, shadow copy holds %h %h",
                p,
                rd_data_a[p],
                rd_data_b[p],
                expect_a_q[p],
                expect_b_q[p]
            );
        end
      end
    end
  end

  // CLEAR
  // The first sample after reset expects clearing at its reset value,
  // because the reset edge samples clear before it is reset and the unit
  // clock may stay off from that edge until Q_EXIT. From the second reset
  // edge on, clear comes from reset state and must be low.
  /* verilator lint_off PROCASSINIT */  // low from power-up, before any edge
  logic reset_seen_q = 1'b0;  // the previous sample was in reset
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_seen_q <= !rst_n;

  clear_one_cycle :
  assert property (clearing == $past(rst_n && clear));
  clear_low_in_reset :
  assert property (disable iff (1'b0) !rst_n && reset_seen_q |-> !clear);

  // DMA PORT
  grant_needs_request :
  assert property (dma_gnt |-> dma_req && !clear && !clearing);
  grant_without_clear :
  assert property (dma_req && !clear && !clearing |-> dma_gnt);
  read_returns :
  assert property (dma_gnt && !dma_we |-> ##PortReadLat dma_rvalid);
  read_only_after_grant :
  assert property (dma_rvalid |-> $past(rst_n) && $past(rst_n && dma_gnt && !dma_we, PortReadLat));

endmodule

bind rpk_ecc_rf rpk_ecc_rf_checker u_rf_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (ctl.clear),
    .clearing  (ctl.clearing),
    .wr_en     (wr_en),
    .wr_addr   (wr_addr),
    .wr_data   (wr_data),
    .rd_en     (rd_en),
    .rd_addr_a (rd_addr_a),
    .rd_addr_b (rd_addr_b),
    .rd_data_a (rd_data_a_q),
    .rd_data_b (rd_data_b_q),
    .dma_req   (dma_port.req),
    .dma_gnt   (dma_port.gnt),
    .dma_we    (dma_port.we),
    .dma_rvalid(dma_port.rvalid)
);
