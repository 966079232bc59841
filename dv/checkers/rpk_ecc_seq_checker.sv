// Port and hazard assertions of the point sequencer.
module rpk_ecc_seq_checker
  import rpk_pkg::*;
  import rpk_ecc_pkg::*;
  import rpk_ecc_curve_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job port
    input logic    job_start,
    input logic    job_abort,
    input logic    job_idle,
    input logic    job_done,
    input status_e job_status,
    /* verilator lint_off UNUSEDSIGNAL */  // only the curve, BLIND and s are needed
    input job_t    job_params,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CountW-1:0] trng_timeout,

    // sweep port
    input logic sweep_req,
    input logic sweep_busy,
    input logic sweep_boot_done,

    // multipliers
    input ecc_mul_cmd_t [1:0] mul_cmd,
    input logic         [1:0] mul_valid,
    input logic         [1:0] mul_ready,
    input logic         [1:0] mul_done,
    input logic         [1:0] mul_busy,
    input logic               mul_abort,
    input logic               mul_clear,
    input logic               mul_clearing,

    // ALU
    input ecc_alu_cmd_t             alu_cmd,
    input logic                     alu_valid,
    input logic                     alu_ready,
    input logic                     alu_done,
    input logic                     alu_busy,
    input logic                     alu_abort,
    input logic                     alu_clear,
    input logic                     alu_clearing,
    input logic                     scalar_valid,
    input logic         [WordW-1:0] scalar_word,

    // register file
    input logic rf_clear,
    input logic rf_clearing,

    input logic trng_valid,
    input logic trng_ready,

    // issue stage
    /* verilator lint_off UNUSEDSIGNAL */  // unit, op and with_next are checked
    input ecc_instr_t       head,
    input logic             head_valid,
    input ecc_instr_t       second,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             second_valid,
    input logic             running,       // a routine runs, no abort or timeout seen
    input logic             bit_take,
    input logic             ctl_issue,
    input logic       [1:0] depth,         // call stack

    // secret state after a clear
    input logic [ScalarWords*WordW-1:0] scalar_flat,
    input logic [  NumRandom*WordW-1:0] random_flat,
    input logic                         swap_bit
);

  // RECORDS OF ACCEPTED COMMANDS
  // Kept here from the unit ports alone. A command accepted in the same
  // cycle as another is not earlier than it.
  typedef struct {
    int unit;  // 0 and 1 products, 2 ALU
    int reads[$];
    int writes[$];
    logic streaming;  // products: sources read, result not streamable
    logic kload;
  } record_t;

  record_t records[$];

  function automatic void use_of_alu(ecc_alu_op_e op, logic [RegW-1:0] dst, logic [RegW-1:0] a,
                                     logic [RegW-1:0] b, ref int reads[$], ref int writes[$]);
    reads.delete();
    writes.delete();
    unique case (op)
      ALU_ADD, ALU_SUB, ALU_ADDC: begin
        reads  = '{int'(a), int'(b)};
        writes = '{int'(dst)};
      end
      ALU_SWAP: begin
        reads  = '{int'(a), int'(b)};
        writes = '{int'(a), int'(b)};
      end
      ALU_CMP, ALU_ZERO, ALU_KLOAD: reads = '{int'(a)};
      ALU_EQ: reads = '{int'(a), int'(b)};
      ALU_CONST, ALU_WORD: writes = '{int'(dst)};
      ALU_MOVE: begin
        reads  = '{int'(a)};
        writes = '{int'(dst)};
      end
      default: ;
    endcase
  endfunction

  // A product streams a register written by an earlier product once that
  // product's instance is ready again, and everything else after done.
  function automatic string hazard(int unit, int reads[$], int writes[$]);
    foreach (records[i]) begin
      logic read_open;
      read_open = records[i].unit == 2 || (records[i].streaming && !mul_ready[records[i].unit]);
      foreach (writes[w]) begin
        if (read_open && writes[w] inside {records[i].reads}) begin
          return $sformatf("register %0d written while unit %0d still reads it", writes[w],
                           records[i].unit);
        end
        if (writes[w] inside {records[i].writes} && (unit == 2 || records[i].unit == 2 ||
            (records[i].streaming && !mul_ready[records[i].unit]))) begin
          return $sformatf("register %0d written while unit %0d still writes it", writes[w],
                           records[i].unit);
        end
      end
      foreach (reads[r]) begin
        if (reads[r] inside {records[i].writes} && (unit == 2 || records[i].unit == 2 ||
            (records[i].streaming && !mul_ready[records[i].unit]))) begin
          return $sformatf("register %0d read before unit %0d wrote it", reads[r], records[i].unit);
        end
      end
    end
    return "";
  endfunction

  // E3 AND SOURCE RULES
  always @(posedge clk) begin
    if (!rst_n || !running) begin
      records.delete();
    end else begin
      record_t fresh[$];
      fresh.delete();
      // checks against the records before this cycle's acceptances
      for (int u = 0; u < 2; u++) begin
        if (mul_valid[u] && mul_ready[u]) begin
          record_t c;
          string   message;
          c.unit = u;
          c.reads = '{int'(mul_cmd[u].a), int'(mul_cmd[u].b)};
          c.writes = '{int'(mul_cmd[u].dst)};
          c.streaming = 1'b1;
          c.kload = 1'b0;
          message = hazard(u, c.reads, c.writes);
          a_product_hazard :
          assert (message == "")
          else $error("mont%0d command %p: %s", u, mul_cmd[u], message);
          fresh.push_back(c);
        end
      end
      if (alu_valid && alu_ready) begin
        record_t c;
        string   message;
        c.unit = 2;
        use_of_alu(alu_cmd.op, alu_cmd.dst, alu_cmd.a, alu_cmd.b, c.reads, c.writes);
        c.streaming = 1'b0;
        c.kload = alu_cmd.op == ALU_KLOAD;
        message = hazard(2, c.reads, c.writes);
        a_alu_hazard :
        assert (message == "")
        else $error("ALU command %p: %s", alu_cmd, message);
        fresh.push_back(c);
      end

      // completions, in order per unit
      for (int u = 0; u < 2; u++) begin
        foreach (records[i]) begin
          if (records[i].unit == u && records[i].streaming && mul_ready[u]) begin
            records[i].streaming = 1'b0;
          end
        end
        if (mul_done[u]) begin
          int found;
          found = -1;
          // A plain product's done comes before its ready, so a record may
          // still be streaming here.
          foreach (records[i]) begin
            if (found < 0 && records[i].unit == u) found = i;
          end
          a_mul_done_known :
          assert (found >= 0)
          else $error("mont%0d done without a command", u);
          if (found >= 0) records.delete(found);
        end
      end
      if (alu_done) begin
        int found;
        found = -1;
        foreach (records[i]) if (found < 0 && records[i].unit == 2) found = i;
        a_alu_done_known :
        assert (found >= 0)
        else $error("ALU done without a command");
        if (found >= 0) records.delete(found);
      end
      foreach (fresh[i]) records.push_back(fresh[i]);
    end
  end

  // PAIRS
  // Both products of a with_next pair are accepted in one cycle.
  logic pair_head;
  logic [1:0] mul_accept;

  assign pair_head = running && head_valid && head.with_next &&
      (head.unit == UNIT_MUL0 || head.unit == UNIT_MUL1);
  assign mul_accept = mul_valid & mul_ready;

  a_pair_together :
  assert property (@(posedge clk) disable iff (!rst_n) pair_head && mul_accept != '0 |->
      mul_accept == 2'b11);
  a_pair_shape :
  assert property (@(posedge clk) disable iff (!rst_n) pair_head && second_valid |->
      (second.unit == UNIT_MUL0 || second.unit == UNIT_MUL1) && second.unit != head.unit &&
      ecc_mul_op_e'(head.op[0]) == MUL_MONT && ecc_mul_op_e'(second.op[0]) == MUL_MONT);
  a_with_next_unit :
  assert property (@(posedge clk) disable iff (!rst_n) running && head_valid &&
      head.with_next |-> head.unit == UNIT_MUL0 || head.unit == UNIT_MUL1);

  // UNIT HANDSHAKES
  // A command offered and not taken may be withdrawn only in the cycle of
  // its unit's abort pulse.
  for (genvar u = 0; u < 2; u++) begin : g_mul
    a_mul_held :
    assert property (@(posedge clk) disable iff (!rst_n) mul_valid[u] && !mul_ready[u] &&
        !mul_abort |=> mul_abort || (mul_valid[u] && $stable(
        mul_cmd[u]
    )));
    // The scoreboard's stream rule takes the first ready after an accept.
    a_mul_ready_drops :
    assert property (@(posedge clk) disable iff (!rst_n) mul_valid[u] && mul_ready[u] |=>
        !mul_ready[u]);
  end

  a_alu_held :
  assert property (@(posedge clk) disable iff (!rst_n) alu_valid && !alu_ready && !alu_abort |=>
      alu_abort || (alu_valid && $stable(
      alu_cmd
  )));
  a_valid_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) (mul_valid != '0 || alu_valid) |->
      !job_idle);

  // SCALAR BIT
  // An own copy of the scalar register and ladder position gives the swap
  // bit that every ALU_SWAP must carry. No other command carries it.
  logic [ScalarWords-1:0][WordW-1:0] scalar_copy;
  int                                fill;
  int                                bit_position;
  int                                bits_taken;
  int                                ladder_bits;
  logic                              previous_bit;
  logic                              expected_swap;
  int                                kload_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      scalar_copy   = '0;
      fill          = 0;
      ladder_bits   = 0;
      bit_position  = 0;
      bits_taken    = 0;
      previous_bit  = 1'b0;
      expected_swap = 1'b0;
      kload_open    = 0;
    end else begin
      if (job_start && job_idle) begin
        ladder_bits =
            int'(curve_ladder_bits(curve_e'(job_params.slot[1:0]), job_params.flags[EccFlagBlind]));
        bit_position = ladder_bits - 1;
        bits_taken = 0;
        fill = 0;
        previous_bit = 1'b0;
        expected_swap = 1'b0;
        kload_open = 0;
      end
      if (scalar_valid && fill < ScalarWords) begin
        scalar_copy[fill] = scalar_word;
        fill++;
      end
      if (alu_valid && alu_ready && alu_cmd.op == ALU_KLOAD) kload_open++;
      if (bit_take) begin
        a_bit_count :
        assert (bits_taken < ladder_bits)
        else $error("more CTL_BIT than the %0d ladder bits", ladder_bits);
        a_bit_after_kload :
        assert (kload_open == 0 || fill >= int'(job_params.words) + 2)
        else $error("CTL_BIT before the scalar words arrived");
        expected_swap = scalar_copy[bit_position/WordW][bit_position%WordW] ^ previous_bit;
        previous_bit  = scalar_copy[bit_position/WordW][bit_position%WordW];
        bit_position--;
        bits_taken++;
      end
      if (ctl_issue && head.unit == UNIT_CTL && ecc_ctl_op_e'(head.op) == CTL_BIT_LAST) begin
        expected_swap = previous_bit;
      end
      if (alu_valid && alu_ready && alu_cmd.op == ALU_SWAP) begin
        a_swap_bit :
        assert (alu_cmd.cond == expected_swap)
        else $error("ALU_SWAP cond %b, expected %b", alu_cmd.cond, expected_swap);
      end
      if (alu_done && kload_open > 0 && fill >= int'(job_params.words) + 2) begin
        kload_open--;
        fill = 0;
      end
    end
  end

  a_cond_only_swap :
  assert property (@(posedge clk) disable iff (!rst_n) alu_cmd.op != ALU_SWAP |-> !alu_cmd.cond);

  // JOB PORT
  logic in_job;

  always_ff @(posedge clk) begin
    if (!rst_n) in_job <= 1'b0;
    else if (job_start && job_idle) in_job <= 1'b1;
    else if (job_done) in_job <= 1'b0;
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> job_idle);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |=> !job_done);
  a_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |-> in_job || job_abort);
  a_not_idle_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) in_job && !job_done |-> !job_idle);
  a_abort_status :
  assert property (@(posedge clk) disable iff (!rst_n) job_done && job_abort |->
      job_status == ST_ABORTED);

  // TRNG
  // Wait cycles in a row, counted here, decide the cycle in which ready must
  // drop for good.
  int   waited;
  logic timed_out;

  always @(posedge clk) begin
    if (!rst_n || (job_start && job_idle)) begin
      waited    = 0;
      timed_out = 1'b0;
    end else begin
      if (timed_out) begin
        a_trng_off :
        assert (!trng_ready)
        else $error("trng_ready after the entropy timeout");
      end
      if (trng_ready && !trng_valid) waited++;
      else waited = 0;
      if (trng_timeout != '0 && waited == int'(trng_timeout)) timed_out = 1'b1;
      if (job_done) timed_out = 1'b0;
    end
  end

  a_trng_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) trng_ready |-> running);
  a_trng_held :
  assert property (@(posedge clk) disable iff (!rst_n) trng_ready && !trng_valid |=>
      trng_ready || timed_out || job_abort);

  // CALL STACK
  a_stack_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_issue && head.unit == UNIT_CTL &&
      ecc_ctl_op_e'(head.op) == CTL_CALL |-> depth != 2'd2);
  a_stack_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_issue && head.unit == UNIT_CTL &&
      ecc_ctl_op_e'(head.op) == CTL_RET |-> depth != 2'd0);

  // CLEAR
  logic clear_seen;

  a_clear_together :
  assert property (@(posedge clk) disable iff (!rst_n) rf_clear == mul_clear &&
      mul_clear == alu_clear);
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mul_clear |-> mul_busy == '0 && !alu_busy);
  a_clear_busy :
  assert property (@(posedge clk) disable iff (!rst_n) mul_clear |-> sweep_busy);
  a_sweep_req :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_req |-> !sweep_busy && job_idle);
  a_sweep_answered :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_req |=> sweep_busy);
  a_boot_kept :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_boot_done |=> sweep_boot_done);

  always_ff @(posedge clk) begin
    if (!rst_n) clear_seen <= 1'b0;
    else if (mul_clear) clear_seen <= 1'b1;
    else if (!sweep_busy) clear_seen <= 1'b0;
  end

  // Every clear ends with every unit idle and every secret register zero.
  a_clear_ends_clean :
  assert property (@(posedge clk) disable iff (!rst_n) clear_seen && !sweep_busy |->
      !rf_clearing && !mul_clearing && !alu_clearing && mul_busy == '0 && !alu_busy &&
      scalar_flat == '0 && random_flat == '0 && !swap_bit);
  // A boot_done already high in the first sample after reset counts as a rise.
  a_boot_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_boot_done && !$past(
      rst_n && sweep_boot_done
  ) |-> clear_seen);

endmodule

bind rpk_ecc_seq rpk_ecc_seq_checker u_ecc_seq_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_start      (job.start),
    .job_abort      (job.abort),
    .job_idle       (job.idle),
    .job_done       (job.done),
    .job_status     (job.status),
    .job_params     (job.params),
    .trng_timeout   (job.trng_timeout),
    .sweep_req      (sweep.req),
    .sweep_busy     (sweep.busy),
    .sweep_boot_done(sweep.boot_done),
    .mul_cmd        (mul.cmd),
    .mul_valid      (mul.valid),
    .mul_ready      (mul.ready),
    .mul_done       (mul.done),
    .mul_busy       (mul.busy),
    .mul_abort      (mul.abort),
    .mul_clear      (mul.clear),
    .mul_clearing   (mul.clearing),
    .alu_cmd        (alu.cmd),
    .alu_valid      (alu.valid),
    .alu_ready      (alu.ready),
    .alu_done       (alu.done),
    .alu_busy       (alu.busy),
    .alu_abort      (alu.abort),
    .alu_clear      (alu.clear),
    .alu_clearing   (alu.clearing),
    .scalar_valid   (alu.scalar_valid),
    .scalar_word    (alu.scalar_word),
    .rf_clear       (rf.clear),
    .rf_clearing    (rf.clearing),
    .trng_valid     (trng_valid),
    .trng_ready     (trng_ready),
    .head           (head),
    .head_valid     (head_valid),
    .second         (second),
    .second_valid   (second_valid),
    .running        (run),
    .bit_take       (bit_take),
    .ctl_issue      (ctl_issue),
    .depth          (depth_q),
    .scalar_flat    (u_scalar.scalar_q),
    .random_flat    (u_scalar.random_q),
    .swap_bit       (swap_bit)
);
