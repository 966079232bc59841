// Port assertions of the exponent sequencer.
module rpk_expseq_checker
  import rpk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job port
    input logic job_start,
    input logic job_abort,
    input logic job_idle,
    input logic job_done,

    // scratchpad port
    input logic              spad_req,
    input logic              spad_gnt,
    input logic              spad_we,
    input logic [SpadAw-1:0] spad_addr,
    input logic [ WordW-1:0] spad_wdata,

    // pair steps
    input pair_step_t       step,
    input logic             step_valid,
    input logic             step_ready,
    input logic             pair_abort,
    input logic             pair_clear,
    input logic             pair_clearing,
    input logic             pair_idle,
    input logic       [2:0] outstanding0,
    input logic       [2:0] outstanding1,

    // pair buffers
    input logic             pair_buf_req,
    input logic             pair_buf_gnt,
    input logic             pair_buf_we,
    input logic [      2:0] pair_buf_sel,
    input logic [WidxW-1:0] pair_buf_addr,
    input logic [WordW-1:0] pair_buf_wdata,

    // add/inv commands
    input ai_cmd_t ai_cmd,
    input logic    ai_valid,
    input logic    ai_ready,
    input logic    ai_abort,
    input logic    ai_done,

    // add/inv buffers
    input logic             ai_buf_req,
    input logic             ai_buf_gnt,
    input logic             ai_buf_we,
    input logic [      2:0] ai_buf_sel,
    input logic [WidxW-1:0] ai_buf_addr,
    input logic [WordW-1:0] ai_buf_wdata,

    input logic trng_valid,
    input logic trng_ready,
    input logic entropy_timeout,
    input logic flushing,  // the cycle after a job abort or an entropy timeout

    // sequencer state
    input logic secret,
    input logic mover_from_vault,
    input logic mover_start,
    input logic mover_start_vault,
    input logic mover_start_spad
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ONE JOB AT A TIME
  logic job_open;

  always_ff @(posedge clk) begin
    if (!rst_n) job_open <= 1'b0;
    else if (job_start) job_open <= 1'b1;
    else if (job_done) job_open <= 1'b0;
    else if (job_abort && job_idle) job_open <= 1'b1;  // clear without a routine
  end

  a_start_while_idle :
  assert property (job_start |-> job_idle && (!job_open || job_done));
  a_done_only_open :
  assert property (job_done |-> job_open);
  a_busy_while_open :
  assert property (job_open && !job_done |-> !job_idle);
  a_nothing_owed_while_idle :
  assert property (job_idle |-> outstanding0 == '0 && outstanding1 == '0);
  a_no_step_while_idle :
  assert property (step_valid |-> job_open);
  // The clear after reset is the only command outside a job.
  a_no_command_while_idle :
  assert property (ai_valid |-> job_open || ai_cmd.op == AI_CLEAR);

  // VALID HELD UNTIL READY
  // Only a job abort or an entropy timeout may withdraw a request. A step
  // or command goes only with the abort pulse of its own unit, which the
  // unit can see.
  logic stopping;

  assign stopping = job_abort || entropy_timeout || flushing;

  a_step_held :
  assert property (step_valid && !step_ready && !pair_abort |=> step_valid && $stable(step));
  a_ai_held :
  assert property (ai_valid && !ai_ready && !ai_abort |=> ai_valid && $stable(ai_cmd));
  a_spad_held :
  assert property (spad_req && !spad_gnt && !stopping |=> spad_req && $stable(
      spad_we
  ) && $stable(
      spad_addr
  ) && (!spad_we || $stable(
      spad_wdata
  )));
  a_pair_buf_held :
  assert property (pair_buf_req && !pair_buf_gnt && !stopping |=> pair_buf_req && $stable(
      pair_buf_we
  ) && $stable(
      pair_buf_sel
  ) && $stable(
      pair_buf_addr
  ) && (!pair_buf_we || $stable(
      pair_buf_wdata
  )));
  a_ai_buf_held :
  assert property (ai_buf_req && !ai_buf_gnt && !stopping |=> ai_buf_req && $stable(
      ai_buf_we
  ) && $stable(
      ai_buf_sel
  ) && $stable(
      ai_buf_addr
  ) && (!ai_buf_we || $stable(
      ai_buf_wdata
  )));

  // ONE ADD/INV COMMAND OPEN
  // A command is open from the cycle after it is taken through the cycle of
  // its done, or of the abort pulse that ends it (a CLEAR ignores aborts).
  // The sequencer's done flag is cleared when a command is loaded and set by
  // the next done, so a command loaded while another is open would take the
  // older command's done as its own.
  logic ai_open;
  logic ai_open_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ai_open       <= 1'b0;
      ai_open_clear <= 1'b0;
    end else if (ai_valid && ai_ready) begin
      ai_open       <= 1'b1;
      ai_open_clear <= ai_cmd.op == AI_CLEAR;
    end else if (ai_done || (ai_abort && !ai_open_clear)) begin
      ai_open <= 1'b0;
    end
  end

  a_ai_one_open :
  assert property (ai_valid && ai_ready |-> !ai_open);
  // A command loaded in the cycle of the older done is taken in the next
  // cycle, after the close, so the load itself is checked as well.
  a_ai_loaded_closed :
  assert property ($rose(ai_valid) |-> !$past(ai_open));

  // LEGAL REQUESTS
  a_vault_never_written :
  assert property (spad_req && spad_we |-> !spad_addr[SpadAw-1]);
  a_pair_sel_legal :
  assert property (pair_buf_req |-> pair_buf_sel <= PairSelN0);
  a_ai_sel_legal :
  assert property (ai_buf_req |-> ai_buf_sel != 3'd6);
  a_step_nonempty :
  assert property (step_valid |-> step.mont0.en || step.mont1.en);
  a_step_length :
  assert property (step_valid |-> step.len_a != '0 && step.len_a <= LenW'(MaxWords));
  a_no_buf_access_busy :
  assert property (pair_buf_gnt |-> pair_idle);

  // FLUSH AND CLEAR
  a_pair_abort_pulse :
  assert property (pair_abort |=> !pair_abort);
  a_ai_abort_pulse :
  assert property (ai_abort |=> !ai_abort);
  a_clear_when_idle :
  assert property (pair_clear |-> pair_idle);
  a_clear_pulse :
  assert property (pair_clear |=> !pair_clear);
  a_no_abort_in_clear :
  assert property (pair_clearing |-> !pair_abort);

  // CLEARING EXIT
  // Every secret job pulses the pair clear and has AI_CLEAR accepted after
  // its last product, before its done.
  logic pair_cleared;
  logic ai_cleared;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start || step_valid) begin
      pair_cleared <= 1'b0;
      ai_cleared   <= 1'b0;
    end else begin
      if (pair_clear) pair_cleared <= 1'b1;
      if (ai_valid && ai_ready && ai_cmd.op == AI_CLEAR) ai_cleared <= 1'b1;
    end
  end

  a_secret_done_after_clear :
  assert property (job_done && secret |-> pair_cleared && ai_cleared && pair_idle);

  // KEY FIREWALL
  a_vault_word_never_written :
  assert property (mover_from_vault |-> !(spad_req && spad_we));
  a_no_vault_to_spad_transfer :
  assert property (mover_start && mover_start_vault |-> !mover_start_spad);

  // ENTROPY PORT
  a_entropy_in_job :
  assert property (trng_ready |-> job_open);
  // A wait ends with a word, an abort or the timeout. The timeout stops the
  // job in the cycle after it is detected, with trng_ready already low.
  a_entropy_held :
  assert property (trng_ready && !trng_valid && !job_abort && !entropy_timeout |=>
      trng_ready || entropy_timeout);
  a_entropy_timeout_not_ready :
  assert property (entropy_timeout |-> !trng_ready);

endmodule

bind rpk_expseq rpk_expseq_checker u_expseq_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_start     (job.start),
    .job_abort     (job.abort),
    .job_idle      (job.idle),
    .job_done      (job.done),
    .spad_req      (spad.req),
    .spad_gnt      (spad.gnt),
    .spad_we       (spad.we),
    .spad_addr     (spad.addr),
    .spad_wdata    (spad.wdata),
    .step          (pair.step),
    .step_valid    (pair.step_valid),
    .step_ready    (pair.step_ready),
    .pair_abort    (pair.abort),
    .pair_clear    (pair.clear),
    .pair_clearing (pair.clearing),
    .pair_idle     (pair.idle),
    .outstanding0  (outstanding0_q),
    .outstanding1  (outstanding1_q),
    .pair_buf_req  (pair_buf.req),
    .pair_buf_gnt  (pair_buf.gnt),
    .pair_buf_we   (pair_buf.we),
    .pair_buf_sel  (pair_buf.sel),
    .pair_buf_addr (pair_buf.addr),
    .pair_buf_wdata(pair_buf.wdata),
    .ai_cmd        (addinv.cmd),
    .ai_valid      (addinv.cmd_valid),
    .ai_ready      (addinv.cmd_ready),
    .ai_abort      (addinv.abort),
    .ai_done       (addinv.done),
    .ai_buf_req    (addinv_buf.req),
    .ai_buf_gnt    (addinv_buf.gnt),
    .ai_buf_we     (addinv_buf.we),
    .ai_buf_sel    (addinv_buf.sel),
    .ai_buf_addr   (addinv_buf.addr),
    .ai_buf_wdata  (addinv_buf.wdata),
    .trng_valid    (trng_valid),
    .trng_ready    (trng_ready),
    .entropy_timeout(entropy_timeout),
    .flushing        (mover_flush),
    .secret        (secret_q),
    .mover_from_vault(u_mover.src_kind_q == rpk_expseq_pkg::EP_VAULT),
    .mover_start     (mover_start),
    .mover_start_vault(instr.src.kind == rpk_expseq_pkg::EP_VAULT),
    .mover_start_spad (instr.dst.kind == rpk_expseq_pkg::EP_SPAD)
);
