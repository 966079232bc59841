// Field register file of the elliptic-curve engine, in flops with a port per unit.
module rpk_ecc_rf
  import rpk_pkg::*;
  import rpk_ecc_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          rpk_ecc_rf_if.rf      ctl,
          rpk_spad_if.responder dma_port,
          rpk_ecc_rf_port_if.rf mont0_port,
          rpk_ecc_rf_port_if.rf mont1_port,
          rpk_ecc_rf_port_if.rf alu_port
);

  localparam int unsigned WaddrW = RegW + RegWordW;  // word address {register, word}
  localparam int unsigned Ports = 3;  // mont0, mont1, ALU
  localparam int unsigned Writers = RfWriters;  // the units, then the DMA, lowest priority
  localparam int unsigned WinW = HalfAw - 6;  // window select above the 64-word index

  typedef logic [WaddrW-1:0] waddr_t;

  // CLEAR
  // The clear runs in the cycle after the pulse and zeroes every word at once.
  logic clearing_q;

  always_ff @(posedge clk) begin
    if (!rst_n) clearing_q <= 1'b0;
    else clearing_q <= ctl.clear;
  end

  assign ctl.clearing = clearing_q;

  // DMA WINDOW
  // Point regions hold y in index 0 to s - 1 and x in s to 2s - 1.
  logic [WinW-1:0] dma_window;
  logic [5:0] dma_index, dma_x_index;
  logic dma_y_part, dma_x_part;
  logic dma_hit;
  logic [RegW-1:0] dma_reg;
  logic [RegWordW-1:0] dma_word;

  assign dma_window  = dma_port.addr[HalfAw-1:6];
  assign dma_index   = dma_port.addr[5:0];
  assign dma_x_index = dma_index - 6'(ctl.words);
  assign dma_y_part  = LenW'(dma_index) < ctl.words;
  assign dma_x_part  = !dma_y_part && dma_x_index < 6'(ctl.words);

  always_comb begin
    dma_hit  = dma_y_part || dma_x_part;
    dma_word = dma_y_part ? dma_index[RegWordW-1:0] : dma_x_index[RegWordW-1:0];
    dma_reg  = RegK;
    unique case (dma_window)
      EccWinScalar[HalfAw-1:6]: begin
        dma_hit  = dma_index < 6'(RegWords);
        dma_word = dma_index[RegWordW-1:0];
      end
      EccWinP[HalfAw-1:6]:   dma_reg = dma_y_part ? RegPy : RegPx;
      EccWinQ[HalfAw-1:6]:   dma_reg = dma_y_part ? RegQy : RegQx;
      EccWinOut[HalfAw-1:6]: dma_reg = dma_y_part ? RegOutY : RegOutX;
      default:               dma_hit = 1'b0;
    endcase
  end

  logic dma_grant;

  assign dma_grant    = dma_port.req && !ctl.clear && !clearing_q;
  assign dma_port.gnt = dma_grant;

  // WRITE REQUESTS
  logic [Writers-1:0] wr_en;
  waddr_t wr_addr[Writers];
  logic [WordW-1:0] wr_data[Writers];

  always_comb begin
    wr_en[0]   = mont0_port.wr_en;
    wr_addr[0] = {mont0_port.wr_reg, mont0_port.wr_word};
    wr_data[0] = mont0_port.wr_data;
    wr_en[1]   = mont1_port.wr_en;
    wr_addr[1] = {mont1_port.wr_reg, mont1_port.wr_word};
    wr_data[1] = mont1_port.wr_data;
    wr_en[2]   = alu_port.wr_en;
    wr_addr[2] = {alu_port.wr_reg, alu_port.wr_word};
    wr_data[2] = alu_port.wr_data;
    wr_en[3]   = dma_grant && dma_port.we && dma_hit;
    wr_addr[3] = {dma_reg, dma_word};
    wr_data[3] = dma_port.wdata;
  end

  // BANKS
  // The upper address bits pick a bank of four registers. Each bank takes
  // every write with its own enables and serves every read port, and the
  // bank outputs are selected here.
  localparam int unsigned BankSelW = WaddrW - RfBankAw;
  localparam int unsigned DmaRead = RfReads - 1;

  logic [RfReads-1:0][RfBankAw-1:0] bank_rd_addr;
  logic [RfBanks-1:0][RfReads-1:0][WordW-1:0] bank_rd_data;

  for (genvar b = 0; b < RfBanks; b++) begin : g_bank
    logic [Writers-1:0] bank_wr_en;
    logic [Writers-1:0][RfBankAw-1:0] bank_wr_addr;
    logic [Writers-1:0][WordW-1:0] bank_wr_data;

    for (genvar k = 0; k < Writers; k++) begin : g_write
      assign bank_wr_en[k]   = wr_en[k] && wr_addr[k][WaddrW-1-:BankSelW] == BankSelW'(b);
      assign bank_wr_addr[k] = wr_addr[k][RfBankAw-1:0];
      assign bank_wr_data[k] = wr_data[k];
    end

    rpk_ecc_rf_bank u_bank (
        .clk    (clk),
        .clear  (clearing_q),
        .wr_en  (bank_wr_en),
        .wr_addr(bank_wr_addr),
        .wr_data(bank_wr_data),
        .rd_addr(bank_rd_addr),
        .rd_data(bank_rd_data[b])
    );
  end

  function automatic logic [WordW-1:0] bank_word(logic [BankSelW-1:0] bank, int unsigned read);
    return bank_rd_data[bank][read];
  endfunction

  // A read of a word written in the same cycle returns the new word.
  function automatic logic [WordW-1:0] read_word(waddr_t addr, int unsigned read);
    logic [WordW-1:0] value;
    value = bank_word(addr[WaddrW-1-:BankSelW], read);
    for (int k = Writers - 1; k >= 0; k--) begin
      if (wr_en[k] && wr_addr[k] == addr) value = wr_data[k];
    end
    return value;
  endfunction

  // UNIT READS
  logic [Ports-1:0] rd_en;
  waddr_t rd_addr_a[Ports], rd_addr_b[Ports];
  logic [WordW-1:0] rd_data_a_q[Ports], rd_data_b_q[Ports];

  always_comb begin
    rd_en[0]     = mont0_port.rd_en;
    rd_addr_a[0] = {mont0_port.rd_reg_a, mont0_port.rd_word};
    rd_addr_b[0] = {mont0_port.rd_reg_b, mont0_port.rd_word};
    rd_en[1]     = mont1_port.rd_en;
    rd_addr_a[1] = {mont1_port.rd_reg_a, mont1_port.rd_word};
    rd_addr_b[1] = {mont1_port.rd_reg_b, mont1_port.rd_word};
    rd_en[2]     = alu_port.rd_en;
    rd_addr_a[2] = {alu_port.rd_reg_a, alu_port.rd_word};
    rd_addr_b[2] = {alu_port.rd_reg_b, alu_port.rd_word};
  end

  for (genvar p = 0; p < Ports; p++) begin : g_read
    assign bank_rd_addr[2*p]   = rd_addr_a[p][RfBankAw-1:0];
    assign bank_rd_addr[2*p+1] = rd_addr_b[p][RfBankAw-1:0];
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (clearing_q) begin
        rd_data_a_q[p] <= '0;
        rd_data_b_q[p] <= '0;
      end else if (rd_en[p]) begin
        rd_data_a_q[p] <= read_word(rd_addr_a[p], 2 * p);
        rd_data_b_q[p] <= read_word(rd_addr_b[p], 2 * p + 1);
      end
    end
  end

  assign mont0_port.rd_data_a = rd_data_a_q[0];
  assign mont0_port.rd_data_b = rd_data_b_q[0];
  assign mont1_port.rd_data_a = rd_data_a_q[1];
  assign mont1_port.rd_data_b = rd_data_b_q[1];
  assign alu_port.rd_data_a   = rd_data_a_q[2];
  assign alu_port.rd_data_b   = rd_data_b_q[2];

  // DMA READS
  // The window decode is registered first and the word second, which gives
  // the port its read latency of two cycles.
  logic dma_read_q, dma_hit_q, dma_rvalid_q;
  waddr_t dma_addr_q;
  logic [WordW-1:0] dma_rdata_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dma_read_q   <= 1'b0;
      dma_rvalid_q <= 1'b0;
    end else begin
      dma_read_q   <= dma_grant && !dma_port.we;
      dma_rvalid_q <= dma_read_q;
    end
  end

  assign bank_rd_addr[DmaRead] = dma_addr_q[RfBankAw-1:0];

  always_ff @(posedge clk) begin
    if (dma_grant) begin
      dma_hit_q  <= dma_hit;
      dma_addr_q <= {dma_reg, dma_word};
    end
    if (clearing_q) dma_rdata_q <= '0;
    else if (dma_read_q)
      dma_rdata_q <= dma_hit_q ? bank_word(dma_addr_q[WaddrW-1-:BankSelW], DmaRead) : '0;
  end

  assign dma_port.rvalid = dma_rvalid_q;
  assign dma_port.rdata  = dma_rdata_q;

endmodule
