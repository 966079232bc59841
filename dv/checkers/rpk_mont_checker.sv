// Arithmetic invariants of one Montgomery multiplier, rebuilt from its writes.
module rpk_mont_checker
  import rpk_pkg::*;
  import rpk_mont_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             plain,
    input logic [ LenW-1:0] words,
    input logic             open_check,     // open column in the carry stage
    input logic [WordW-1:0] open_low,
    input logic             sub_write,      // T word from the carry stage
    input logic [WidxW-1:0] sub_addr,
    input logic             close,
    input logic             close_final,
    input logic [WordW+2:0] t_word,
    input logic [WordW-1:0] n_word,
    input logic             pass_start,
    input logic             pass_plain,
    input logic             pop,
    input logic             pop_last,
    input logic [WordW-1:0] out_data,
    input logic [WidxW-1:0] out_addr,
    input logic             t_out_re,
    input logic             t_column_re,
    input logic             out_active,
    input logic             computing,
    input logic [WordW-1:0] mul_inputs [5]  // a, b, q, n and the quotient operand
);

  localparam int unsigned WideW = WordW * (MaxWords + 1);

  typedef logic [WideW-1:0] wide_t;

  logic [WordW-1:0] t_words  [MaxWords];
  logic [WordW-1:0] n_words  [MaxWords];
  logic [WordW-1:0] out_words[MaxWords];
  wide_t modulus_q, pass_modulus_q;

  function automatic wide_t assemble(input logic [WordW-1:0] source[MaxWords],
                                     input logic [LenW-1:0] count);
    wide_t value = '0;
    for (int k = MaxWords - 1; k >= 0; k--) begin
      if (k < int'(count)) value = (value << WordW) | wide_t'(source[k]);
    end
    return value;
  endfunction

  // QUOTIENT
  // A correct quotient clears the low word of every modular open column.
  always_ff @(posedge clk) begin
    if (rst_n && !flush && open_check && !plain)
      assert (open_low == '0)
      else $error("open column low word %h is not zero", open_low);
  end

  // BOUND ON T
  // T stays below 2N after every outer iteration, the last one included,
  // which is the product before its final subtraction.
  always_ff @(posedge clk) begin
    wide_t total, modulus;
    if (rst_n && !flush && !plain && sub_write) begin
      t_words[sub_addr] <= t_word[WordW-1:0];
      n_words[sub_addr] <= n_word;
      if (close) begin
        total = assemble(t_words, words - LenW'(1)) |
            (wide_t'(t_word) << ((int'(words) - 1) * WordW));
        modulus = assemble(n_words, words - LenW'(1)) |
            (wide_t'(n_word) << ((int'(words) - 1) * WordW));
        if (close_final) modulus_q <= modulus;
        assert (total < (modulus << 1))
        else $error("T is not below 2N after an outer iteration");
      end
    end
  end

  // OUTPUT BELOW N
  always_ff @(posedge clk) begin
    wide_t result;
    if (pass_start) pass_modulus_q <= modulus_q;
    if (rst_n && !flush && pop && !pass_plain) begin
      out_words[out_addr] <= out_data;
      if (pop_last) begin
        result = assemble(out_words, LenW'(out_addr));
        result = result | (wide_t'(out_data) << (int'(out_addr) * WordW));
        assert (result < pass_modulus_q)
        else $error("output is not below N");
      end
    end
  end

  // OPERAND ISOLATION
  // The input registers have no reset and may load at a reset edge, so a
  // reset cycle counts as computing.
  logic computing_q;

  always_ff @(posedge clk) begin
    computing_q <= computing || !rst_n;
    if (rst_n && !computing && !computing_q) begin
      for (int k = 0; k < 5; k++)
      assert (mul_inputs[k] == '0)
      else $error("multiplier input %0d is not held at zero while the instance is idle", k);
    end
  end

  // PORT SHARING
  always_ff @(posedge clk) begin
    if (rst_n && !flush) begin
      assert (!(t_out_re && t_column_re))
      else $error("output pass and column stage read T in one cycle");
      assert (!(pass_start && out_active))
      else $error("output pass started while the previous one runs");
    end
  end

endmodule
