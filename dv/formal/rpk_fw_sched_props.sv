// Ring privilege at the scheduler's job, key and sweep ports, as immediate assertions.
module rpk_fw_sched_props
  import rpk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   nonsecure,
    input logic   job_start,
    input job_t   job_params,
    input logic   key_start,
    input logic   sweep_req,
    input sweep_e sweep_kind
);

  // The proof starts in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  logic slot_job;

  assign slot_job = job_params.opcode == OP_RSA_CRT_PRIV
      || (job_params.opcode == OP_MODEXP_SEC && job_params.flags[FlagSlotExp]);

  always_comb begin
    if (started_q && rst_n) begin
      assert (!(job_start && slot_job && nonsecure));
      assert (!(key_start && nonsecure));
      assert (!(sweep_req && sweep_kind != SWEEP_WORK && nonsecure));
    end
  end

endmodule

bind rpk_host_sched rpk_fw_sched_props u_fw_props (
    .clk       (clk),
    .rst_n     (rst_n),
    .nonsecure (nonsecure_q),
    .job_start (job.start),
    .job_params(job.params),
    .key_start (key.start),
    .sweep_req (sweep.req),
    .sweep_kind(sweep.kind)
);
