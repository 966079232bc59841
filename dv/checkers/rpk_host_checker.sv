// Handshake and ring-invariant assertions bound to the host interface.
module rpk_host_checker
  import rpk_pkg::*;
  import rpk_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input logic [ApbAw-1:0] paddr,
    input logic             psel,
    input logic             penable,
    input logic             pwrite,
    input logic [SizeW-1:0] size_wdata,  // pwdata[3:0]
    input logic             pready,
    input logic [ApbDw-1:0] prdata,
    input logic             pslverr,

    // DMA command port
    input dma_cmd_t cmd,
    input logic     cmd_valid,
    input logic     cmd_ready,
    input logic     dma_abort,
    input logic     dma_done,
    input logic     dma_idle,
    input logic     record_issued,

    // sequencer
    input logic job_start,
    input logic job_abort,
    input logic job_idle,
    input logic job_done,

    // sweeps
    input logic sweep_req,
    input logic sweep_busy,
    input logic boot_done,

    // host state
    input logic                               job_active,
    input logic [   RingW-1:0]                job_ring,
    input logic                               record_done,
    input logic                               record_response,
    input logic [NumRings-1:0][ RingIdxW-1:0] cons,
    input logic [NumRings-1:0]                secure,
    input logic [NumRings-1:0][DescBaseW-1:0] desc_base,
    input logic [NumRings-1:0][ CplBaseW-1:0] cpl_base
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SHADOW STATE
  logic                                 size_write;
  logic    [NumRings-1:0][   SizeW-1:0] size_q;
  logic    [NumRings-1:0][RingIdxW-1:0] mask;
  logic                                 fetch_accept;
  logic                                 record_accept;
  logic                                 job_open_q;
  logic                                 fetched_q;
  logic                                 fetch_present;
  logic    [         1:0]               records_q;
  logic                                 nonsecure_q;
  logic                                 seq_started_q;
  logic                                 record_issued_q;
  logic                                 record_rise;
  logic    [         2:0]               outstanding_q;
  logic    [NumRings-1:0]               ring_size_write;
  /* verilator lint_off UNUSEDSIGNAL */  // only the index field is checked here
  record_t                              cmd_record;
  /* verilator lint_on UNUSEDSIGNAL */

  assign size_write = psel && penable && pwrite && !pslverr && (paddr[11:8] == RingPage) &&
      (paddr[5:0] == 6'h10);
  assign fetch_accept = cmd_valid && cmd_ready && (cmd.op == DMA_FETCH);
  assign fetch_present = cmd_valid && (cmd.op == DMA_FETCH);
  assign record_accept = cmd_valid && cmd_ready && (cmd.op == DMA_RECORD);
  assign record_rise = record_issued && !record_issued_q;
  assign cmd_record = record_t'(cmd.record);

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      mask[r] = RingIdxW'((11'd1 << size_q[r]) - 11'd1);
      ring_size_write[r] = size_write && (paddr[7:6] == RingW'(r));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      size_q          <= {NumRings{SizeReset}};
      job_open_q      <= 1'b0;
      fetched_q       <= 1'b0;
      records_q       <= '0;
      nonsecure_q     <= 1'b0;
      seq_started_q   <= 1'b0;
      record_issued_q <= 1'b0;
      outstanding_q   <= '0;
    end else begin
      record_issued_q <= record_issued;
      outstanding_q   <= outstanding_q + 3'(cmd_valid && cmd_ready) - 3'(dma_done);

      if (size_write) size_q[paddr[7:6]] <= size_wdata;

      // A job opens when its FETCH is first presented, because an abort
      // before the fetch is accepted still ends it with a record.
      if (record_done) begin
        job_open_q <= 1'b0;
        fetched_q  <= 1'b0;
      end
      if (fetch_present && !job_open_q) begin
        job_open_q <= 1'b1;
        records_q  <= '0;
      end
      if (fetch_accept) begin
        fetched_q   <= 1'b1;
        nonsecure_q <= cmd.nonsecure;
      end

      if (record_rise) records_q <= records_q + 2'd1;

      if (job_start) seq_started_q <= 1'b1;
      else if (job_done) seq_started_q <= 1'b0;
    end
  end

  // APB
  a_apb_ready_access :
  assert property (pready == (psel && penable));
  a_apb_error_in_access :
  assert property (pslverr |-> pready);
  a_apb_rdata_quiet :
  assert property ((!pready || pwrite || pslverr) |-> (prdata == '0));

  // DMA COMMAND PORT
  a_cmd_stable :
  assert property (cmd_valid && !cmd_ready && !dma_abort |=> cmd_valid && $stable(cmd));
  a_cmd_known :
  assert property (cmd_valid |-> !$isunknown(cmd.op) && !$isunknown(cmd.addr));
  a_fetch_after_boot :
  assert property (cmd_valid && (cmd.op == DMA_FETCH) |-> boot_done);
  a_done_owed :
  assert property (dma_done |-> (outstanding_q != '0) || (cmd_valid && cmd_ready));
  a_dma_abort_held :
  assert property (dma_abort && !dma_idle |=> dma_abort);
  a_cmd_security :
  assert property (cmd_valid && (cmd.op != DMA_FETCH) |-> cmd.nonsecure == nonsecure_q);
  a_fetch_security :
  assert property (cmd_valid && (cmd.op == DMA_FETCH) |-> cmd.nonsecure == !secure[job_ring]);
  a_fetch_addr :
  assert property (cmd_valid && (cmd.op == DMA_FETCH) |->
      cmd.addr == {desc_base[job_ring], 6'b0} + {24'b0, cons[job_ring], 6'b0});
  a_record_addr :
  assert property (cmd_valid && (cmd.op == DMA_RECORD) |->
      cmd.addr == {cpl_base[job_ring], 4'b0} + {26'b0, cons[job_ring], 4'b0});

  // RECORD TO AWVALID
  // The record's cycle count adds RecordAwDelay for the cycles from the
  // RECORD's acceptance to its AWVALID, which holds only for an idle DMA. An
  // abort before the commit point drops the record, so it ends the check.
  a_record_to_idle_dma :
  assert property (record_accept |-> dma_idle);
  a_record_aw_delay :
  assert property (disable iff (!rst_n || dma_abort)
      record_accept |=> !record_issued [* RecordAwDelay - 1] ##1 record_issued);

  // SEQUENCER
  a_start_idle :
  assert property (job_start |-> job_idle);
  a_start_pulse :
  assert property (job_start |=> !job_start);
  a_job_abort_started :
  assert property (job_abort |-> seq_started_q);
  a_job_abort_held :
  assert property (job_abort && !job_done |=> job_abort);

  // SWEEPS
  a_sweep_req_idle :
  assert property (sweep_req |-> !sweep_busy);
  a_sweep_req_pulse :
  assert property (sweep_req |=> !sweep_req);

  // ONE JOB IN FLIGHT
  a_fetch_one_job :
  assert property (fetch_accept |-> !(fetched_q && !record_done));
  a_fetch_while_active :
  assert property (cmd_valid && (cmd.op == DMA_FETCH) |-> job_active);
  a_record_closes_job :
  assert property (record_done |-> job_open_q);

  // ONE RECORD PER DESCRIPTOR
  a_record_once :
  assert property (record_rise |-> job_open_q && (records_q == '0));

  a_record_written :
  assert property (record_done |-> (records_q == 2'd1));
  a_record_response_done :
  assert property (record_response |-> record_done);
  a_record_index :
  assert property (cmd_valid && (cmd.op == DMA_RECORD) |-> cmd_record.index == cons[job_ring]);

  // CONSUMER INDEX
  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    a_cons_step :
    assert property (record_done && (job_ring == RingW'(r)) |=> cons[r] == (($past(
        cons[r]
    ) + RingIdxW'(1)) & mask[r]));
    a_cons_cause :
    assert property (!$stable(
        cons[r]
    ) |-> $past(
        record_done && (job_ring == RingW'(r))
    ) || $past(
        ring_size_write[r]
    ) || $past(
        !rst_n
    ));
  end

endmodule

bind rpk_host rpk_host_checker u_host_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .paddr          (paddr),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .size_wdata     (pwdata[rpk_host_pkg::SizeW-1:0]),
    .pready         (pready),
    .prdata         (prdata),
    .pslverr        (pslverr),
    .cmd            (dma.cmd),
    .cmd_valid      (dma.cmd_valid),
    .cmd_ready      (dma.cmd_ready),
    .dma_abort      (dma.abort),
    .dma_done       (dma.done),
    .dma_idle       (dma.idle),
    .record_issued  (dma.record_issued),
    .job_start      (job.start),
    .job_abort      (job.abort),
    .job_idle       (job.idle),
    .job_done       (job.done),
    .sweep_req      (sweep.req),
    .sweep_busy     (sweep.busy),
    .boot_done      (sweep.boot_done),
    .job_active     (job_active),
    .job_ring       (job_ring),
    .record_done    (record_done),
    .record_response(record_response),
    .cons           (cons),
    .secure         (secure),
    .desc_base      (u_regs.desc_base_q),
    .cpl_base       (u_regs.cpl_base_q)
);
