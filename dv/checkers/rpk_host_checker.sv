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
    /* verilator lint_off UNUSEDSIGNAL */  // only the slot fields are checked
    input job_t              job_params,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CountW-1:0] trng_timeout,
    input logic              job_start,
    input logic              job_abort,
    input logic              job_idle,
    input logic              job_done,

    // sweeps
    input logic               sweep_req,
    input sweep_e             sweep_kind,
    input logic   [SlotW-1:0] sweep_slot,
    input logic               sweep_busy,
    input logic               boot_done,

    // key port
    input logic             key_start,
    input logic [SlotW-1:0] key_slot,
    input logic             key_abort,
    input logic             key_busy,
    input logic             key_done,

    // power control
    input logic hold,
    input logic quiet,

    // decode and slot table
    input logic                       decode_valid,
    input status_e                    decode_status,
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t                       decode_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input slot_entry_t [NumSlots-1:0] slot_table,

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
  logic                                     size_write;
  logic        [NumRings-1:0][   SizeW-1:0] size_q;
  logic        [NumRings-1:0][RingIdxW-1:0] mask;
  logic                                     fetch_accept;
  logic                                     record_accept;
  logic                                     job_open_q;
  logic                                     fetched_q;
  logic                                     fetch_present;
  logic        [         1:0]               records_q;
  logic                                     nonsecure_q;
  logic                                     seq_started_q;
  logic                                     record_issued_q;
  logic                                     record_rise;
  logic        [         2:0]               outstanding_q;
  logic        [NumRings-1:0]               ring_size_write;
  /* verilator lint_off UNUSEDSIGNAL */  // only the index and status fields are checked here
  record_t                                  cmd_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     fetch_present_q;
  logic                                     fetch_rise;
  logic                                     record_present;
  logic                                     passed_q;  // the job passed decode
  logic                                     key_started_q;
  logic                                     sweep_open_q;
  logic                                     sweep_busy_seen_q;
  sweep_e                                   sweep_kind_q;
  logic        [   SlotW-1:0]               sweep_slot_q;
  logic                                     sweep_end;
  logic                                     swept_work_q;
  logic                                     swept_slot_q;
  logic                                     swept_all_q;
  logic                                     job_secret;
  logic                                     job_key_load;
  logic                                     job_zeroize;
  logic                                     slot_job;
  slot_entry_t                              job_slot_entry;

  assign size_write = psel && penable && pwrite && !pslverr && (paddr[11:8] == RingPage) &&
      (paddr[5:0] == 6'h10);
  assign fetch_accept = cmd_valid && cmd_ready && (cmd.op == DMA_FETCH);
  assign fetch_present = cmd_valid && (cmd.op == DMA_FETCH);
  assign record_accept = cmd_valid && cmd_ready && (cmd.op == DMA_RECORD);
  assign record_rise = record_issued && !record_issued_q;
  assign cmd_record = record_t'(cmd.record);
  assign fetch_rise = fetch_present && !fetch_present_q;
  assign record_present = cmd_valid && (cmd.op == DMA_RECORD);
  assign sweep_end = sweep_open_q && sweep_busy_seen_q && !sweep_busy;

  assign job_secret = (decode_job.opcode == OP_MODEXP_SEC) ||
      (decode_job.opcode == OP_RSA_CRT_PRIV);
  assign job_key_load = decode_job.opcode == OP_KEY_LOAD;
  assign job_zeroize = decode_job.opcode == OP_ZEROIZE;
  assign slot_job = (job_params.opcode == OP_RSA_CRT_PRIV) ||
      ((job_params.opcode == OP_MODEXP_SEC) && job_params.flags[FlagSlotExp]);
  assign job_slot_entry = slot_table[job_params.slot];

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      mask[r] = RingIdxW'((11'd1 << size_q[r]) - 11'd1);
      ring_size_write[r] = size_write && (paddr[7:6] == RingW'(r));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      size_q            <= {NumRings{SizeReset}};
      job_open_q        <= 1'b0;
      fetched_q         <= 1'b0;
      records_q         <= '0;
      nonsecure_q       <= 1'b0;
      seq_started_q     <= 1'b0;
      record_issued_q   <= 1'b0;
      outstanding_q     <= '0;
      fetch_present_q   <= 1'b0;
      passed_q          <= 1'b0;
      key_started_q     <= 1'b0;
      sweep_open_q      <= 1'b0;
      sweep_busy_seen_q <= 1'b0;
      sweep_kind_q      <= SWEEP_WORK;
      sweep_slot_q      <= '0;
      swept_work_q      <= 1'b0;
      swept_slot_q      <= 1'b0;
      swept_all_q       <= 1'b0;
    end else begin
      fetch_present_q <= fetch_present;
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
        job_open_q    <= 1'b1;
        records_q     <= '0;
        passed_q      <= 1'b0;
        key_started_q <= 1'b0;
        swept_work_q  <= 1'b0;
        swept_slot_q  <= 1'b0;
        swept_all_q   <= 1'b0;
      end
      if (decode_valid && (decode_status == ST_OK)) passed_q <= 1'b1;
      if (key_start) key_started_q <= 1'b1;

      // sweeps that ran to their end in this job
      if (sweep_req) begin
        sweep_open_q      <= 1'b1;
        sweep_busy_seen_q <= 1'b0;
        sweep_kind_q      <= sweep_kind;
        sweep_slot_q      <= sweep_slot;
      end else if (sweep_end) begin
        sweep_open_q <= 1'b0;
        unique case (sweep_kind_q)
          SWEEP_WORK: swept_work_q <= 1'b1;
          SWEEP_SLOT: if (sweep_slot_q == decode_job.slot) swept_slot_q <= 1'b1;
          default:    swept_all_q <= 1'b1;
        endcase
      end else if (sweep_busy) begin
        sweep_busy_seen_q <= 1'b1;
      end
      if (fetch_accept) fetched_q <= 1'b1;

      // An abort can withdraw the FETCH before it is accepted, and the job
      // still ends with a record, so its security is taken as presented.
      if (fetch_present) nonsecure_q <= cmd.nonsecure;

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
  a_job_abort_open :
  assert property (job_abort |-> job_open_q);
  a_job_abort_held :
  assert property (job_abort && !job_done |=> job_abort);

  // SWEEPS
  a_sweep_req_idle :
  assert property (sweep_req |-> !sweep_busy);
  a_sweep_req_pulse :
  assert property (sweep_req |=> !sweep_req);

  // POWER CONTROL
  // A pick needs hold low, and its FETCH is presented in the next cycle.
  a_no_fetch_while_hold :
  assert property (fetch_rise |-> $past(!hold));
  a_not_quiet_in_job :
  assert property (cmd_valid || job_active || sweep_busy || !dma_idle || psel |-> !quiet);

  // KEY PORT
  a_key_start_decoded :
  assert property (key_start |-> passed_q && job_key_load && job_active);
  a_key_start_once :
  assert property (key_start |-> !key_started_q && !key_busy);
  a_key_start_slot :
  assert property (key_start |-> key_slot == decode_job.slot);
  a_key_abort_started :
  assert property (key_abort |-> key_started_q);
  a_key_abort_held :
  assert property (key_abort && !key_done |=> key_abort);

  // SLOT FIREWALL
  // A job that reads a slot starts only on a full slot of its own type and s.
  a_slot_job_checked :
  assert property (job_start && slot_job |-> job_slot_entry.valid &&
      (job_slot_entry.rsa == (job_params.opcode == OP_RSA_CRT_PRIV)) &&
      (job_slot_entry.words == job_params.words) && !(job_params.opcode == OP_MODEXP_SEC &&
      job_params.flags[FlagBlind] && !job_slot_entry.prime));
  a_key_ebits_passed :
  assert property (job_start && (job_params.opcode == OP_RSA_CRT_PRIV) |->
      job_params.key_ebits == job_slot_entry.ebits);

  // SWEEP BEFORE RECORD
  a_record_no_sweep :
  assert property (record_present |-> !sweep_busy && !sweep_req);
  a_record_secret_swept :
  assert property (record_present && passed_q && job_secret |-> swept_work_q);
  a_record_aborted_swept :
  assert property (record_present && (cmd_record.status == ST_ABORTED) |-> swept_work_q);
  a_record_key_swept :
  assert property (record_present && key_started_q && (cmd_record.status != ST_OK) |->
      swept_slot_q);
  a_record_zeroize_swept :
  assert property (record_present && passed_q && job_zeroize |->
      (decode_job.flags[FlagAll] ? swept_all_q : swept_slot_q));
  a_timeout_stable :
  assert property (seq_started_q |-> $stable(trng_timeout));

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
    .job_params     (job.params),
    .trng_timeout   (job.trng_timeout),
    .job_start      (job.start),
    .job_abort      (job.abort),
    .job_idle       (job.idle),
    .job_done       (job.done),
    .sweep_req      (sweep.req),
    .sweep_kind     (sweep.kind),
    .sweep_slot     (sweep.slot),
    .sweep_busy     (sweep.busy),
    .boot_done      (sweep.boot_done),
    .key_start      (key.start),
    .key_slot       (key.slot),
    .key_abort      (key.abort),
    .key_busy       (key.busy),
    .key_done       (key.done),
    .hold           (pwr.hold),
    .quiet          (pwr.quiet),
    .decode_valid   (decode_valid),
    .decode_status  (decode_status),
    .decode_job     (decode_job),
    .slot_table     (g_decode.u_decode.slot_table_q),
    .job_active     (job_active),
    .job_ring       (job_ring),
    .record_done    (record_done),
    .record_response(record_response),
    .cons           (cons),
    .secure         (secure),
    .desc_base      (u_regs.desc_base_q),
    .cpl_base       (u_regs.cpl_base_q)
);
