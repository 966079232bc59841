// Add, subtract, compare, R^2 and inverse unit with its own operand buffers.
module rpk_addinv
  import rpk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    rpk_addinv_if.addinv ctl,
    rpk_buf_if.responder buf_port
);
  import rpk_addinv_pkg::*;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PASS,
    ST_N0_READ,
    ST_N0_START,
    ST_N0_RUN
  } state_e;

  // COMMAND STATE
  state_e                  state;
  ai_pass_e                pass;
  ai_op_e                  op;
  logic      [   LenW-1:0] words;
  logic      [BufSelW-1:0] dst;
  logic      [BufSelW-1:0] src_a;
  logic      [BufSelW-1:0] src_b;
  logic      [   LenW-1:0] cycle;  // beat index, then drain
  logic      [  IterW-1:0] remaining;  // doublings or GCD iterations left
  logic                    done_q;
  logic                    flag_q;
  logic      [  WordW-1:0] n0_reg;

  // GCD values u and v and their cofactors A and C, renamed between passes
  logic      [BufSelW-1:0] ptr_u;
  logic      [BufSelW-1:0] ptr_v;
  logic      [BufSelW-1:0] ptr_a;
  logic      [BufSelW-1:0] ptr_c;

  // Decisions taken from the previous pass
  logic                    dec_sel;
  logic                    dec_odd;
  logic                    dec_lt;
  logic                    dec_a_below_c;
  logic                    dec_c_below_a;
  logic                    dec_v_one;
  logic                    swap;

  logic                    cmd_fire;
  logic                    abort_now;
  logic                    clearing;
  logic      [   LenW-1:0] pass_len;
  logic                    pass_start;
  logic                    pass_end;
  logic                    finish;
  logic                    finish_flag;

  ai_chain_t               chain;
  logic                    newton_done;
  logic      [  WordW-1:0] newton_result;

  assign cmd_fire      = ctl.cmd_valid && ctl.cmd_ready;
  assign clearing      = state == ST_PASS && pass == PASS_CLEAR;
  assign abort_now     = ctl.abort && state != ST_IDLE && !clearing;
  assign pass_len      = (pass == PASS_CLEAR) ? LenW'(MaxWords) : words;
  assign pass_start    = state == ST_PASS && cycle == '0;
  assign pass_end      = state == ST_PASS && cycle == pass_len + LenW'(PassDrain);
  assign swap          = dec_odd && dec_lt;

  assign ctl.cmd_ready = state == ST_IDLE && !ctl.abort;
  assign ctl.busy      = state != ST_IDLE;
  assign ctl.done      = done_q;
  assign ctl.flag      = flag_q;

  // Odd part m of s = m * 2^j
  function automatic logic [LenW-1:0] odd_part(input logic [LenW-1:0] count);
    logic [LenW-1:0] m;
    m = count;
    for (int k = 0; k < LenW - 1; k++) begin
      if (!m[0]) m = m >> 1;
    end
    return m;
  endfunction

  // GCD buffers other than a and N
  function automatic logic [3*BufSelW-1:0] gcd_buffers(input logic [BufSelW-1:0] a);
    unique case (a)
      3'd0: return {3'd1, 3'd2, 3'd3};
      3'd1: return {3'd0, 3'd2, 3'd3};
      3'd2: return {3'd0, 3'd1, 3'd3};
      default: return {3'd0, 3'd1, 3'd2};
    endcase
  endfunction

  // SEQUENCE
  always_comb begin
    finish = 1'b0;
    finish_flag = 1'b0;
    if (pass_end) begin
      unique case (pass)
        PASS_SCAN: begin
          finish = op == AI_CMP;
          finish_flag = chain.main_carry;
        end
        PASS_WRITE: begin
          finish = op != AI_R2 || remaining == IterW'(1);
          finish_flag = op == AI_ADDP && chain.main_carry;
        end
        PASS_INV_FINAL: begin
          finish = 1'b1;
          finish_flag = !dec_v_one;
        end
        PASS_CLEAR: finish = 1'b1;
        default: finish = 1'b0;
      endcase
    end
    if (state == ST_N0_RUN && newton_done) finish = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= ST_IDLE;
      pass      <= PASS_SCAN;
      op        <= AI_ADD;
      words     <= LenW'(1);
      dst       <= '0;
      src_a     <= '0;
      src_b     <= '0;
      cycle     <= '0;
      remaining <= '0;
      ptr_u     <= '0;
      ptr_v     <= '0;
      ptr_a     <= '0;
      ptr_c     <= '0;
      done_q    <= 1'b0;
      flag_q    <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (abort_now) begin
        state <= ST_IDLE;
        cycle <= '0;
      end else if (cmd_fire) begin
        op    <= ctl.cmd.op;
        words <= ctl.cmd.words;
        dst   <= ctl.cmd.dst;
        src_a <= ctl.cmd.a;
        src_b <= ctl.cmd.b;
        cycle <= '0;
        state <= ST_PASS;
        ptr_u <= ctl.cmd.a;
        {ptr_v, ptr_a, ptr_c} <= gcd_buffers(ctl.cmd.a);
        unique case (ctl.cmd.op)
          AI_ADD, AI_SUB, AI_CMP: pass <= PASS_SCAN;
          AI_ADDP:                pass <= PASS_WRITE;
          AI_R2: begin
            pass      <= PASS_R2_INIT;
            remaining <= IterW'(64) + IterW'(odd_part(ctl.cmd.words));
          end
          AI_INV: begin
            pass      <= PASS_INV_INIT;
            remaining <= {ctl.cmd.words, 7'd0};
          end
          AI_N0:                  state <= ST_N0_READ;
          default:                pass <= PASS_CLEAR;
        endcase
      end else if (finish) begin
        state  <= ST_IDLE;
        done_q <= 1'b1;
        flag_q <= finish_flag;
      end else if (state == ST_N0_READ) begin
        state <= ST_N0_START;
      end else if (state == ST_N0_START) begin
        state <= ST_N0_RUN;
      end else if (pass_end) begin
        cycle <= '0;
        unique case (pass)
          PASS_SCAN:     pass <= PASS_WRITE;
          PASS_WRITE: begin
            pass      <= PASS_SCAN;
            remaining <= remaining - IterW'(1);
          end
          PASS_R2_INIT:  pass <= PASS_SCAN;
          PASS_INV_INIT: pass <= PASS_INV_ITER;
          PASS_INV_ITER: begin
            if (swap) begin
              ptr_u <= ptr_v;
              ptr_v <= ptr_u;
              ptr_a <= ptr_c;
              ptr_c <= ptr_a;
            end
            remaining <= remaining - IterW'(1);
            if (remaining == IterW'(1)) pass <= PASS_INV_FINAL;
          end
          default:       pass <= PASS_SCAN;
        endcase
      end else if (state == ST_PASS) begin
        cycle <= cycle + LenW'(1);
      end
    end
  end

  // Decisions are taken once per pass, when its first beat issues.
  always_ff @(posedge clk) begin
    if (!rst_n || clearing) begin
      dec_sel       <= 1'b0;
      dec_odd       <= 1'b0;
      dec_lt        <= 1'b0;
      dec_a_below_c <= 1'b0;
      dec_c_below_a <= 1'b0;
      dec_v_one     <= 1'b0;
    end else if (pass_start) begin
      dec_sel       <= (op == AI_SUB) ? !chain.main_carry : chain.main_carry || chain.n_carry;
      dec_odd       <= chain.u_odd;
      dec_lt        <= chain.u_below_v;
      dec_a_below_c <= chain.a_below_c;
      dec_c_below_a <= chain.c_below_a;
      dec_v_one     <= chain.v_is_one;
    end
  end

  // N0' REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) n0_reg <= '0;
    else if (clearing) n0_reg <= '0;
    else if (!abort_now && state == ST_N0_RUN && newton_done) n0_reg <= newton_result;
  end

  // DATAPATH CONFIGURATION
  ai_dp_cfg_t cfg;

  always_comb begin
    cfg = '{
        main_p: SelZero,
        main_p_unit: 1'b0,
        unit_idx: '0,
        main_q: SelZero,
        main_sub: 1'b0,
        n_add: 1'b0,
        n_sub: 1'b0,
        n_parity: 1'b0,
        aux_p: SelZero,
        aux_q: SelZero,
        keep_v: SelZero,
        keep_c: SelZero,
        shift: 1'b0
    };
    unique case (pass)
      PASS_SCAN, PASS_WRITE: begin
        cfg.main_p = (op == AI_R2) ? dst : src_a;
        cfg.main_q = (op == AI_R2) ? dst : src_b;
        cfg.main_sub = op == AI_SUB || op == AI_CMP;
        cfg.n_sub = op != AI_SUB && op != AI_ADDP;
        cfg.n_add = op != AI_ADDP && ((pass == PASS_SCAN) ? op != AI_SUB : dec_sel);
      end
      PASS_R2_INIT: begin
        cfg.main_p_unit = 1'b1;
        cfg.unit_idx = words - LenW'(1);
      end
      PASS_INV_INIT: begin
        cfg.main_p_unit = 1'b1;
        cfg.aux_p = ptr_u;
        cfg.keep_v = AiSelN;
      end
      PASS_INV_ITER: begin
        cfg.aux_p = swap ? ptr_v : ptr_u;
        cfg.aux_q = !dec_odd ? SelZero : swap ? ptr_u : ptr_v;
        cfg.main_p = swap ? ptr_c : ptr_a;
        cfg.main_q = !dec_odd ? SelZero : swap ? ptr_a : ptr_c;
        cfg.main_sub = 1'b1;
        cfg.n_add = dec_odd && (swap ? dec_c_below_a : dec_a_below_c);
        cfg.n_parity = 1'b1;
        cfg.keep_v = swap ? ptr_u : ptr_v;
        cfg.keep_c = swap ? ptr_a : ptr_c;
        cfg.shift = 1'b1;
      end
      PASS_INV_FINAL: cfg.main_p = dec_v_one ? ptr_c : SelZero;
      default: ;
    endcase
  end

  // DATAPATH
  logic                          beat_valid;
  logic                          beat_last;
  logic [NumBufs-1:0][WordW-1:0] rf_rdata;
  logic                          out_valid;
  logic [  WidxW-1:0]            out_idx;
  logic [  WordW-1:0]            out_main;
  logic [  WordW-1:0]            out_aux;
  logic [  WordW-1:0]            out_keep_v;
  logic [  WordW-1:0]            out_keep_c;

  assign beat_valid = state == ST_PASS && cycle <= pass_len;
  assign beat_last  = cycle == pass_len;

  rpk_addinv_dp u_dp (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (abort_now),
      .beat_valid(beat_valid),
      .beat_last (beat_last),
      .beat_idx  (cycle),
      .cfg       (cfg),
      .buf_rdata (rf_rdata),
      .out_valid (out_valid),
      .out_idx   (out_idx),
      .out_main  (out_main),
      .out_aux   (out_aux),
      .out_keep_v(out_keep_v),
      .out_keep_c(out_keep_c),
      .chain     (chain)
  );

  // NEWTON ITERATION
  rpk_addinv_newton u_newton (
      .clk   (clk),
      .rst_n (rst_n),
      .flush (abort_now),
      .clear (clearing),
      .start (state == ST_N0_START),
      .n_word(rf_rdata[AiSelN]),
      .done  (newton_done),
      .n0_inv(newton_result)
  );

  // WRITE ROUTING
  function automatic logic [NumBufs-1:0] onehot(input logic [BufSelW-1:0] index);
    return (index < BufSelW'(NumBufs)) ? NumBufs'(1) << index : '0;
  endfunction

  logic [NumBufs-1:0] write_main;
  logic [NumBufs-1:0] write_aux;
  logic [NumBufs-1:0] write_keep_v;
  logic [NumBufs-1:0] write_keep_c;

  always_comb begin
    write_main   = '0;
    write_aux    = '0;
    write_keep_v = '0;
    write_keep_c = '0;
    unique case (pass)
      PASS_WRITE, PASS_R2_INIT, PASS_INV_FINAL: write_main = onehot(dst);
      PASS_INV_INIT: begin
        write_main   = onehot(ptr_a);
        write_keep_v = onehot(ptr_v);
        write_keep_c = onehot(ptr_c);
      end
      PASS_INV_ITER: begin
        write_aux  = onehot(swap ? ptr_v : ptr_u);
        write_main = onehot(swap ? ptr_c : ptr_a);
      end
      PASS_CLEAR: write_main = '1;
      default: ;
    endcase
  end

  // MOVER PORT
  logic port_read;
  logic port_write;
  logic read_pending;
  logic [BufSelW-1:0] read_sel;
  logic [WordW-1:0] read_word;

  assign buf_port.gnt = buf_port.req && state == ST_IDLE && !ctl.cmd_valid;
  assign port_read    = buf_port.gnt && !buf_port.we;
  assign port_write   = buf_port.gnt && buf_port.we;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending    <= 1'b0;
      buf_port.rvalid <= 1'b0;
      read_sel        <= '0;
    end else begin
      read_pending    <= port_read;
      buf_port.rvalid <= read_pending;
      read_sel        <= buf_port.sel;
    end
  end

  always_comb begin
    if (read_sel == AiSelN0) read_word = n0_reg;
    else if (read_sel < BufSelW'(NumBufs)) read_word = rf_rdata[read_sel];
    else read_word = '0;
  end

  always_ff @(posedge clk) begin
    if (clearing) buf_port.rdata <= '0;
    else if (read_pending) buf_port.rdata <= read_word;
  end

  // BUFFERS
  logic [NumBufs-1:0]            rf_we;
  logic [NumBufs-1:0][WidxW-1:0] rf_waddr;
  logic [NumBufs-1:0][WordW-1:0] rf_wdata;
  logic [NumBufs-1:0]            rf_re;
  logic [NumBufs-1:0][WidxW-1:0] rf_raddr;

  for (genvar k = 0; k < NumBufs; k++) begin : g_buf
    always_comb begin
      if (state == ST_IDLE) begin
        rf_we[k]    = port_write && buf_port.sel == BufSelW'(k);
        rf_waddr[k] = buf_port.addr;
        rf_wdata[k] = buf_port.wdata;
        rf_re[k]    = port_read && buf_port.sel == BufSelW'(k);
        rf_raddr[k] = buf_port.addr;
      end else begin
        rf_we[k]    = out_valid && (write_main[k] || write_aux[k] || write_keep_v[k] ||
                                    write_keep_c[k]);
        rf_waddr[k] = out_idx;
        if (write_aux[k]) rf_wdata[k] = out_aux;
        else if (write_keep_v[k]) rf_wdata[k] = out_keep_v;
        else if (write_keep_c[k]) rf_wdata[k] = out_keep_c;
        else rf_wdata[k] = out_main;
        // A clear reads word 0 on every beat, so that each read register ends
        // up holding the cleared word rather than the last operand word.
        rf_re[k]    = (beat_valid && !beat_last) || (state == ST_N0_READ && k == AiSelN);
        rf_raddr[k] = (state == ST_N0_READ || clearing) ? '0 : WidxW'(cycle);
      end
    end

    rpk_rf_1r1w #(
        .Depth(MaxWords),
        .Width(WordW)
    ) u_buf (
        .clk  (clk),
        .we   (rf_we[k]),
        .waddr(rf_waddr[k]),
        .wdata(rf_wdata[k]),
        .re   (rf_re[k]),
        .raddr(rf_raddr[k]),
        .rdata(rf_rdata[k])
    );
  end

endmodule
