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
    `include "rpk_ring_ports.svh"
);

  rpk_ring_ghost ghost (.*);

  // ENVIRONMENT
  // The DMA, the sequencer and the key port answer only within their
  // handshakes. Everything else they drive is free.
  always_comb begin
    if (rst_n) begin
      m_decode_kinds : assume (ghost.decode_kinds);
      m_decode_held : assume (ghost.decode_held);
      m_decode_valid : assume (decode_valid == ghost.decode_start_q2);
      m_decode_status : assume (!decode_valid || (decode_status != ST_ABORTED));
      m_done_owed : assume (!dma_done || (ghost.outstanding_q != '0));
      m_issue_rise :
      assume (!(record_issued && !ghost.record_issued_q) ||
          (ghost.record_out_q && !ghost.dma_abort_q && !ghost.accept_q));
      m_issue_hold : assume (!(ghost.record_issued_q && !ghost.accept_q) || record_issued);
      m_issue_clear : assume (!ghost.accept_q || !record_issued);
      m_record_drop :
      assume (!(ghost.record_end && !ghost.record_seen_q && !record_issued) ||
          ghost.record_abort_q || dma_abort);
      m_job_done : assume (!job_done || ghost.job_run_q || job_abort);
      m_job_aborted :
      assume (!(job_done && (job_status == ST_ABORTED)) || job_abort || ghost.job_aborted_q);
      m_job_idle : assume (!job_idle || job_done || (!ghost.job_run_q && !ghost.job_aborted_q));
      m_key_done : assume (!key_done || ghost.key_run_q);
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
      m_ring_small : assume (!(|ghost.write_size) || (pwdata[SizeW-1:0] <= 4'd3));
    end
  end

  // RING ORDER
  // The address task takes the order properties as proven and checks only
  // the index bits of the FETCH and RECORD addresses.
`ifdef RING_ADDR
  always_comb begin
    if (rst_n) begin
      a_fetch_index :
      assert (!ghost.fetch_new ||
          (ghost.fetch_aligned && (ghost.fetch_index == ghost.cons_q[job_ring])));
      a_record_addr :
      assert (!ghost.record_present ||
          (ghost.record_aligned && (ghost.record_index == ghost.index_q)));
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
      a_fetch_ready : `RING_CHECK (!ghost.fetch_new || (ghost.ready_q[job_ring] && !ghost.hold_q));
      a_fetch_alone : `RING_CHECK (!ghost.fetch_new || !ghost.open_q);
      a_record_open :
      `RING_CHECK (!ghost.record_present || (ghost.open_q && (job_ring == ghost.ring_q)));
      a_record_index :
      `RING_CHECK (!ghost.record_present || (ghost.cmd_record.index == ghost.index_q));
      a_record_alone : `RING_CHECK (!ghost.record_accept || (ghost.outstanding_q == '0));
      a_record_last : `RING_CHECK (!ghost.accept || !ghost.record_out_q);
      a_record_cleared : `RING_CHECK (!ghost.record_present || !job_abort);
      a_commit_once : `RING_CHECK (!ghost.commit || (ghost.open_q && !ghost.committed_q));
      a_commit_status :
      `RING_CHECK (!ghost.commit || ((ghost.record_status_q == ST_ABORTED) == ghost.aborted_q));
      a_active : `RING_CHECK (job_active == ghost.open_now);
      a_abort_hit :
      `RING_CHECK (!(dma_abort && !ghost.dma_abort_q) ||
          (ghost.open_now && ghost.write_abort[ghost.ring_now] && !ghost.committed_now));
    end
  end

  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    logic own;

    assign own = ghost.open_q && (ghost.ring_q == RingW'(r));

    always_comb begin
      if (rst_n) begin
        a_cons : `RING_CHECK (cons[r] == ghost.cons_q[r]);
        a_counts : `RING_CHECK ((ghost.fetched_q[r] - ghost.recorded_q[r]) == 2'(own));
        a_locked :
        `RING_CHECK (!ghost.write_locked[r] ||
            (!ghost.enable_q[r] && !(ghost.open_now && (ghost.ring_now == RingW'(r)))));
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
      if (ghost.write_abort[r] && ghost.enable_q[r] && (ghost.posted[r] != '0) &&
          !(ghost.open_now && (ghost.ring_now == RingW'(r)))) begin
        abort_idle = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lapped_q <= '0;
    end else begin
      for (int r = 0; r < NumRings; r++) begin
        if (ghost.write_size[r]) lapped_q[r] <= 1'b0;
        else if (ghost.fetch_new && (job_ring == RingW'(r)) &&
                 (ghost.cons_q[r] == ghost.mask[r])) begin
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
      m_wrap_no_abort : assume (ghost.write_abort == '0);
      m_wrap_record_ok : assume (!(ghost.record_out_q && dma_err));
      m_wrap_fetch_fails : assume (!(dma_done && !ghost.record_out_q) || dma_err);
      m_wrap_ready : assume (cmd_ready);
      c_wrap : cover (ghost.fetch_new && (ghost.cons_q[job_ring] == '0) && lap_q);
    end
  end
`else
  always_comb begin
    if (rst_n) begin
      c_record : cover (ghost.record_written);
      c_abort_early : cover (ghost.commit && ghost.aborted_q && ghost.early_abort_q);
      c_abort_idle : cover (abort_idle);
      c_record_dropped : cover (ghost.record_end && !ghost.record_seen_q && !record_issued);
      c_halt : cover (ghost.record_written && dma_err);
    end
  end
`endif

endmodule

bind rpk_host rpk_ring_props u_ring_props (
    `include "rpk_ring_bind.svh"
);
