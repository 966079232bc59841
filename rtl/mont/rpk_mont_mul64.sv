// Pipelined 64x64 multiplier built from 16x16 pieces.
module rpk_mont_mul64
  import rpk_pkg::*;
(
    input  logic               clk,
    input  logic [  WordW-1:0] a,
    input  logic [  WordW-1:0] b,
    output logic [2*WordW-1:0] product  // four cycles after a and b
);

  localparam int unsigned LimbW = 16;
  localparam int unsigned Limbs = WordW / LimbW;
  localparam int unsigned PieceW = 2 * LimbW;
  localparam int unsigned ProdW = 2 * WordW;
  localparam int unsigned HalfW = WordW;
  localparam int unsigned Rows = 7;  // pieces of equal weight parity packed side by side

  typedef logic [ProdW-1:0] prod_t;

  function automatic void csa(input prod_t x, input prod_t y, input prod_t z, output prod_t sum,
                              output prod_t carry);
    sum   = x ^ y ^ z;
    carry = ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  // SIXTEEN PIECES
  logic [PieceW-1:0] piece_q[Limbs][Limbs];

  always_ff @(posedge clk) begin
    for (int k = 0; k < Limbs; k++) begin
      for (int l = 0; l < Limbs; l++) begin
        piece_q[k][l] <= a[k*LimbW+:LimbW] * b[l*LimbW+:LimbW];
      end
    end
  end

  // COMPRESSOR STAGE 1
  // Pieces at weights 16m and 16(m+2) do not overlap, so each row holds one
  // piece per weight of one parity and the tree starts from seven rows.
  prod_t row[Rows];
  prod_t sum_d, carry_d;
  prod_t sum_q, carry_q;

  always_comb begin
    prod_t s0, c0, s1, c1, s2, c2, s3, c3;
    int unsigned m, rank;
    logic [2:0] index;
    for (int r = 0; r < Rows; r++) row[r] = '0;
    for (int k = 0; k < Limbs; k++) begin
      for (int l = 0; l < Limbs; l++) begin
        m = k + l;
        rank = (m < Limbs) ? k : k - (m - (Limbs - 1));
        index = 3'(m[0] ? 3 + rank : rank);
        row[index][m*LimbW+:PieceW] = piece_q[k][l];
      end
    end
    csa(row[0], row[1], row[2], s0, c0);
    csa(row[3], row[4], row[5], s1, c1);
    csa(s0, c0, s1, s2, c2);
    csa(s2, c2, c1, s3, c3);
    csa(s3, c3, row[6], sum_d, carry_d);
  end

  always_ff @(posedge clk) begin
    sum_q   <= sum_d;
    carry_q <= carry_d;
  end

  // COMPRESSOR STAGE 2
  logic [HalfW:0] low_q;
  logic [HalfW-1:0] sum_high_q, carry_high_q;

  always_ff @(posedge clk) begin
    low_q        <= {1'b0, sum_q[HalfW-1:0]} + {1'b0, carry_q[HalfW-1:0]};
    sum_high_q   <= sum_q[ProdW-1:HalfW];
    carry_high_q <= carry_q[ProdW-1:HalfW];
  end

  // COMPRESSOR STAGE 3
  always_ff @(posedge clk) begin
    product[HalfW-1:0]     <= low_q[HalfW-1:0];
    product[ProdW-1:HalfW] <= sum_high_q + carry_high_q + HalfW'(low_q[HalfW]);
  end

endmodule
