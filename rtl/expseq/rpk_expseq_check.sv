// Modulus checks taken from the words of a mover transfer.
module rpk_expseq_check
  import rpk_pkg::*;
  import rpk_expseq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               clear,
    input logic               enable,     // the transfer carries the modulus
    input logic [BitIdxW-1:0] top_shift,  // (bits - 1) mod 64
    input logic [   LenW-1:0] words,

    input logic             word_fire,
    input logic [ LenW-1:0] word_index,
    input logic [WordW-1:0] word_data,

    output logic even,
    output logic length_bad
);

  logic [LenW-1:0] top_index;

  assign top_index = words - 1'b1;

  // The top word must hold bit (bits - 1) mod 64 and nothing above it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      even       <= 1'b0;
      length_bad <= 1'b0;
    end else if (clear) begin
      even       <= 1'b0;
      length_bad <= 1'b0;
    end else if (enable && word_fire) begin
      if (word_index == '0) even <= !word_data[0];
      if (word_index == top_index) length_bad <= (word_data >> top_shift) != WordW'(1);
    end
  end

endmodule
