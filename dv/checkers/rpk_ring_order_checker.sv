// Ring-order assertions bound to the host interface.
module rpk_ring_order_checker
  import rpk_pkg::*;
  import rpk_host_pkg::*;
(
    `include "rpk_ring_ports.svh"
);

  rpk_ring_ghost ghost (.*);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // DMA, SEQUENCER AND KEY PORT
  // The formal ring proof assumes these of the units around the host.
  m_done_owed :
  assert property (dma_done |-> ghost.outstanding_q != '0);
  m_issue_rise :
  assert property (record_issued && !ghost.record_issued_q |->
      ghost.record_out_q && !ghost.dma_abort_q && !ghost.accept_q);
  m_issue_hold :
  assert property (ghost.record_issued_q && !ghost.accept_q |-> record_issued);
  m_issue_clear :
  assert property (ghost.accept_q |-> !record_issued);
  m_record_drop :
  assert property (ghost.record_end && !ghost.record_seen_q && !record_issued |->
      ghost.record_abort_q || dma_abort);
  m_job_done :
  assert property (job_done |-> ghost.job_run_q || job_abort);
  m_job_aborted :
  assert property (job_done && (job_status == ST_ABORTED) |-> job_abort || ghost.job_aborted_q);
  m_job_idle :
  assert property (job_idle |-> job_done || (!ghost.job_run_q && !ghost.job_aborted_q));
  m_key_done :
  assert property (key_done |-> ghost.key_run_q);

  // DECODE
  // The command registers of decode are loaded by the first decode after reset.
  logic decoded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) decoded_q <= 1'b0;
    else if (decode_valid) decoded_q <= 1'b1;
  end

  m_decode_kinds :
  assert property (decoded_q |-> ghost.decode_kinds);
  m_decode_held :
  assert property (ghost.decode_held);
  m_decode_valid :
  assert property (decode_valid == ghost.decode_start_q2);
  m_decode_status :
  assert property (decode_valid |-> decode_status != ST_ABORTED);

  // RING ORDER
  a_fetch_ready :
  assert property (ghost.fetch_new |-> ghost.ready_q[job_ring] && !ghost.hold_q);
  a_fetch_alone :
  assert property (ghost.fetch_new |-> !ghost.open_q);
  a_fetch_index :
  assert property (ghost.fetch_new |->
      ghost.fetch_aligned && (ghost.fetch_index == ghost.cons_q[job_ring]));
  a_record_open :
  assert property (ghost.record_present |-> ghost.open_q && (job_ring == ghost.ring_q));
  a_record_index :
  assert property (ghost.record_present |-> ghost.cmd_record.index == ghost.index_q);
  a_record_addr :
  assert property (ghost.record_present |->
      ghost.record_aligned && (ghost.record_index == ghost.index_q));
  a_record_alone :
  assert property (ghost.record_accept |-> ghost.outstanding_q == '0);
  a_record_last :
  assert property (ghost.accept |-> !ghost.record_out_q);
  a_record_cleared :
  assert property (ghost.record_present |-> !job_abort);
  a_commit_once :
  assert property (ghost.commit |-> ghost.open_q && !ghost.committed_q);
  a_commit_status :
  assert property (ghost.commit |-> (ghost.record_status_q == ST_ABORTED) == ghost.aborted_q);
  a_active :
  assert property (job_active == ghost.open_now);
  a_abort_hit :
  assert property (dma_abort && !ghost.dma_abort_q |->
      ghost.open_now && ghost.write_abort[ghost.ring_now] && !ghost.committed_now);

  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    logic own;

    assign own = ghost.open_q && (ghost.ring_q == RingW'(r));

    a_cons :
    assert property (cons[r] == ghost.cons_q[r]);
    a_counts :
    assert property ((ghost.fetched_q[r] - ghost.recorded_q[r]) == 2'(own));
    a_locked :
    assert property (ghost.write_locked[r] |->
        !ghost.enable_q[r] && !(ghost.open_now && (ghost.ring_now == RingW'(r))));

    // progress, counted in jobs served and free cycles
    a_turn_served :
    assert property (ghost.served_q[r] <= 3'd3);
    a_turn_free :
    assert property (ghost.free_q[r] <= 3'd4);
  end

  // A job waits on its units for as long as they take, but its own steps
  // between their answers are few.
  a_job_quiet :
  assert property (ghost.quiet_q <= 5'd16);

endmodule

bind rpk_host rpk_ring_order_checker u_ring_order_checker (
    `include "rpk_ring_bind.svh"
);
