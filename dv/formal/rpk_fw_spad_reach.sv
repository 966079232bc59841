// Bank reach of the key-manager, DMA and sequencer ports, as immediate assertions.
module rpk_fw_spad_reach
  import rpk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              dma_gnt,
    input logic              dma_we,
    input logic [HalfAw-1:0] dma_addr,
    input logic [ WordW-1:0] dma_wdata,

    input logic              seq_gnt,
    input logic              seq_we,
    input logic [SpadAw-1:0] seq_addr,
    input logic [ WordW-1:0] seq_wdata,

    input logic              key_write_ready,
    input logic [HalfAw-1:0] key_write_addr,
    input logic [ WordW-1:0] key_write_data,

    input logic [NumBanks-1:0]             sweep_banks,
    input logic [NumBanks-1:0]             key_hit,
    input logic [NumBanks-1:0]             dma_hit,
    input logic [NumBanks-1:0]             bank_ce,
    input logic [NumBanks-1:0]             bank_we,
    input logic [NumBanks-1:0][BankAw-1:0] bank_addr,
    input logic [NumBanks-1:0][ WordW-1:0] bank_wdata
);

  // The proof starts in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // KEY-MANAGER PORT
  // A granted key write lands in bank 2 or 3 at its own row, and the key
  // port never takes a working bank.
  logic [BankAw-1:0] key_row;

  assign key_row = key_write_addr[HalfAw-1:1];

  always_comb begin
    if (started_q) begin
      assert (key_hit[1:0] == 2'b00);
      assert (!key_write_ready || (key_write_addr[0] ? bank_we[3] && bank_addr[3] == key_row
          && bank_wdata[3] == key_write_data : bank_we[2] && bank_addr[2] == key_row
          && bank_wdata[2] == key_write_data));
    end
  end

  // DMA PORT
  // A DMA grant is a bank 0 or 1 access at the DMA's row, and no vault bank
  // is ever enabled for the DMA.
  logic [BankAw-1:0] dma_row;

  assign dma_row = dma_addr[HalfAw-1:1];

  always_comb begin
    if (started_q) begin
      assert (dma_hit[3:2] == 2'b00);
      assert (!dma_gnt || (dma_addr[0] ? bank_ce[1] && bank_addr[1] == dma_row
          && bank_we[1] == dma_we : bank_ce[0] && bank_addr[0] == dma_row
          && bank_we[0] == dma_we));
    end
  end

  // BANK WRITES
  // Working banks take sweep zeros, sequencer words and DMA words only.
  // Vault banks take sweep zeros and key words only.
  for (genvar b = 0; b < 2; b++) begin : g_work
    logic seq_write;
    logic dma_write;

    assign seq_write = seq_gnt && seq_we && !seq_addr[SpadAw-1] && seq_addr[0] == 1'(b);
    assign dma_write = dma_gnt && dma_we && dma_addr[0] == 1'(b);

    always_comb begin
      if (started_q) begin
        assert (!bank_we[b] || (sweep_banks[b] ? bank_wdata[b] == '0 : seq_write
            ? bank_wdata[b] == seq_wdata : dma_write && bank_wdata[b] == dma_wdata));
      end
    end
  end

  for (genvar b = 2; b < NumBanks; b++) begin : g_vault
    always_comb begin
      if (started_q) begin
        assert (!bank_we[b] || (sweep_banks[b] ? bank_wdata[b] == '0
            : key_write_ready && key_write_addr[0] == 1'(b - 2) && bank_wdata[b] == key_write_data));
      end
    end
  end

endmodule

bind rpk_spad rpk_fw_spad_reach u_fw_reach (
    .clk            (clk),
    .rst_n          (rst_n),
    .dma_gnt        (dma_port.gnt),
    .dma_we         (dma_port.we),
    .dma_addr       (dma_port.addr),
    .dma_wdata      (dma_port.wdata),
    .seq_gnt        (seq_port.gnt),
    .seq_we         (seq_port.we),
    .seq_addr       (seq_port.addr),
    .seq_wdata      (seq_port.wdata),
    .key_write_ready(key_write_ready),
    .key_write_addr (key_write_addr),
    .key_write_data (key_write_data),
    .sweep_banks    (sweep_banks),
    .key_hit        (key_hit),
    .dma_hit        (dma_hit),
    .bank_ce        (bank_ce),
    .bank_we        (bank_we),
    .bank_addr      (bank_addr),
    .bank_wdata     (bank_wdata)
);
