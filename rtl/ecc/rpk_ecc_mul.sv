// Stream control of the two field multipliers of the elliptic-curve engine.
module rpk_ecc_mul
  import rpk_pkg::*;
  import rpk_mont_pkg::*;
  import rpk_ecc_pkg::*;
  import rpk_ecc_curve_pkg::*;
(
    input logic                         clk,         // stream control
    input logic                   [1:0] mont_clk,    // gated clocks of mont0 and mont1
    input logic                         rst_n,
          rpk_ecc_mul_if.mul            ctl,
          rpk_ecc_rf_port_if.unit       mont0_port,
          rpk_ecc_rf_port_if.unit       mont1_port
);

  localparam int unsigned Units = 2;

  // CLEAR
  // The top bit of the counter marks a running clear and the low bits give
  // the T address. Neither abort nor a second pulse ends it early.
  logic [WidxW:0] clear_count_q;
  logic clearing;
  logic clear_start;
  logic flush;

  assign clearing    = clear_count_q[WidxW];
  assign clear_start = ctl.clear && !clearing;
  assign flush       = ctl.abort || clear_start;

  always_ff @(posedge clk) begin
    if (!rst_n) clear_count_q <= '0;
    else if (clear_start) clear_count_q <= {1'b1, WidxW'(0)};
    else if (clearing) clear_count_q <= clear_count_q + (WidxW + 1)'(1);
  end

  assign ctl.clearing = clearing;

  // JOB CONSTANTS
  // n0' and s are registered, because the quotient multiplier of rpk_mont
  // needs nearly half the cycle from its port and s would otherwise reach
  // ctl.ready through the step acceptance of rpk_mont_gen. Both are fixed
  // for the whole job, long before its first product is issued.
  logic [WordW-1:0] n0_q;
  logic [ LenW-1:0] job_words_q;

  always_ff @(posedge clk) begin
    n0_q        <= curve_n0(ctl.curve);
    job_words_q <= ctl.words;
  end

  // INSTANCES
  // Each instance has its own command and slot generator. The rf port
  // signals are gathered into arrays so that one loop body serves both.
  logic [Units-1:0] rd_en, wr_en;
  logic [RegW-1:0] rd_reg_a[Units], rd_reg_b[Units], wr_reg[Units];
  logic [RegWordW-1:0] rd_word[Units], wr_word[Units];
  logic [WordW-1:0] rd_data_a[Units], rd_data_b[Units], wr_data[Units];
  logic [Units-1:0] unit_busy, unit_start, unit_done;

  for (genvar u = 0; u < Units; u++) begin : g_unit
    ecc_mul_cmd_t cmd_q;
    logic accept, plain, cmd_plain;
    logic gen_ready;
    /* verilator lint_off UNUSEDSIGNAL */  // readiness alone decides acceptance
    logic gen_idle;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [LenW-1:0] len_b, cmd_len_b, words;
    slot_t slot;
    logic stream_read;
    logic [RegW-1:0] out_reg_q;
    logic [WordW-1:0] n_word_q;
    mont_cfg_t cfg;
    logic out_valid;
    logic [WordW-1:0] out_data;
    /* verilator lint_off UNUSEDSIGNAL */  // word indices stay below RegWords
    logic [WidxW-1:0] stream_addr, out_addr;
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // results always go to out_reg_q
    logic [2:0] out_dst;
    /* verilator lint_on UNUSEDSIGNAL */

    assign plain = ctl.cmd[u].op == MUL_PLAIN;
    assign accept = ctl.valid[u] && ctl.ready[u];
    assign unit_start[u] = accept;
    assign ctl.ready[u] = gen_ready && !clearing && !ctl.abort && !ctl.clear;

    always_ff @(posedge clk) begin
      if (accept) cmd_q <= ctl.cmd[u];
    end

    // one B word for a plain product
    assign len_b = plain ? LenW'(1) : job_words_q;

    rpk_mont_gen u_gen (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (flush),
        .start      (accept),
        .plain      (plain),
        .drain      (plain),
        .len_a      (job_words_q),
        .len_b      (len_b),
        .busy       (unit_busy[u]),
        .ready      (gen_ready),
        .idle       (gen_idle),
        .words      (words),
        .slot       (slot),
        .stream_read(stream_read),
        .stream_addr(stream_addr)
    );

    // STREAM READS
    // A is register a and B register b, both read through the port with the
    // timing of the operand file, so the words reach the instance at
    // OperandStage. The modulus words come from the curve table instead.
    assign rd_en[u]    = stream_read;
    assign rd_reg_a[u] = cmd_q.a;
    assign rd_reg_b[u] = cmd_q.b;
    assign rd_word[u]  = RegWordW'(stream_addr);

    always_ff @(posedge clk) begin
      if (clearing) n_word_q <= '0;
      else if (stream_read) n_word_q <= curve_p(ctl.curve, RegWordW'(stream_addr));
    end

    // The next command may be accepted while this output pass still runs,
    // so the destination is taken at the final close.
    always_ff @(posedge clk) begin
      if (slot.close_final) out_reg_q <= cmd_q.dst;
    end

    assign cmd_plain = cmd_q.op == MUL_PLAIN;
    assign cmd_len_b = cmd_plain ? LenW'(1) : job_words_q;
    assign cfg = '{en: 1'b1, plain: cmd_plain, bsrc: BSRC_Q, dst: 3'd0};

    rpk_mont u_mont (
        .clk         (mont_clk[u]),
        .rst_n       (rst_n),
        .a_from_q    (1'b0),
        .flush       (flush),
        .start       (accept),
        .cfg         (cfg),
        .len_a       (job_words_q),
        .len_b       (cmd_len_b),
        .words       (words),
        .slot        (slot),
        .p_word      (rd_data_a[u]),
        .q_word      (rd_data_b[u]),
        .n_word      (n_word_q),
        .n0_prime    (n0_q),
        .clear_we    (clearing),
        .clear_addr  (clear_count_q[WidxW-1:0]),
        .out_valid   (out_valid),
        .out_ready   (1'b1),
        .out_data    (out_data),
        .out_addr    (out_addr),
        .out_dst     (out_dst),
        .busy        (unit_busy[u]),
        .product_done(unit_done[u])
    );

    assign wr_en[u]   = out_valid;
    assign wr_reg[u]  = out_reg_q;
    assign wr_word[u] = RegWordW'(out_addr);
    assign wr_data[u] = out_data;
  end

  // RF PORTS
  assign mont0_port.rd_en    = rd_en[0];
  assign mont0_port.rd_reg_a = rd_reg_a[0];
  assign mont0_port.rd_reg_b = rd_reg_b[0];
  assign mont0_port.rd_word  = rd_word[0];
  assign mont0_port.wr_en    = wr_en[0];
  assign mont0_port.wr_reg   = wr_reg[0];
  assign mont0_port.wr_word  = wr_word[0];
  assign mont0_port.wr_data  = wr_data[0];
  assign rd_data_a[0]        = mont0_port.rd_data_a;
  assign rd_data_b[0]        = mont0_port.rd_data_b;

  assign mont1_port.rd_en    = rd_en[1];
  assign mont1_port.rd_reg_a = rd_reg_a[1];
  assign mont1_port.rd_reg_b = rd_reg_b[1];
  assign mont1_port.rd_word  = rd_word[1];
  assign mont1_port.wr_en    = wr_en[1];
  assign mont1_port.wr_reg   = wr_reg[1];
  assign mont1_port.wr_word  = wr_word[1];
  assign mont1_port.wr_data  = wr_data[1];
  assign rd_data_a[1]        = mont1_port.rd_data_a;
  assign rd_data_b[1]        = mont1_port.rd_data_b;

  // STATUS
  // Busy covers the accepting cycle, because a clock gate enabled from it
  // must let the instance see its own start.
  assign ctl.busy            = unit_busy | unit_start;
  assign ctl.done            = unit_done;

endmodule
