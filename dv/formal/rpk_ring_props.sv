// Ring-order properties of the host interface for the formal proof.
`ifdef RING_ADDR
`define RING_CHECK assume
`elsif RING_PROGRESS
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

  // PROGRESS
  for (genvar r = 0; r < NumRings; r++) begin : g_turn
    always_comb begin
      if (rst_n) begin
        a_turn_served : `RING_CHECK (ghost.served_q[r] <= 3'd3);
        a_turn_free : `RING_CHECK (ghost.free_q[r] <= 3'd4);
      end
    end
  end

  // SCHEDULER STATES
  // A job enters at most 13 states, whatever the units do. The time it
  // spends in each is bounded only under the answer bounds below.
  sched_state_e state_q;
  sched_state_e state_last_q;
  logic [4:0] visits_q;
  logic [4:0] dwell_q;  // cycles so far in state_last_q

  assign state_q = u_sched.state_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_last_q <= S_IDLE;
      visits_q     <= '0;
      dwell_q      <= '0;
    end else begin
      state_last_q <= state_q;
      if (state_q == S_IDLE) begin
        visits_q <= '0;
        dwell_q  <= '0;
      end else if (state_q != state_last_q) begin
        if (visits_q != '1) visits_q <= visits_q + 1'b1;
        dwell_q <= 5'd1;
      end else if (dwell_q != '1) begin
        dwell_q <= dwell_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_job_quiet : `RING_CHECK (ghost.quiet_q <= 5'd16);
      a_job_visits : `RING_CHECK (visits_q <= 5'd13);
      a_pending : `RING_CHECK (ghost.outstanding_q == u_sched.pending_q);
    end
  end

`ifdef RING_PROGRESS
  // ANSWER BOUNDS
  // Each wait on a unit lasts at most the given number of cycles.
  localparam int unsigned ReadyWait = 1;
  localparam int unsigned DoneWait = 2;
  localparam int unsigned IdleWait = 2;
  localparam int unsigned JobWait = 4;
  localparam int unsigned SweepRiseWait = 2;
  localparam int unsigned SweepBusyWait = 4;
  localparam int unsigned KeyBusyWait = 2;
  localparam int unsigned KeyWait = 4;

  localparam int unsigned NumWaits = 9;

  logic [NumWaits-1:0]      stall;
  logic [NumWaits-1:0][2:0] stall_q;

  assign stall[0] = cmd_valid && !cmd_ready;
  assign stall[1] = (ghost.outstanding_q != '0) && !dma_done;
  assign stall[2] = !dma_idle && (ghost.outstanding_q == '0) && !cmd_valid;
  assign stall[3] = !job_idle && !ghost.job_run_q && !ghost.job_aborted_q;
  assign stall[4] = (ghost.job_run_q || job_abort) && !job_done;
  assign stall[5] = ghost.sweep_wait_q && !sweep_busy;
  assign stall[6] = sweep_busy;
  assign stall[7] = key_busy;
  assign stall[8] = ghost.key_run_q && !key_done;

  logic sweep_busy_q;
  logic boot_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_q      <= '0;
      sweep_busy_q <= 1'b0;
      boot_done_q  <= 1'b0;
    end else begin
      for (int i = 0; i < NumWaits; i++) stall_q[i] <= stall[i] ? stall_q[i] + 1'b1 : '0;
      sweep_busy_q <= sweep_busy;
      boot_done_q  <= boot_done;
    end
  end

  always_comb begin
    if (rst_n) begin
      m_ready_wait : assume (stall_q[0] <= ReadyWait);
      m_done_wait : assume (stall_q[1] <= DoneWait);
      m_dma_idle_wait : assume (stall_q[2] <= IdleWait);
      m_job_idle_wait : assume (stall_q[3] <= IdleWait);
      m_job_wait : assume (stall_q[4] <= JobWait);
      m_sweep_rise_wait : assume (stall_q[5] <= SweepRiseWait);
      m_sweep_busy_wait : assume (stall_q[6] <= SweepBusyWait);
      m_key_busy_wait : assume (stall_q[7] <= KeyBusyWait);
      m_key_wait : assume (stall_q[8] <= KeyWait);
      m_boot_held : assume (!boot_done_q || boot_done);
      m_sweep_asked :
      assume (!(sweep_busy && !sweep_busy_q) || sweep_req || ghost.sweep_wait_q || !boot_done);
    end
  end

  // STATE DWELL
  // One assertion per state, so that abc pdr takes each state on its own.
  for (genvar k = 1; k < 12; k++) begin : g_dwell
    always_comb begin
      if (rst_n) a_dwell : assert ((state_last_q != sched_state_e'(k)) || (dwell_q <= 5'd16));
    end
  end

  // The answer bounds leave a ring that waits out three other jobs reachable.
  always_comb begin
    if (rst_n) c_turn_last : cover (ghost.fetch_new && (ghost.served_q[job_ring] == 3'd3));
  end
`endif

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
