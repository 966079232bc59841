// Ghost ring state of the ring-order checks, shared by the bound checker and the formal proof.
module rpk_ring_ghost
  import rpk_pkg::*;
  import rpk_host_pkg::*;
(
    `include "rpk_ring_ports.svh"
);

  // STATE READ BY THE PROPERTIES
  // The checker and the formal props read these through the instance name.
  logic    [NumRings-1:0]               write_size;
  logic    [NumRings-1:0]               write_locked;  // a base or SIZE
  logic    [NumRings-1:0]               write_abort;
  logic    [NumRings-1:0][RingIdxW-1:0] mask;
  logic    [NumRings-1:0][RingIdxW-1:0] prod_q;
  logic    [NumRings-1:0][RingIdxW-1:0] cons_q;  // advanced by each record written
  logic    [NumRings-1:0][RingIdxW-1:0] posted;  // posted and not yet recorded
  logic    [NumRings-1:0]               enable_q;
  logic    [NumRings-1:0]               ready_q;  // the spec's pick rule, last cycle
  logic    [NumRings-1:0][         1:0] fetched_q;
  logic    [NumRings-1:0][         1:0] recorded_q;
  logic                                 hold_q;

  logic                                 fetch_new;  // first cycle a FETCH is presented
  logic                                 open_q;  // fetched, record response not back
  logic                                 open_now;
  logic    [   RingW-1:0]               ring_q;
  logic    [   RingW-1:0]               ring_now;
  logic    [RingIdxW-1:0]               index_q;
  logic                                 aborted_q;  // an abort hit before the commit point
  logic                                 early_abort_q;  // and before the descriptor arrived
  logic                                 committed_q;
  logic                                 committed_now;
  logic                                 desc_read_q;  // the FETCH's done has been seen

  logic    [         2:0]               outstanding_q;
  logic                                 accept;
  logic                                 accept_q;
  logic                                 record_present;
  logic                                 record_accept;
  logic                                 record_out_q;  // RECORD accepted, its done not seen
  logic                                 record_seen_q;  // its AWVALID has been raised
  logic                                 record_abort_q;  // an abort reached it
  logic    [         7:0]               record_status_q;
  logic                                 record_issued_q;
  logic                                 dma_abort_q;
  logic                                 commit;  // first cycle of the record's AWVALID
  logic                                 record_end;  // the RECORD's done
  logic                                 record_written;  // and its AWVALID had been raised
  logic                                 job_run_q;
  logic                                 job_aborted_q;  // since its start
  logic                                 key_run_q;
  record_t                              cmd_record;

  logic                                 free;  // no job open, hold low, reset sweep ended
  logic    [NumRings-1:0]               waiting;  // ready, and no job of its own open
  logic    [NumRings-1:0][         2:0] served_q;  // jobs of other rings while waiting
  logic    [NumRings-1:0][         2:0] free_q;  // free cycles while waiting
  logic                                 owed;  // a unit owes the job an answer
  logic    [         4:0]               quiet_q;  // cycles of the open job with none owed

  // APB WRITES
  logic                                 write_ok;
  logic    [   RingW-1:0]               write_ring;
  logic    [NumRings-1:0]               write_ctrl;
  logic    [NumRings-1:0]               write_prod;
  logic    [NumRings-1:0]               stop_now;

  assign write_ok   = rst_n && psel && penable && pwrite && !pslverr && (paddr[11:8] == RingPage);
  assign write_ring = paddr[7:6];

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      logic hit;
      hit             = write_ok && (write_ring == RingW'(r));
      write_size[r]   = hit && (paddr[5:0] == 6'h10);
      write_ctrl[r]   = hit && (paddr[5:0] == 6'h14);
      write_prod[r]   = hit && (paddr[5:0] == 6'h18);
      write_abort[r]  = hit && (paddr[5:0] == 6'h28) && pwdata[0];
      write_locked[r] = write_size[r] || (hit && (paddr[5:4] == 2'b00));
      stop_now[r]     = write_abort[r] || (write_ctrl[r] && !pwdata[CtrlEnable]);
    end
  end

  // COMMAND PORT
  logic present_fetch;
  logic fetch_wait_q;

  assign accept         = cmd_valid && cmd_ready;
  assign present_fetch  = cmd_valid && (cmd.op == DMA_FETCH);
  assign fetch_new      = present_fetch && !fetch_wait_q;
  assign record_present = cmd_valid && (cmd.op == DMA_RECORD);
  assign record_accept  = accept && (cmd.op == DMA_RECORD);
  assign cmd_record     = record_t'(cmd.record);

  // Every RECORD goes to an idle DMA, so a done while it is out is its own.
  assign commit         = record_out_q && record_issued && !record_seen_q;
  assign record_end     = record_out_q && dma_done;
  assign record_written = record_end && (record_seen_q || record_issued);

  // GHOST JOB
  assign open_now       = open_q || fetch_new;
  assign ring_now       = open_q ? ring_q : job_ring;
  assign committed_now  = (committed_q && !fetch_new) || commit;

  // GHOST RINGS
  logic [NumRings-1:0] halted_q;
  logic [NumRings-1:0][SizeW-1:0] size_q;
  logic [NumRings-1:0] ready;

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      mask[r]   = RingIdxW'((11'd1 << size_q[r]) - 11'd1);
      posted[r] = (prod_q[r] - cons_q[r]) & mask[r];
      ready[r]  = enable_q[r] && !halted_q[r] && (posted[r] != '0) && !stop_now[r];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      size_q     <= {NumRings{SizeReset}};
      prod_q     <= '0;
      cons_q     <= '0;
      enable_q   <= '0;
      halted_q   <= '0;
      ready_q    <= '0;
      fetched_q  <= '0;
      recorded_q <= '0;
      hold_q     <= 1'b1;
    end else begin
      ready_q <= ready;
      hold_q  <= hold;
      for (int r = 0; r < NumRings; r++) begin
        if (write_size[r]) begin
          size_q[r] <= pwdata[SizeW-1:0];
          prod_q[r] <= '0;
          cons_q[r] <= '0;
        end else begin
          if (write_prod[r]) prod_q[r] <= pwdata[RingIdxW-1:0];
          if (record_written && open_q && (ring_q == RingW'(r))) begin
            cons_q[r] <= (cons_q[r] + 1'b1) & mask[r];
          end
        end

        if (write_ctrl[r]) begin
          enable_q[r] <= pwdata[CtrlEnable];
          if (pwdata[CtrlEnable]) halted_q[r] <= 1'b0;
        end
        if (write_abort[r]) enable_q[r] <= 1'b0;
        if (record_written && dma_err && open_q && (ring_q == RingW'(r))) begin
          enable_q[r] <= 1'b0;
          halted_q[r] <= 1'b1;
        end

        if (fetch_new && (job_ring == RingW'(r))) fetched_q[r] <= fetched_q[r] + 1'b1;
        if (record_written && open_q && (ring_q == RingW'(r))) begin
          recorded_q[r] <= recorded_q[r] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_wait_q    <= 1'b0;
      open_q          <= 1'b0;
      ring_q          <= '0;
      index_q         <= '0;
      aborted_q       <= 1'b0;
      early_abort_q   <= 1'b0;
      committed_q     <= 1'b0;
      desc_read_q     <= 1'b0;
      outstanding_q   <= '0;
      accept_q        <= 1'b0;
      record_out_q    <= 1'b0;
      record_seen_q   <= 1'b0;
      record_abort_q  <= 1'b0;
      record_status_q <= '0;
      record_issued_q <= 1'b0;
      dma_abort_q     <= 1'b0;
      job_run_q       <= 1'b0;
      job_aborted_q   <= 1'b0;
      key_run_q       <= 1'b0;
    end else begin
      fetch_wait_q    <= present_fetch && !cmd_ready && !dma_abort;
      outstanding_q   <= outstanding_q + 3'(accept) - 3'(dma_done);
      accept_q        <= accept;
      record_issued_q <= record_issued;
      dma_abort_q     <= dma_abort;

      // ghost job
      if (fetch_new) begin
        open_q        <= 1'b1;
        ring_q        <= job_ring;
        index_q       <= cons_q[job_ring];
        aborted_q     <= 1'b0;
        early_abort_q <= 1'b0;
        committed_q   <= 1'b0;
        desc_read_q   <= 1'b0;
      end else if (record_written) begin
        open_q <= 1'b0;
      end
      if (open_now && write_abort[ring_now] && !committed_now) begin
        aborted_q <= 1'b1;
        if (!desc_read_q) early_abort_q <= 1'b1;
      end
      if (commit) committed_q <= 1'b1;
      if (open_q && dma_done && !record_out_q) desc_read_q <= 1'b1;

      // record in the DMA
      if (record_accept) begin
        record_out_q    <= 1'b1;
        record_seen_q   <= 1'b0;
        record_abort_q  <= dma_abort;
        record_status_q <= cmd_record.status;
      end else begin
        if (record_end) record_out_q <= 1'b0;
        if (commit) record_seen_q <= 1'b1;
        if (record_out_q && dma_abort) record_abort_q <= 1'b1;
      end

      if (job_start) job_run_q <= 1'b1;
      else if (job_done) job_run_q <= 1'b0;

      if (job_done) job_aborted_q <= 1'b0;
      else if (job_abort) job_aborted_q <= 1'b1;

      if (key_start) key_run_q <= 1'b1;
      else if (key_done) key_run_q <= 1'b0;
    end
  end

  // PROGRESS
  // Every free cycle with a ring ready is a pick, so a waiting ring sees at
  // most three jobs of other rings and four free cycles before its FETCH. A
  // job already open when the wait begins is one of the three.
  logic [NumRings-1:0] waited_q;
  logic [NumRings-1:0] other_job;
  logic                sweep_wait_q;  // requested, busy not yet seen

  assign free = !open_now && !hold && boot_done;
  assign owed = cmd_valid || (outstanding_q != '0) || !dma_idle || job_run_q || job_abort ||
      !job_idle || key_run_q || key_busy || sweep_req || sweep_wait_q || sweep_busy;

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      waiting[r] = ready[r] && !(open_now && (ring_now == RingW'(r)));
      other_job[r] = (fetch_new && (job_ring != RingW'(r))) ||
          (!waited_q[r] && open_q && (ring_q != RingW'(r)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited_q     <= '0;
      served_q     <= '0;
      free_q       <= '0;
      quiet_q      <= '0;
      sweep_wait_q <= 1'b0;
    end else begin
      waited_q <= waiting;
      for (int r = 0; r < NumRings; r++) begin
        if (!waiting[r]) begin
          served_q[r] <= '0;
          free_q[r]   <= '0;
        end else begin
          if (other_job[r] && (served_q[r] != '1)) served_q[r] <= served_q[r] + 1'b1;
          if (free && (free_q[r] != '1)) free_q[r] <= free_q[r] + 1'b1;
        end
      end

      if (!open_q || record_written) quiet_q <= '0;
      else if (!owed && (quiet_q != '1)) quiet_q <= quiet_q + 1'b1;

      if (sweep_req) sweep_wait_q <= 1'b1;
      else if (sweep_busy) sweep_wait_q <= 1'b0;
    end
  end

  // FETCH AND RECORD FIELDS
  logic [RingIdxW-1:0] fetch_index;
  logic [RingIdxW-1:0] record_index;
  logic                fetch_aligned;
  logic                record_aligned;

  assign fetch_index    = cmd.addr[6+:RingIdxW] - desc_base[job_ring][RingIdxW-1:0];
  assign record_index   = cmd.addr[4+:RingIdxW] - cpl_base[ring_q][RingIdxW-1:0];
  assign fetch_aligned  = cmd.addr[5:0] == '0;
  assign record_aligned = cmd.addr[3:0] == '0;

  // DECODE RULES
  // Decode answers two cycles after its start, gives LOAD and STORE commands
  // only and never ABORTED, and holds the job from one start to the next.
  logic decode_kinds;
  logic decode_held;
  logic decode_start_q;
  logic decode_start_q2;
  logic decode_job_known_q;  // decode_job_q was sampled out of reset
  job_t decode_job_q;

  // The job registers have no reset, and at a reset edge they load whenever
  // the scheduler's start flop still holds a 1 from before the reset. The
  // first cycle after a reset therefore has no held job to compare with.
  assign decode_held = !decode_job_known_q || decode_start_q || (decode_job == decode_job_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_start_q     <= 1'b0;
      decode_start_q2    <= 1'b0;
      decode_job_known_q <= 1'b0;
    end else begin
      decode_start_q     <= decode_start;
      decode_start_q2    <= decode_start_q;
      decode_job_known_q <= 1'b1;
    end
    decode_job_q <= decode_job;
  end

  assign decode_kinds = (load_cmd[LoadA].op == DMA_LOAD) && (load_cmd[LoadB].op == DMA_LOAD) &&
      (load_cmd[LoadN].op == DMA_LOAD) && (store_cmd.op == DMA_STORE);

endmodule
