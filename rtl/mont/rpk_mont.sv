// One FIOS Montgomery multiplier with its accumulator and output pass.
module rpk_mont
  import rpk_pkg::*;
  import rpk_mont_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  a_from_q,     // A operand from the Q stream (mont1)
    input  logic                  flush,
    input  logic                  start,
    /* verilator lint_off UNUSEDSIGNAL */  // the enable is applied by the pair
    input  mont_cfg_t             cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [ LenW-1:0] len_a,
    input  logic      [ LenW-1:0] len_b,
    input  logic      [ LenW-1:0] words,        // words streamed per outer iteration
    input  slot_t                 slot,
    input  logic      [WordW-1:0] p_word,
    input  logic      [WordW-1:0] q_word,
    input  logic      [WordW-1:0] n_word,
    input  logic      [WordW-1:0] n0_prime,
    input  logic                  clear_we,
    input  logic      [WidxW-1:0] clear_addr,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic      [WordW-1:0] out_data,
    output logic      [WidxW-1:0] out_addr,
    output logic      [      2:0] out_dst,
    output logic                  busy,
    output logic                  product_done
);

  localparam int unsigned ColW = WordW + 3;  // five words and a carry
  localparam int unsigned TopW = ColW - WordW;
  localparam int unsigned FifoAw = $clog2(OutFifoDepth);

  typedef logic [ColW-1:0] col_t;

  function automatic void csa(input col_t x, input col_t y, input col_t z, output col_t sum,
                              output col_t carry);
    sum   = x ^ y ^ z;
    carry = ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  // SLOT PIPELINE
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads only its own fields
  slot_t tok_q[1:LastStage];
  slot_t tok  [0:LastStage];
  slot_t op_tok, c1_tok, c3_tok, sub_tok;
  /* verilator lint_on UNUSEDSIGNAL */
  logic computing_q;
  logic out_active_q;

  always_comb begin
    tok[0] = slot;
    for (int k = 1; k <= LastStage; k++) tok[k] = tok_q[k];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int k = 1; k <= LastStage; k++) tok_q[k] <= '0;
    end else begin
      tok_q[1] <= slot;
      for (int k = 2; k <= LastStage; k++) tok_q[k] <= tok_q[k-1];
    end
  end

  // QUOTIENT CHAIN
  logic [  WordW-1:0] y_q;
  logic [  WordW-1:0] y_next;  // t_0 + a_0 * b_(i+1)
  logic               y_load;
  logic [  WordW-1:0] q_sum;
  logic [2*WordW-1:0] ab0_hold_q;

  // The first quotient starts from a_0 * b_0 alone. Later ones come straight
  // out of the carry stage of column 1, which keeps a separate add stage out
  // of the loop that bounds short products.
  always_ff @(posedge clk) begin
    if (!computing_q) y_q <= '0;
    else if (cfg.plain) y_q <= '0;
    else if (tok[0].open && tok[0].first_iter) y_q <= ab0_hold_q[WordW-1:0];
    else if (y_load) y_q <= y_next;
  end

  rpk_mont_mul_lo u_mul_q (
      .clk    (clk),
      .a      (y_q),
      .b      (n0_prime),
      .product(q_sum)
  );

  // OPERAND SELECT
  logic [WordW-1:0] a_word, b_word, a_masked;
  logic [WordW-1:0] a_in_q, b_in_q, q_in_q, n_in_q;
  logic [WordW-1:0] b_now_q, b_ahead_q, b_capture_q;
  logic [WordW-1:0] side_n_q[OperandStage+1:SubStage];

  assign op_tok   = tok[OperandStage];
  assign a_word   = a_from_q ? q_word : p_word;
  assign a_masked = (cfg.plain && LenW'(op_tok.word) >= len_a) ? '0 : a_word;

  always_comb begin
    unique case (cfg.bsrc)
      BSRC_Q:   b_word = q_word;
      BSRC_ONE: b_word = WordW'(op_tok.word == '0);
      default:  b_word = p_word;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!computing_q) begin
      a_in_q <= '0;
      b_in_q <= '0;
      n_in_q <= '0;
      q_in_q <= '0;
    end else begin
      if (op_tok.issue) begin
        a_in_q <= a_masked;
        n_in_q <= n_word;
        if (op_tok.pro) begin
          b_in_q    <= b_word;
          b_ahead_q <= b_word;
        end else if (op_tok.open) begin
          b_in_q    <= op_tok.last_iter ? '0 : b_capture_q;
          b_now_q   <= b_ahead_q;
          b_ahead_q <= b_capture_q;
        end else begin
          b_in_q <= b_now_q;
        end
      end
      if (op_tok.open) q_in_q <= cfg.plain ? '0 : q_sum;
    end
    if (clear_we) begin
      b_now_q     <= '0;
      b_ahead_q   <= '0;
      b_capture_q <= '0;
    end else if (op_tok.capture) begin
      b_capture_q <= b_word;
    end
  end

  // The N word of the previous issue slot rides along for the T-N subtraction.
  always_ff @(posedge clk) begin
    side_n_q[OperandStage+1] <= n_in_q;
    for (int k = OperandStage + 2; k <= SubStage; k++) side_n_q[k] <= side_n_q[k-1];
  end

  // MULTIPLIERS
  logic [2*WordW-1:0] ab_prod, qn_prod;

  rpk_mont_mul64 u_mul_ab (
      .clk    (clk),
      .a      (a_in_q),
      .b      (b_in_q),
      .product(ab_prod)
  );

  rpk_mont_mul64 u_mul_qn (
      .clk    (clk),
      .a      (q_in_q),
      .b      (n_in_q),
      .product(qn_prod)
  );

  // ACCUMULATOR STORAGE
  logic t_re, t_we, tn_we;
  logic [WidxW-1:0] t_raddr, t_waddr, tn_raddr, tn_waddr;
  logic [WordW-1:0] t_rdata, t_wdata, tn_rdata, tn_wdata;
  logic t_out_re, tn_out_re, clear_read;
  logic [WidxW-1:0] t_out_addr, out_rd_addr;
  logic col_t_we, col_tn_we;
  logic [WidxW-1:0] col_t_waddr, col_tn_waddr;
  logic [WordW-1:0] col_t_wdata, col_tn_wdata;

  // From the second clear cycle on, T and T-N read the cleared word 0, so
  // their read registers drop the last result word.
  assign clear_read = clear_we && clear_addr != '0;
  assign t_re = t_out_re || clear_read || (tok[TReadStage].issue && !tok[TReadStage].pro &&
                                           !tok[TReadStage].first_iter);
  assign t_raddr = t_out_re ? t_out_addr : clear_we ? '0 : tok[TReadStage].word;
  assign t_we = clear_we || col_t_we;
  assign t_waddr = clear_we ? clear_addr : col_t_waddr;
  assign t_wdata = clear_we ? '0 : col_t_wdata;
  assign tn_we = clear_we || col_tn_we;
  assign tn_waddr = clear_we ? clear_addr : col_tn_waddr;
  assign tn_wdata = clear_we ? '0 : col_tn_wdata;
  assign tn_raddr = clear_we ? '0 : out_rd_addr;

  rpk_rf_1r1w u_t (
      .clk  (clk),
      .we   (t_we),
      .waddr(t_waddr),
      .wdata(t_wdata),
      .re   (t_re),
      .raddr(t_raddr),
      .rdata(t_rdata)
  );

  rpk_rf_1r1w u_tn (
      .clk  (clk),
      .we   (tn_we),
      .waddr(tn_waddr),
      .wdata(tn_wdata),
      .re   (tn_out_re || clear_read),
      .raddr(tn_raddr),
      .rdata(tn_rdata)
  );

  // COLUMN STAGE 1
  logic c1_normal;
  logic [WordW-1:0] t_val;
  logic [2*WordW-1:0] ab_use;
  logic [WordW-1:0] hi_ab_q, hi_qn_q;
  logic [TopW-1:0] t_top_q;
  col_t main_sum_q, main_carry_q, open_sum_q, open_carry_q;

  assign c1_tok = tok[Col1Stage];
  assign c1_normal = c1_tok.issue && !c1_tok.pro && !c1_tok.open;
  assign t_val = c1_tok.first_iter ? '0 : t_rdata;
  assign ab_use = c1_tok.open ? ab0_hold_q : ab_prod;

  always_ff @(posedge clk) begin
    col_t s0, c0, s1, c1, s2, c2, s3, c3, low_t, low_ab, low_qn;
    low_t  = c1_normal ? col_t'(t_val) : (c1_tok.close_first ? '0 : col_t'(t_top_q));
    low_ab = c1_normal ? col_t'(ab_use[WordW-1:0]) : '0;
    low_qn = c1_normal ? col_t'(qn_prod[WordW-1:0]) : '0;
    csa(low_t, low_ab, low_qn, s0, c0);
    csa(s0, c0, col_t'(hi_ab_q), s1, c1);
    csa(s1, c1, col_t'(hi_qn_q), s2, c2);
    csa(col_t'(t_val), col_t'(ab_use[WordW-1:0]), col_t'(qn_prod[WordW-1:0]), s3, c3);
    main_sum_q   <= s2;
    main_carry_q <= c2;
    open_sum_q   <= s3;
    open_carry_q <= c3;
    if (clear_we) begin
      hi_ab_q    <= '0;
      hi_qn_q    <= '0;
      ab0_hold_q <= '0;
    end else begin
      if (c1_tok.issue && !c1_tok.pro) begin
        hi_ab_q <= ab_use[2*WordW-1:WordW];
        hi_qn_q <= qn_prod[2*WordW-1:WordW];
      end
      if (c1_tok.issue && c1_tok.word == '0) ab0_hold_q <= ab_prod;
    end
  end

  // COLUMN STAGE 2
  col_t main_col_q, open_col_q;
  logic [WordW-1:0] y_sum, y_carry, y_ab, col_y_q;

  assign y_ab = ab0_hold_q[WordW-1:0];
  assign y_sum = main_sum_q[WordW-1:0] ^ main_carry_q[WordW-1:0] ^ y_ab;
  assign y_carry = ((main_sum_q[WordW-1:0] & main_carry_q[WordW-1:0]) |
                    (main_sum_q[WordW-1:0] & y_ab) | (main_carry_q[WordW-1:0] & y_ab)) << 1;

  always_ff @(posedge clk) begin
    main_col_q <= main_sum_q + main_carry_q;
    open_col_q <= open_sum_q + open_carry_q;
    col_y_q    <= y_sum + y_carry;
  end

  // CARRY RECURRENCE
  // Only a three-bit carry enters the loop, so the recurrence is one
  // 67-bit add per cycle.
  logic c3_normal;
  col_t x_sum, x_q;
  logic [ TopW-1:0] k_q;
  logic [WordW-1:0] open_low_q;

  assign c3_tok = tok[Col3Stage];
  assign c3_normal = c3_tok.issue && !c3_tok.pro && !c3_tok.open;
  assign x_sum = main_col_q + col_t'(k_q);
  assign y_next = col_y_q + WordW'(k_q);
  assign y_load = c3_normal && c3_tok.word == WidxW'(1);

  always_ff @(posedge clk) begin
    if (clear_we) begin
      x_q        <= '0;
      k_q        <= '0;
      open_low_q <= '0;
      t_top_q    <= '0;
    end else begin
      if (c3_normal || c3_tok.close) x_q <= x_sum;
      if (c3_tok.open) begin
        k_q        <= open_col_q[ColW-1:WordW];
        open_low_q <= open_col_q[WordW-1:0];
      end else if (c3_normal) begin
        k_q <= x_sum[ColW-1:WordW];
      end
      if (c3_tok.close) t_top_q <= x_sum[ColW-1:WordW];
    end
  end

  // T WRITE AND T-N SUBTRACTION
  logic sub_normal, sub_main, sub_last, sub_first_word;
  logic [WidxW-1:0] sub_addr;
  logic [  WordW:0] diff;
  logic [WordW-1:0] d_q;
  logic borrow_q, sel_tn_q;
  logic tn_we_q;
  logic [WidxW-1:0] tn_waddr_q;

  assign sub_tok = tok[SubStage];
  assign sub_normal = sub_tok.issue && !sub_tok.pro && !sub_tok.open;
  assign sub_main = sub_normal || sub_tok.close;
  assign sub_last = (sub_normal && sub_tok.last_iter) || sub_tok.close_final;
  assign sub_first_word = sub_normal ? sub_tok.word == WidxW'(1) : words == LenW'(1);
  assign sub_addr = sub_normal ? sub_tok.word - WidxW'(1) : WidxW'(words - LenW'(1));
  assign diff = {1'b0, x_q[WordW-1:0]} - {1'b0, side_n_q[SubStage]} -
      (WordW + 1)'(!sub_first_word && borrow_q);

  assign col_t_we = sub_main;
  assign col_t_waddr = sub_addr;
  assign col_t_wdata = x_q[WordW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tn_we_q <= 1'b0;
    end else begin
      tn_we_q <= cfg.plain ? sub_tok.open : sub_last;
    end
  end

  always_ff @(posedge clk) begin
    tn_waddr_q <= cfg.plain ? WidxW'(sub_tok.iter) : sub_addr;
    if (clear_we) begin
      d_q      <= '0;
      borrow_q <= 1'b0;
      sel_tn_q <= 1'b0;
    end else begin
      if (cfg.plain) d_q <= open_low_q;
      else if (sub_last) d_q <= diff[WordW-1:0];
      if (sub_last) borrow_q <= diff[WordW];
      if (sub_tok.close_final) sel_tn_q <= (x_q[ColW-1:WordW] != '0) || !diff[WordW];
    end
  end

  assign col_tn_we = tn_we_q;
  assign col_tn_waddr = tn_waddr_q;
  assign col_tn_wdata = d_q;

  // OUTPUT PASS
  logic pass_start;
  logic out_plain_q, out_sel_tn_q;
  logic [OutCountW-1:0] out_count_q, rd_index_q, wr_index_q;
  logic [LenW-1:0] out_len_b_q;
  logic [2:0] out_dst_q;
  logic rd_fire, rd_use_tn, inflight_q, inflight_tn_q;
  logic [WordW-1:0] fifo_q[OutFifoDepth];
  logic [FifoAw-1:0] fifo_wr_q, fifo_rd_q;
  logic [FifoAw:0] fifo_count_q;
  logic pop, pop_last;

  assign pass_start = tok[SelStage].close_final;
  assign rd_use_tn = out_plain_q ? rd_index_q < OutCountW'(out_len_b_q) : out_sel_tn_q;
  assign rd_fire = out_active_q && rd_index_q != out_count_q &&
      (fifo_count_q + (FifoAw + 1)'(inflight_q)) < (FifoAw + 1)'(OutFifoDepth);
  assign out_rd_addr = WidxW'(rd_index_q);
  assign t_out_addr = out_plain_q ? WidxW'(rd_index_q - OutCountW'(out_len_b_q)) :
      WidxW'(rd_index_q);
  assign t_out_re = rd_fire && !rd_use_tn;
  assign tn_out_re = rd_fire && rd_use_tn;

  assign out_valid = fifo_count_q != '0;
  assign out_data = fifo_q[fifo_rd_q];
  assign out_addr = WidxW'(wr_index_q);
  assign out_dst = out_dst_q;
  assign pop = out_valid && out_ready;
  assign pop_last = pop && wr_index_q == out_count_q - OutCountW'(1);

  always_ff @(posedge clk) begin
    if (pass_start) begin
      out_plain_q  <= cfg.plain;
      out_sel_tn_q <= sel_tn_q;
      out_len_b_q  <= len_b;
      out_dst_q    <= cfg.dst;
      out_count_q  <= cfg.plain ? OutCountW'(len_a) + OutCountW'(len_b) : OutCountW'(len_a);
    end
    if (clear_we) begin
      for (int k = 0; k < OutFifoDepth; k++) fifo_q[k] <= '0;
    end else if (inflight_q) begin
      fifo_q[fifo_wr_q] <= inflight_tn_q ? tn_rdata : t_rdata;
    end
    inflight_tn_q <= rd_use_tn;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      computing_q  <= 1'b0;
      out_active_q <= 1'b0;
      rd_index_q   <= '0;
      wr_index_q   <= '0;
      inflight_q   <= 1'b0;
      fifo_wr_q    <= '0;
      fifo_rd_q    <= '0;
      fifo_count_q <= '0;
      product_done <= 1'b0;
    end else begin
      if (start) computing_q <= 1'b1;
      else if (pass_start) computing_q <= 1'b0;

      if (pass_start) begin
        out_active_q <= 1'b1;
        rd_index_q   <= '0;
        wr_index_q   <= '0;
      end else if (pop_last) begin
        out_active_q <= 1'b0;
      end

      inflight_q <= rd_fire;
      if (rd_fire) rd_index_q <= rd_index_q + OutCountW'(1);
      if (inflight_q) fifo_wr_q <= fifo_wr_q + FifoAw'(1);
      if (pop) begin
        fifo_rd_q  <= fifo_rd_q + FifoAw'(1);
        wr_index_q <= wr_index_q + OutCountW'(1);
      end
      fifo_count_q <= fifo_count_q + (FifoAw + 1)'(inflight_q) - (FifoAw + 1)'(pop);
      product_done <= pop_last;
    end
  end

  assign busy = computing_q || out_active_q;

endmodule
