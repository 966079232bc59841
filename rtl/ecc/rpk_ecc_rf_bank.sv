// One bank of the field register file, with every write port and every read port.
module rpk_ecc_rf_bank
  import rpk_pkg::*;
  import rpk_ecc_pkg::*;
(
    input  logic                               clk,
    input  logic                               clear,    // zeroes every word
    input  logic [RfWriters-1:0]               wr_en,
    input  logic [RfWriters-1:0][RfBankAw-1:0] wr_addr,
    input  logic [RfWriters-1:0][   WordW-1:0] wr_data,
    input  logic [  RfReads-1:0][RfBankAw-1:0] rd_addr,
    output logic [  RfReads-1:0][   WordW-1:0] rd_data
);

  localparam int unsigned BankWords = 2 ** RfBankAw;

  // STORAGE
  // Every word has its own write enable, so no port ever waits. Two writes to
  // one word never come from the sequencer, and port 0 wins if they did.
  logic [WordW-1:0] word_q[BankWords];

  always_ff @(posedge clk) begin
    if (clear) begin
      for (int w = 0; w < BankWords; w++) word_q[w] <= '0;
    end else begin
      for (int k = RfWriters - 1; k >= 0; k--) begin
        if (wr_en[k]) word_q[wr_addr[k]] <= wr_data[k];
      end
    end
  end

  // READS
  for (genvar r = 0; r < RfReads; r++) begin : g_read
    assign rd_data[r] = word_q[rd_addr[r]];
  end

endmodule
