// Ring-order properties of the host interface for the formal proof.
`ifdef RING_ADDR
`define RING_CHECK assume
`else
`define RING_CHECK assert
`endif

module rpk_ring_props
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

  logic [NumRings-1:0]               write_size;
  logic [NumRings-1:0]               write_locked;
  logic [NumRings-1:0]               write_abort;
  logic [NumRings-1:0][RingIdxW-1:0] mask;
  logic [NumRings-1:0][RingIdxW-1:0] prod_q;
  logic [NumRings-1:0][RingIdxW-1:0] cons_q;
  logic [NumRings-1:0][RingIdxW-1:0] posted;
  logic [NumRings-1:0]               enable_q;
  logic [NumRings-1:0]               ready_q;
  logic [NumRings-1:0][         1:0] fetched_q;
  logic [NumRings-1:0][         1:0] recorded_q;
  logic                              hold_q;
  logic                              fetch_new;
  logic                              open_q;
  logic                              open_now;
  logic [   RingW-1:0]               ring_q;
  logic [   RingW-1:0]               ring_now;
  logic [RingIdxW-1:0]               index_q;
  logic                              aborted_q;
  logic                              early_abort_q;
  logic                              committed_q;
  logic                              committed_now;
  logic                              desc_read_q;
  logic [         2:0]               outstanding_q;
  logic                              accept;
  logic                              accept_q;
  logic                              record_present;
  logic                              record_accept;
  logic                              record_out_q;
  logic                              record_seen_q;
  logic                              record_abort_q;
  logic [         7:0]               record_status_q;
  logic                              record_issued_q;
  logic                              dma_abort_q;
  logic                              commit;
  logic                              record_end;
  logic                              record_written;
  logic                              job_run_q;
  logic                              job_aborted_q;
  logic                              key_run_q;
  record_t                           cmd_record;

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

  // ENVIRONMENT
  // The DMA, the sequencer and the key port answer only within their
  // handshakes. Everything else they drive is free.
  always_comb begin
    if (rst_n) begin
      m_decode_kinds : assume (decode_kinds);
      m_decode_held : assume (decode_held);
      m_decode_valid : assume (decode_valid == decode_start_q2);
      m_decode_status : assume (!decode_valid || (decode_status != ST_ABORTED));
      m_done_owed : assume (!dma_done || (outstanding_q != '0));
      m_issue_rise :
      assume (!(record_issued && !record_issued_q) || (record_out_q && !dma_abort_q && !accept_q));
      m_issue_hold : assume (!(record_issued_q && !accept_q) || record_issued);
      m_issue_clear : assume (!accept_q || !record_issued);
      m_record_drop :
      assume (!(record_end && !record_seen_q && !record_issued) || record_abort_q || dma_abort);
      m_job_done : assume (!job_done || job_run_q || job_abort);
      m_job_aborted :
      assume (!(job_done && (job_status == ST_ABORTED)) || job_abort || job_aborted_q);
      m_job_idle : assume (!job_idle || job_done || (!job_run_q && !job_aborted_q));
      m_key_done : assume (!key_done || key_run_q);
    end
  end

  // SMALL RINGS
  // Rings of 4 or 8 entries, with bases aligned so that the index bits of an
  // address carry nothing from the base.
  logic base_write;

  assign base_write = rst_n && psel && penable && pwrite && (paddr[11:8] == RingPage) &&
      ((paddr[5:0] == 6'h00) || (paddr[5:0] == 6'h08));

  always_comb begin
    if (rst_n) begin
      m_base_aligned : assume (!base_write || (pwdata[15:0] == '0));
      m_ring_small : assume (!(|write_size) || (pwdata[SizeW-1:0] <= 4'd3));
    end
  end

  // RING ORDER
  // The address task takes the order properties as proven and checks only
  // the index bits of the FETCH and RECORD addresses.
`ifdef RING_ADDR
  always_comb begin
    if (rst_n) begin
      a_fetch_index :
      assert (!fetch_new || (fetch_aligned && (fetch_index == cons_q[job_ring])));
      a_record_addr : assert (!record_present || (record_aligned && (record_index == index_q)));
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
      a_fetch_ready : `RING_CHECK (!fetch_new || (ready_q[job_ring] && !hold_q));
      a_fetch_alone : `RING_CHECK (!fetch_new || !open_q);
      a_record_open : `RING_CHECK (!record_present || (open_q && (job_ring == ring_q)));
      a_record_index : `RING_CHECK (!record_present || (cmd_record.index == index_q));
      a_record_alone : `RING_CHECK (!record_accept || (outstanding_q == '0));
      a_record_last : `RING_CHECK (!accept || !record_out_q);
      a_record_cleared : `RING_CHECK (!record_present || !job_abort);
      a_commit_once : `RING_CHECK (!commit || (open_q && !committed_q));
      a_commit_status : `RING_CHECK (!commit || ((record_status_q == ST_ABORTED) == aborted_q));
      a_active : `RING_CHECK (job_active == open_now);
      a_abort_hit :
      `RING_CHECK (!(dma_abort && !dma_abort_q) ||
          (open_now && write_abort[ring_now] && !committed_now));
    end
  end

  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    logic own;

    assign own = open_q && (ring_q == RingW'(r));

    always_comb begin
      if (rst_n) begin
        a_cons : `RING_CHECK (cons[r] == cons_q[r]);
        a_counts : `RING_CHECK ((fetched_q[r] - recorded_q[r]) == 2'(own));
        a_locked :
        `RING_CHECK (!write_locked[r] || (!enable_q[r] && !(open_now && (ring_now == RingW'(r)))));
      end
    end
  end

  // REACHABILITY
  logic                lap_q;
  logic                abort_idle;
  logic [NumRings-1:0] lapped_q;

  always_comb begin
    abort_idle = 1'b0;
    for (int r = 0; r < NumRings; r++) begin
      if (write_abort[r] && enable_q[r] && (posted[r] != '0) &&
          !(open_now && (ring_now == RingW'(r)))) begin
        abort_idle = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lapped_q <= '0;
    end else begin
      for (int r = 0; r < NumRings; r++) begin
        if (write_size[r]) lapped_q[r] <= 1'b0;
        else if (fetch_new && (job_ring == RingW'(r)) && (cons_q[r] == mask[r])) begin
          lapped_q[r] <= 1'b1;
        end
      end
    end
  end

  assign lap_q = lapped_q[job_ring];

  // The wrap takes five jobs on one ring, too deep for a free search, so its
  // own task steers every job down the shortest path, a failed FETCH.
`ifdef RING_WRAP
  always_comb begin
    if (rst_n) begin
      m_wrap_no_abort : assume (write_abort == '0);
      m_wrap_record_ok : assume (!(record_out_q && dma_err));
      m_wrap_fetch_fails : assume (!(dma_done && !record_out_q) || dma_err);
      m_wrap_ready : assume (cmd_ready);
      c_wrap : cover (fetch_new && (cons_q[job_ring] == '0) && lap_q);
    end
  end
`else
  always_comb begin
    if (rst_n) begin
      c_record : cover (record_written);
      c_abort_early : cover (commit && aborted_q && early_abort_q);
      c_abort_idle : cover (abort_idle);
      c_record_dropped : cover (record_end && !record_seen_q && !record_issued);
      c_halt : cover (record_written && dma_err);
    end
  end
`endif

endmodule

bind rpk_host rpk_ring_props u_ring_props (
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
