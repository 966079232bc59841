module rpk_qch_model
  import rpk_tb_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  longint unsigned cycle,
    output logic            qreqn,
    input  logic            qacceptn,
    input  logic            qdeny,
    input  logic            qactive,
    input  logic            clock_on   // the SoC's gate on the block's clock
);

  /* verilator lint_off BLKSEQ */  // model state is updated in order inside one clocked process
  /* verilator lint_off PROCASSINIT */  // models are not reset with the DUT and start from declared values

  int unsigned     response_timeout = 10_000;  // cycles
  qch_resp_e       last_response = QCH_NO_RESPONSE;
  int unsigned     accepts = 0;
  int unsigned     denials = 0;
  longint unsigned qactive_cycles = 0;
  int unsigned     error_count = 0;

  logic            reqn_prev = 1;
  logic            acceptn_prev = 1;
  logic            deny_prev = 0;
  logic            checking = 0;
  logic            in_reset = 0;  // rst_n was low at the previous edge
  logic            reset_reported = 0;

  initial qreqn = 1;

  function automatic void model_error(string msg);
    error_count++;
    $display("ERROR: q-channel model: %s (cycle %0d)", msg, cycle);
  endfunction

  function automatic void set_response_timeout(int cycles);
    response_timeout = cycles;
  endfunction

  function automatic bit in_run();
    return qreqn && qacceptn && !qdeny;
  endfunction

  function automatic bit in_stopped();
    return !qreqn && !qacceptn && !qdeny;
  endfunction

  function automatic bit in_denied();
    return !qreqn && qacceptn && qdeny;
  endfunction

  // REQUEST
  // Waits for Q_RUN first, since the device leaves reset through Q_EXIT. A
  // device that neither accepts nor denies within the timeout is an error,
  // and qreqn then stays low because the controller cannot leave Q_REQUEST.
  task automatic request(output bit accepted);
    int unsigned waited = 0;
    accepted = 0;
    @(posedge clk);
    while (!in_run() && waited < response_timeout) begin
      @(posedge clk);
      waited++;
    end
    if (!in_run()) begin
      model_error($sformatf("no Q_RUN within %0d cycles for a request", response_timeout));
      return;
    end

    qreqn <= 0;
    wait_answer(accepted);
  endtask

  // Drops qreqn at once, for a caller that has placed itself in the cycle
  // it wants, past the drive skew of that cycle's rising edge
  task automatic request_now(output bit accepted);
    accepted = 0;
    if (!in_run()) begin
      model_error("request outside Q_RUN");
      return;
    end
    qreqn = 0;
    wait_answer(accepted);
  endtask

  task automatic wait_answer(output bit accepted);
    int unsigned waited = 0;
    accepted = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (qacceptn && !qdeny && waited <= response_timeout);

    if (!qacceptn) begin
      last_response = QCH_ACCEPTED;
      accepts++;
      accepted = 1;
    end else if (qdeny) begin
      last_response = QCH_DENIED;
      denials++;
    end else begin
      last_response = QCH_NO_RESPONSE;
      model_error($sformatf("no accept or deny within %0d cycles", response_timeout));
    end
  endtask

  // RELEASE
  // From Q_STOPPED through Q_EXIT, or from Q_DENIED through Q_CONTINUE
  task automatic release_request();
    int unsigned waited = 0;
    bit from_stopped;
    @(posedge clk);
    if (!in_stopped() && !in_denied()) begin
      model_error("release outside Q_STOPPED and Q_DENIED");
      return;
    end
    if (!clock_on) begin
      model_error("release with the block's clock stopped");
      return;
    end
    from_stopped = in_stopped();
    qreqn <= 1;
    do begin
      @(posedge clk);
      waited++;
    end while ((from_stopped ? !qacceptn : qdeny) && waited <= response_timeout);
    if (!in_run()) model_error($sformatf("no return to Q_RUN within %0d cycles", response_timeout));
  endtask

  // PROTOCOL MONITOR
  // The device sees qreqn through its synchronizer, so every rule below is
  // checked against the qreqn level of the cycle before the change.
  always @(posedge clk) begin
    if (!rst_n) begin
      // Q_STOPPED holds from the first edge of the reset on
      if (in_reset && !reset_reported && (qacceptn || qdeny)) begin
        model_error("qacceptn or qdeny high in reset");
        reset_reported = 1;
      end
      checking = 0;
    end else begin
      reset_reported = 0;
      if (qactive) qactive_cycles++;
      if (!qacceptn && qdeny) model_error("qacceptn low together with qdeny high");
      if (checking) begin
        if (qacceptn != acceptn_prev && qdeny != deny_prev)
          model_error("qacceptn and qdeny changed in one cycle");
        if (!qacceptn && acceptn_prev && (reqn_prev || deny_prev))
          model_error("qacceptn fell without a pending request");
        if (qacceptn && !acceptn_prev && !reqn_prev)
          model_error("qacceptn rose while qreqn was low");
        if (qdeny && !deny_prev && (reqn_prev || !acceptn_prev))
          model_error("qdeny rose without a pending request");
        if (!qdeny && deny_prev && !reqn_prev) model_error("qdeny fell while qreqn was low");
        if (!qreqn && reqn_prev && !(acceptn_prev && !deny_prev))
          model_error("qreqn fell outside Q_RUN");
        if (qreqn && !reqn_prev && acceptn_prev && !deny_prev)
          model_error("qreqn rose in Q_REQUEST");
        if (qreqn != reqn_prev && !clock_on)
          model_error("qreqn changed with the block's clock stopped");
      end
      checking = 1;
    end
    in_reset     = !rst_n;
    reqn_prev    = qreqn;
    acceptn_prev = qacceptn;
    deny_prev    = qdeny;
  end

endmodule
