// Newton iteration for the Montgomery constant n0' = -N^-1 mod 2^64.
module rpk_addinv_newton
  import rpk_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush,
    input  logic             clear,   // zero every word register
    input  logic             start,
    input  logic [WordW-1:0] n_word,
    output logic             done,
    output logic [WordW-1:0] n0_inv
);

  localparam int unsigned Rounds = 5;
  localparam int unsigned Pieces = 10;  // 16x16 pieces that reach the low word
  localparam int unsigned MulCycles = Pieces + 3;
  localparam int unsigned StepW = 4;
  localparam int unsigned HalfW = 16;

  // CONTROL
  logic running;
  logic [StepW-1:0] count;
  logic [2:0] round;
  logic second_mul;  // x * (2 - N * x) after N * x
  logic mul_end;
  logic last_mul;

  assign mul_end  = running && count == StepW'(MulCycles - 1);
  assign last_mul = second_mul && round == 3'(Rounds - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      running    <= 1'b0;
      count      <= '0;
      round      <= '0;
      second_mul <= 1'b0;
      done       <= 1'b0;
    end else begin
      done <= mul_end && last_mul;
      if (start) begin
        running    <= 1'b1;
        count      <= '0;
        round      <= '0;
        second_mul <= 1'b0;
      end else if (mul_end) begin
        count      <= '0;
        second_mul <= !second_mul;
        if (second_mul) round <= round + 3'd1;
        if (last_mul) running <= 1'b0;
      end else if (running) begin
        count <= count + StepW'(1);
      end
    end
  end

  // OPERANDS
  logic [WordW-1:0] n_reg;
  logic [WordW-1:0] x_reg;
  logic [WordW-1:0] mul_a;
  logic [WordW-1:0] mul_b;
  logic [WordW-1:0] acc;

  always_ff @(posedge clk) begin
    if (clear) begin
      n_reg <= '0;
      x_reg <= '0;
      mul_a <= '0;
      mul_b <= '0;
    end else if (start) begin
      n_reg <= n_word;
      x_reg <= n_word;
      mul_a <= n_word;
      mul_b <= n_word;
    end else if (mul_end) begin
      if (second_mul) begin
        x_reg <= acc;
        mul_a <= n_reg;
        mul_b <= acc;
      end else begin
        mul_a <= x_reg;
        mul_b <= WordW'(2) - acc;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (clear) n0_inv <= '0;
    else if (mul_end && last_mul) n0_inv <= -acc;
  end

  // PIECE SELECT
  logic [1:0] piece_a;
  logic [1:0] piece_b;
  logic issue;

  assign issue = running && count < StepW'(Pieces);

  always_comb begin
    unique case (count)
      4'd0: {piece_a, piece_b} = {2'd0, 2'd0};
      4'd1: {piece_a, piece_b} = {2'd0, 2'd1};
      4'd2: {piece_a, piece_b} = {2'd1, 2'd0};
      4'd3: {piece_a, piece_b} = {2'd0, 2'd2};
      4'd4: {piece_a, piece_b} = {2'd1, 2'd1};
      4'd5: {piece_a, piece_b} = {2'd2, 2'd0};
      4'd6: {piece_a, piece_b} = {2'd0, 2'd3};
      4'd7: {piece_a, piece_b} = {2'd1, 2'd2};
      4'd8: {piece_a, piece_b} = {2'd2, 2'd1};
      4'd9: {piece_a, piece_b} = {2'd3, 2'd0};
      default: {piece_a, piece_b} = {2'd0, 2'd0};
    endcase
  end

  // MULTIPLY PIPELINE
  logic               sel_valid;
  logic [  HalfW-1:0] sel_a;
  logic [  HalfW-1:0] sel_b;
  logic [        1:0] sel_shift;
  logic               prod_valid;
  logic [2*HalfW-1:0] prod;
  logic [        1:0] prod_shift;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sel_valid  <= 1'b0;
      prod_valid <= 1'b0;
    end else begin
      sel_valid  <= issue;
      prod_valid <= sel_valid;
    end
  end

  always_ff @(posedge clk) begin
    sel_a      <= mul_a[HalfW*piece_a+:HalfW];
    sel_b      <= mul_b[HalfW*piece_b+:HalfW];
    sel_shift  <= piece_a + piece_b;
    prod       <= sel_a * sel_b;
    prod_shift <= sel_shift;
  end

  always_ff @(posedge clk) begin
    if (clear || start || mul_end) acc <= '0;
    else if (prod_valid) acc <= acc + (WordW'(prod) << (HalfW * prod_shift));
  end

endmodule
