// Ring-order assertions bound to the host interface.
module rpk_ring_order_checker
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
    input logic [ApbDw-1:0] pwdata,
    input logic             pslverr,
    input logic             hold,

    // DMA command port
    input dma_cmd_t cmd,
    input logic     cmd_valid,
    input logic     cmd_ready,
    input logic     dma_abort,
    input logic     dma_done,
    input logic     dma_err,
    input logic     record_issued,

    // sequencer and key port
    input logic job_start,
    input logic job_abort,
    input logic job_idle,
    input logic job_done,
    input status_e job_status,
    input logic key_start,
    input logic key_done,

    // decode
    input logic                    decode_start,
    input logic                    decode_valid,
    input status_e                 decode_status,
    input job_t                    decode_job,
    input dma_cmd_t [NumLoads-1:0] load_cmd,
    input dma_cmd_t                store_cmd,

    // host state
    input logic                               job_active,
    input logic [   RingW-1:0]                job_ring,
    input logic [NumRings-1:0][ RingIdxW-1:0] cons,
    input logic [NumRings-1:0][DescBaseW-1:0] desc_base,
    input logic [NumRings-1:0][ CplBaseW-1:0] cpl_base
);

  logic    [NumRings-1:0]               write_size;
  logic    [NumRings-1:0]               write_locked;
  logic    [NumRings-1:0]               write_abort;
  logic    [NumRings-1:0][RingIdxW-1:0] mask;
  logic    [NumRings-1:0][RingIdxW-1:0] prod_q;
  logic    [NumRings-1:0][RingIdxW-1:0] cons_q;
  logic    [NumRings-1:0][RingIdxW-1:0] posted;
  logic    [NumRings-1:0]               enable_q;
  logic    [NumRings-1:0]               ready_q;
  logic    [NumRings-1:0][         1:0] fetched_q;
  logic    [NumRings-1:0][         1:0] recorded_q;
  logic                                 hold_q;
  logic                                 fetch_new;
  logic                                 open_q;
  logic                                 open_now;
  logic    [   RingW-1:0]               ring_q;
  logic    [   RingW-1:0]               ring_now;
  logic    [RingIdxW-1:0]               index_q;
  logic                                 aborted_q;
  logic                                 early_abort_q;
  logic                                 committed_q;
  logic                                 committed_now;
  logic                                 desc_read_q;
  logic    [         2:0]               outstanding_q;
  logic                                 accept;
  logic                                 accept_q;
  logic                                 record_present;
  logic                                 record_accept;
  logic                                 record_out_q;
  logic                                 record_seen_q;
  logic                                 record_abort_q;
  logic    [         7:0]               record_status_q;
  logic                                 record_issued_q;
  logic                                 dma_abort_q;
  logic                                 commit;
  logic                                 record_end;
  logic                                 record_written;
  logic                                 job_run_q;
  logic                                 job_aborted_q;
  logic                                 key_run_q;
  record_t                              cmd_record;

  rpk_ring_ghost u_ghost (
      .clk            (clk),
      .rst_n          (rst_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pslverr        (pslverr),
      .hold           (hold),
      .cmd            (cmd),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .dma_abort      (dma_abort),
      .dma_done       (dma_done),
      .dma_err        (dma_err),
      .record_issued  (record_issued),
      .job_start      (job_start),
      .job_abort      (job_abort),
      .job_done       (job_done),
      .key_start      (key_start),
      .key_done       (key_done),
      .job_ring       (job_ring),
      .write_size     (write_size),
      .write_locked   (write_locked),
      .write_abort    (write_abort),
      .mask           (mask),
      .prod_q         (prod_q),
      .cons_q         (cons_q),
      .posted         (posted),
      .enable_q       (enable_q),
      .ready_q        (ready_q),
      .fetched_q      (fetched_q),
      .recorded_q     (recorded_q),
      .hold_q         (hold_q),
      .fetch_new      (fetch_new),
      .open_q         (open_q),
      .open_now       (open_now),
      .ring_q         (ring_q),
      .ring_now       (ring_now),
      .index_q        (index_q),
      .aborted_q      (aborted_q),
      .early_abort_q  (early_abort_q),
      .committed_q    (committed_q),
      .committed_now  (committed_now),
      .desc_read_q    (desc_read_q),
      .outstanding_q  (outstanding_q),
      .accept         (accept),
      .accept_q       (accept_q),
      .record_present (record_present),
      .record_accept  (record_accept),
      .record_out_q   (record_out_q),
      .record_seen_q  (record_seen_q),
      .record_abort_q (record_abort_q),
      .record_status_q(record_status_q),
      .record_issued_q(record_issued_q),
      .dma_abort_q    (dma_abort_q),
      .commit         (commit),
      .record_end     (record_end),
      .record_written (record_written),
      .job_run_q      (job_run_q),
      .job_aborted_q  (job_aborted_q),
      .key_run_q      (key_run_q),
      .cmd_record     (cmd_record)
  );

  // FETCH AND RECORD FIELDS
  logic [RingIdxW-1:0] fetch_index;
  logic [RingIdxW-1:0] record_index;
  logic                fetch_aligned;
  logic                record_aligned;

  assign fetch_index    = cmd.addr[6+:RingIdxW] - desc_base[job_ring][RingIdxW-1:0];
  assign record_index   = cmd.addr[4+:RingIdxW] - cpl_base[ring_q][RingIdxW-1:0];
  assign fetch_aligned  = cmd.addr[5:0] == '0;
  assign record_aligned = cmd.addr[3:0] == '0;

  // Decode answers two cycles after its start, gives LOAD and STORE commands
  // only and never ABORTED, and holds the job from one start to the next.
  logic decode_kinds;
  logic decode_held;
  logic decode_start_q;
  logic decode_start_q2;
  job_t decode_job_q;

  assign decode_held = decode_start_q || (decode_job == decode_job_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_start_q  <= 1'b0;
      decode_start_q2 <= 1'b0;
    end else begin
      decode_start_q  <= decode_start;
      decode_start_q2 <= decode_start_q;
    end
    decode_job_q <= decode_job;
  end

  assign decode_kinds = (load_cmd[LoadA].op == DMA_LOAD) && (load_cmd[LoadB].op == DMA_LOAD) &&
      (load_cmd[LoadN].op == DMA_LOAD) && (store_cmd.op == DMA_STORE);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // DMA, SEQUENCER AND KEY PORT
  // The formal ring proof assumes these of the units around the host.
  m_done_owed :
  assert property (dma_done |-> outstanding_q != '0);
  m_issue_rise :
  assert property (record_issued && !record_issued_q |-> record_out_q && !dma_abort_q && !accept_q);
  m_issue_hold :
  assert property (record_issued_q && !accept_q |-> record_issued);
  m_issue_clear :
  assert property (accept_q |-> !record_issued);
  m_record_drop :
  assert property (record_end && !record_seen_q && !record_issued |-> record_abort_q || dma_abort);
  m_job_done :
  assert property (job_done |-> job_run_q || job_abort);
  m_job_aborted :
  assert property (job_done && (job_status == ST_ABORTED) |-> job_abort || job_aborted_q);
  m_job_idle :
  assert property (job_idle |-> job_done || (!job_run_q && !job_aborted_q));
  m_key_done :
  assert property (key_done |-> key_run_q);

  // DECODE
  // The command registers of decode are loaded by the first decode after reset.
  logic decoded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) decoded_q <= 1'b0;
    else if (decode_valid) decoded_q <= 1'b1;
  end

  m_decode_kinds :
  assert property (decoded_q |-> decode_kinds);
  m_decode_held :
  assert property (decode_held);
  m_decode_valid :
  assert property (decode_valid == decode_start_q2);
  m_decode_status :
  assert property (decode_valid |-> decode_status != ST_ABORTED);

  // RING ORDER
  a_fetch_ready :
  assert property (fetch_new |-> ready_q[job_ring] && !hold_q);
  a_fetch_alone :
  assert property (fetch_new |-> !open_q);
  a_fetch_index :
  assert property (fetch_new |-> fetch_aligned && (fetch_index == cons_q[job_ring]));
  a_record_open :
  assert property (record_present |-> open_q && (job_ring == ring_q));
  a_record_index :
  assert property (record_present |-> cmd_record.index == index_q);
  a_record_addr :
  assert property (record_present |-> record_aligned && (record_index == index_q));
  a_record_alone :
  assert property (record_accept |-> outstanding_q == '0);
  a_record_last :
  assert property (accept |-> !record_out_q);
  a_record_cleared :
  assert property (record_present |-> !job_abort);
  a_commit_once :
  assert property (commit |-> open_q && !committed_q);
  a_commit_status :
  assert property (commit |-> (record_status_q == ST_ABORTED) == aborted_q);
  a_active :
  assert property (job_active == open_now);
  a_abort_hit :
  assert property (dma_abort && !dma_abort_q |->
      open_now && write_abort[ring_now] && !committed_now);

  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    logic own;

    assign own = open_q && (ring_q == RingW'(r));

    a_cons :
    assert property (cons[r] == cons_q[r]);
    a_counts :
    assert property ((fetched_q[r] - recorded_q[r]) == 2'(own));
    a_locked :
    assert property (write_locked[r] |-> !enable_q[r] && !(open_now && (ring_now == RingW'(r))));
  end

endmodule

bind rpk_host rpk_ring_order_checker u_ring_order_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .paddr        (paddr),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pwdata       (pwdata),
    .pslverr      (pslverr),
    .hold         (pwr.hold),
    .cmd          (dma.cmd),
    .cmd_valid    (dma.cmd_valid),
    .cmd_ready    (dma.cmd_ready),
    .dma_abort    (dma.abort),
    .dma_done     (dma.done),
    .dma_err      (dma.err),
    .record_issued(dma.record_issued),
    .job_start    (job.start),
    .job_abort    (job.abort),
    .job_idle     (job.idle),
    .job_done     (job.done),
    .job_status   (job.status),
    .key_start    (key.start),
    .key_done     (key.done),
    .decode_start (decode_start),
    .decode_valid (decode_valid),
    .decode_status(decode_status),
    .decode_job   (decode_job),
    .load_cmd     (load_cmd),
    .store_cmd    (store_cmd),
    .job_active   (job_active),
    .job_ring     (job_ring),
    .cons         (cons),
    .desc_base    (u_regs.desc_base_q),
    .cpl_base     (u_regs.cpl_base_q)
);
