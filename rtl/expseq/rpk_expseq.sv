// Exponent sequencer: runs one micro-programmed routine per job.
module rpk_expseq
  import rpk_pkg::*;
  import rpk_expseq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    rpk_job_if.seq job,
    rpk_spad_if.requester spad,
    rpk_pair_if.seq pair,
    rpk_buf_if.requester pair_buf,
    rpk_addinv_if.seq addinv,
    rpk_buf_if.requester addinv_buf,

    /* verilator lint_off UNUSEDSIGNAL */  // entropy is not used by the routines of this build
    input  logic             trng_valid,
    output logic             trng_ready,
    input  logic [WordW-1:0] trng_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_RUN,
    SEQ_ABORT,
    SEQ_DRAIN,
    SEQ_CLEAR,
    SEQ_CLEAR_WAIT
  } seq_state_e;

  localparam int unsigned OutstandingW = 3;
  localparam int unsigned RepeatW = 4;

  // A unit may show its new idle or busy state a cycle or two after an
  // abort or clear pulse, so both are sampled only after this many cycles.
  localparam logic [1:0] SettleCycles = 2'd3;

  // JOB STATE
  seq_state_e                    state_q;
  logic       [         PcW-1:0] pc_q;
  logic       [        LenW-1:0] words_q;
  logic       [       BitsW-1:0] ebits_q;
  logic       [        LenW-1:0] ewords_q;
  logic       [     BitIdxW-1:0] top_shift_q;
  logic       [     RepeatW-1:0] squarings_q;  // 6 + j for s = m * 2^j
  logic       [     RepeatW-1:0] repeat_q;
  logic                          launched_q;
  logic                          check_q;
  logic       [             1:0] settle_q;

  // UNIT REQUESTS
  pair_step_t                    step_q;
  logic                          step_valid_q;
  ai_cmd_t                       ai_cmd_q;
  logic                          ai_valid_q;
  logic                          ai_done_q;
  logic                          ai_flag_q;
  logic                          pair_abort_q;
  logic                          pair_clear_q;
  logic                          ai_abort_q;
  logic       [OutstandingW-1:0] outstanding0_q;
  logic       [OutstandingW-1:0] outstanding1_q;

  // RECORD
  logic                          done_q;
  status_e                       status_q;
  logic       [      CountW-1:0] products0_q;
  logic       [      CountW-1:0] products1_q;

  // ROUTINE TABLE
  instr_t                        instr;
  logic       [         PcW-1:0] entry;

  // MOVER
  logic                          mover_start;
  logic       [        LenW-1:0] mover_count;
  logic                          mover_flush;
  logic                          mover_busy;
  logic                          mover_spad_req;
  logic                          mover_spad_we;
  logic       [      SpadAw-1:0] mover_spad_addr;
  logic       [       WordW-1:0] mover_spad_wdata;
  logic                          mover_spad_gnt;
  logic                          word_fire;
  logic       [        LenW-1:0] word_index;
  logic       [       WordW-1:0] word_data;

  // OPERAND CHECKS
  logic                          modulus_even;
  logic                          modulus_length_bad;

  // RECODER
  logic                          msd_start;
  logic                          msd_busy;
  logic                          msd_read_req;
  logic       [      SpadAw-1:0] msd_read_addr;
  logic                          msd_read_gnt;
  logic                          msd_step_valid;
  logic                          msd_square;
  logic                          msd_multiply;
  logic                          msd_negative;
  logic                          msd_take;
  logic                          negative_seen;

  // ENGINE DECISIONS
  logic                          running;
  logic                          quiet;
  logic                          advance;
  logic                          jump;
  logic                          condition;
  logic                          step_load;
  pair_step_t                    step_next;
  logic                          step_fire;
  logic                          ai_load;
  logic                          ai_fire;
  logic                          finish;
  logic                          drained;

  rpk_expseq_rom u_rom (
      .opcode(job.params.opcode),
      .pc    (pc_q),
      .entry (entry),
      .instr (instr)
  );

  // SQUARINGS FOR R^2
  function automatic logic [RepeatW-1:0] squarings_of(logic [LenW-1:0] words);
    logic [RepeatW-1:0] count;
    logic               found;
    count = RepeatW'(6);
    found = 1'b0;
    for (int i = 0; i < LenW - 1; i++) begin
      if (words[i]) found = 1'b1;
      else if (!found) count = count + 1'b1;
    end
    return count;
  endfunction

  // BRANCH CONDITION
  always_comb begin
    unique case (instr.cond)
      C_ALWAYS: condition = 1'b1;
      C_EVEN:   condition = modulus_even;
      C_LENGTH: condition = modulus_length_bad;
      C_FLAG:   condition = ai_flag_q;
      C_NO_NEG: condition = !negative_seen;
      default:  condition = 1'b0;
    endcase
  end

  // STEP CONTENTS
  always_comb begin
    step_next = '0;
    step_next.len_a = words_q;
    if (instr.op == I_MSD) begin
      step_next.p_region = RegS;
      step_next.q_region = msd_negative ? RegD : RegC;
      step_next.mont0 = '{en: msd_square, plain: 1'b0, bsrc: BSRC_P, dst: {1'b0, RegS}};
      step_next.mont1 = '{
          en: msd_multiply,
          plain: 1'b0,
          bsrc: BSRC_P,
          dst: {1'b0, msd_negative ? RegD : RegC}
      };
    end else begin
      step_next.p_region = instr.p_region;
      step_next.q_region = instr.q_region;
      step_next.mont0 = instr.mont0;
      step_next.mont1 = instr.mont1;
    end
  end

  // ENGINE
  assign running = (state_q == SEQ_RUN) && !job.abort;
  assign quiet = !mover_busy && !msd_busy && !step_valid_q && !ai_valid_q && pair.idle &&
      !addinv.busy && (outstanding0_q == '0) && (outstanding1_q == '0);
  assign drained = (state_q == SEQ_DRAIN) && (settle_q == '0) && !mover_busy && !msd_busy &&
      pair.idle && !addinv.busy;
  assign step_fire = step_valid_q && pair.step_ready;
  assign ai_fire = ai_valid_q && addinv.cmd_ready;

  always_comb begin
    advance     = 1'b0;
    jump        = 1'b0;
    mover_start = 1'b0;
    msd_start   = 1'b0;
    msd_take    = 1'b0;
    step_load   = 1'b0;
    ai_load     = 1'b0;
    finish      = 1'b0;

    if (running) begin
      unique case (instr.op)
        I_MOVE: begin
          mover_start = !launched_q && !mover_busy;
          advance     = launched_q && !mover_busy;
        end
        I_STEP: begin
          step_load = !step_valid_q;
          advance   = step_fire && (!instr.repeat_r2 || (repeat_q + 1'b1 == squarings_q));
        end
        I_MSD: begin
          msd_start = !launched_q;
          msd_take  = launched_q && !step_valid_q && msd_step_valid;
          step_load = msd_take;
          advance   = launched_q && !step_valid_q && !msd_busy;
        end
        I_AI: begin
          ai_load = !ai_valid_q;
          advance = ai_fire;
        end
        I_AI_WAIT: advance = ai_done_q;
        I_PAIR_WAIT: begin
          advance = !step_valid_q && pair.idle && (outstanding0_q == '0) &&
              (outstanding1_q == '0);
        end
        I_BRANCH: begin
          jump    = condition;
          advance = !condition;
        end
        I_DONE: finish = quiet;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= SEQ_IDLE;
      pc_q        <= '0;
      words_q     <= '0;
      ebits_q     <= '0;
      ewords_q    <= '0;
      top_shift_q <= '0;
      squarings_q <= '0;
      repeat_q    <= '0;
      launched_q  <= 1'b0;
      check_q     <= 1'b0;
      settle_q    <= '0;
      done_q      <= 1'b0;
      status_q    <= ST_OK;
    end else begin
      done_q <= 1'b0;
      if (settle_q != '0) settle_q <= settle_q - 1'b1;

      unique case (state_q)
        SEQ_IDLE: begin
          if (job.start) begin
            state_q     <= SEQ_RUN;
            pc_q        <= entry;
            words_q     <= job.params.words;
            ebits_q     <= job.params.ebits;
            ewords_q    <= job.params.ewords;
            top_shift_q <= job.params.bits[BitIdxW-1:0] - 1'b1;
            squarings_q <= squarings_of(job.params.words);
            repeat_q    <= '0;
            launched_q  <= 1'b0;
            check_q     <= 1'b0;
          end
        end

        SEQ_RUN: begin
          if (job.abort) begin
            state_q  <= SEQ_ABORT;
            settle_q <= SettleCycles;
          end else if (finish) begin
            state_q  <= SEQ_IDLE;
            done_q   <= 1'b1;
            status_q <= instr.status;
          end else begin
            if (mover_start) begin
              launched_q <= 1'b1;
              check_q    <= instr.check;
            end
            if (msd_start) launched_q <= 1'b1;
            if (step_fire && instr.repeat_r2) begin
              repeat_q <= advance ? '0 : repeat_q + 1'b1;
            end
            if (advance) begin
              pc_q       <= pc_q + 1'b1;
              launched_q <= 1'b0;
            end else if (jump) begin
              pc_q <= instr.target;
            end
          end
        end

        // Units and mover drain before the clear.
        SEQ_ABORT, SEQ_DRAIN: begin
          state_q <= drained ? SEQ_CLEAR : SEQ_DRAIN;
        end

        SEQ_CLEAR: begin
          if (ai_fire) begin
            state_q  <= SEQ_CLEAR_WAIT;
            settle_q <= SettleCycles;
          end
        end

        SEQ_CLEAR_WAIT: begin
          if (settle_q == '0 && ai_done_q && pair.idle) begin
            state_q  <= SEQ_IDLE;
            done_q   <= 1'b1;
            status_q <= ST_ABORTED;
          end
        end

        default: state_q <= SEQ_IDLE;
      endcase
    end
  end

  // PAIR STEPS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid_q   <= 1'b0;
      step_q         <= '0;
      pair_abort_q   <= 1'b0;
      pair_clear_q   <= 1'b0;
      outstanding0_q <= '0;
      outstanding1_q <= '0;
    end else begin
      pair_abort_q <= (state_q == SEQ_RUN) && job.abort;
      pair_clear_q <= drained;

      // A pending step stays valid through the pair abort pulse, because the
      // pair sees only its own abort.
      if (state_q != SEQ_RUN) begin
        step_valid_q <= 1'b0;
      end else if (step_load) begin
        step_q       <= step_next;
        step_valid_q <= 1'b1;
      end else if (step_fire) begin
        step_valid_q <= 1'b0;
      end

      // A product that ends as the abort reaches the pair still pulses
      // product_done, so the counts are held at zero outside a running routine.
      if (state_q != SEQ_RUN || job.abort) begin
        outstanding0_q <= '0;
        outstanding1_q <= '0;
      end else begin
        outstanding0_q <= outstanding0_q + OutstandingW'(step_fire && step_q.mont0.en) -
            OutstandingW'(pair.product_done[0]);
        outstanding1_q <= outstanding1_q + OutstandingW'(step_fire && step_q.mont1.en) -
            OutstandingW'(pair.product_done[1]);
      end
    end
  end

  // ADD/INV COMMANDS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ai_valid_q <= 1'b0;
      ai_cmd_q   <= '0;
      ai_done_q  <= 1'b0;
      ai_flag_q  <= 1'b0;
      ai_abort_q <= 1'b0;
    end else begin
      ai_abort_q <= (state_q == SEQ_RUN) && job.abort;

      // Withdrawn with the add/inv abort pulse, like a pending step.
      if (state_q == SEQ_ABORT) begin
        ai_valid_q <= 1'b0;
      end else if (drained) begin
        ai_cmd_q   <= '{op: AI_CLEAR, words: words_q, dst: 3'd0, a: 3'd0, b: 3'd0};
        ai_valid_q <= 1'b1;
        ai_done_q  <= 1'b0;
      end else if (ai_load) begin
        ai_cmd_q <= '{
            op: instr.ai_op,
            words: words_q,
            dst: instr.ai_dst,
            a: instr.ai_a,
            b: instr.ai_b
        };
        ai_valid_q <= 1'b1;
        ai_done_q <= 1'b0;
      end else if (ai_fire) begin
        ai_valid_q <= 1'b0;
      end

      if (addinv.done) begin
        ai_done_q <= 1'b1;
        ai_flag_q <= addinv.flag;
      end
    end
  end

  // PRODUCT COUNTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      products0_q <= '0;
      products1_q <= '0;
    end else if (state_q == SEQ_IDLE && job.start) begin
      products0_q <= '0;
      products1_q <= '0;
    end else if (state_q != SEQ_IDLE) begin
      products0_q <= products0_q + CountW'(pair.product_done[0]);
      products1_q <= products1_q + CountW'(pair.product_done[1]);
    end
  end

  // MOVER
  always_comb begin
    unique case (instr.count)
      CNT_EWORDS: mover_count = ewords_q;
      CNT_ONE:    mover_count = LenW'(1);
      default:    mover_count = words_q;
    endcase
  end

  assign mover_flush = (state_q == SEQ_ABORT);

  rpk_expseq_mover u_mover (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (mover_start),
      .src         (instr.src),
      .dst         (instr.dst),
      .count       (mover_count),
      .flush       (mover_flush),
      .busy        (mover_busy),
      .spad_req    (mover_spad_req),
      .spad_we     (mover_spad_we),
      .spad_addr   (mover_spad_addr),
      .spad_wdata  (mover_spad_wdata),
      .spad_gnt    (mover_spad_gnt),
      .spad_rvalid (spad.rvalid),
      .spad_rdata  (spad.rdata),
      .pair_buf    (pair_buf),
      .addinv_buf  (addinv_buf),
      .stream_valid(pair.stream_valid),
      .stream_ready(pair.stream_ready),
      .stream_data (pair.stream_data),
      .word_fire   (word_fire),
      .word_index  (word_index),
      .word_data   (word_data)
  );

  // OPERAND CHECKS
  rpk_expseq_check u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (state_q == SEQ_IDLE && job.start),
      .enable    (check_q),
      .top_shift (top_shift_q),
      .words     (words_q),
      .word_fire (word_fire),
      .word_index(word_index),
      .word_data (word_data),
      .even      (modulus_even),
      .length_bad(modulus_length_bad)
  );

  // RECODER
  rpk_expseq_recoder u_recoder (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (msd_start),
      .binary       (instr.binary),
      .stop         (mover_flush),
      .ebits        (ebits_q),
      .ewords       (ewords_q),
      .busy         (msd_busy),
      .read_req     (msd_read_req),
      .read_addr    (msd_read_addr),
      .read_gnt     (msd_read_gnt),
      .read_rvalid  (spad.rvalid),
      .read_data    (spad.rdata),
      .step_valid   (msd_step_valid),
      .square       (msd_square),
      .multiply     (msd_multiply),
      .negative     (msd_negative),
      .step_take    (msd_take),
      .negative_seen(negative_seen)
  );

  // SCRATCHPAD PORT
  // The mover has priority. The recoder reads only inside an MSD
  // instruction, when the mover is idle.
  always_comb begin
    spad.req       = mover_spad_req || msd_read_req;
    spad.we        = mover_spad_req && mover_spad_we;
    spad.addr      = mover_spad_req ? mover_spad_addr : msd_read_addr;
    spad.wdata     = mover_spad_wdata;
    mover_spad_gnt = mover_spad_req && spad.gnt;
    msd_read_gnt   = !mover_spad_req && msd_read_req && spad.gnt;
  end

  // OUTPUTS
  assign pair.step        = step_q;
  assign pair.step_valid  = step_valid_q;
  assign pair.abort       = pair_abort_q;
  assign pair.clear       = pair_clear_q;

  assign addinv.cmd       = ai_cmd_q;
  assign addinv.cmd_valid = ai_valid_q;
  assign addinv.abort     = ai_abort_q;

  assign job.idle         = (state_q == SEQ_IDLE);
  assign job.done         = done_q;
  assign job.status       = status_q;
  assign job.products0    = products0_q;
  assign job.products1    = products1_q;

  assign trng_ready       = 1'b0;

endmodule
