// Low half of a 64x64 product, for the Montgomery quotient.
module rpk_mont_mul_lo
  import rpk_pkg::*;
(
    input  logic             clk,
    input  logic [WordW-1:0] a,
    input  logic [WordW-1:0] b,
    output logic [WordW-1:0] product  // two cycles after a and b, before a register
);

  localparam int unsigned LimbW = 16;
  localparam int unsigned Limbs = WordW / LimbW;
  localparam int unsigned PieceW = 2 * LimbW;
  localparam int unsigned Rows = 7;

  typedef logic [WordW-1:0] word_t;

  function automatic void csa(input word_t x, input word_t y, input word_t z, output word_t sum,
                              output word_t carry);
    sum   = x ^ y ^ z;
    carry = ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  // TEN PIECES
  // Only pieces with k + l below Limbs reach the low word.
  logic [PieceW-1:0] piece_q[Limbs][Limbs];

  always_ff @(posedge clk) begin
    for (int k = 0; k < Limbs; k++) begin
      for (int l = 0; l < Limbs; l++) begin
        if (k + l < Limbs) piece_q[k][l] <= a[k*LimbW+:LimbW] * b[l*LimbW+:LimbW];
      end
    end
  end

  // COMPRESSOR
  logic [2*WordW-1:0] row[Rows];
  word_t sum_d, carry_d;
  word_t sum_q, carry_q;

  always_comb begin
    word_t s0, c0, s1, c1, s2, c2, s3, c3;
    int unsigned m;
    logic [2:0] index;
    for (int r = 0; r < Rows; r++) row[r] = '0;
    for (int k = 0; k < Limbs; k++) begin
      for (int l = 0; l < Limbs; l++) begin
        m = k + l;
        index = 3'(m[0] ? 3 + k : k);
        if (m < Limbs) row[index][m*LimbW+:PieceW] = piece_q[k][l];
      end
    end
    csa(row[0][WordW-1:0], row[1][WordW-1:0], row[2][WordW-1:0], s0, c0);
    csa(row[3][WordW-1:0], row[4][WordW-1:0], row[5][WordW-1:0], s1, c1);
    csa(s0, c0, s1, s2, c2);
    csa(s2, c2, c1, s3, c3);
    csa(s3, c3, row[6][WordW-1:0], sum_d, carry_d);
  end

  always_ff @(posedge clk) begin
    sum_q   <= sum_d;
    carry_q <= carry_d;
  end

  // FINAL ADD
  assign product = sum_q + carry_q;

endmodule
