// Host interface and power control in a free environment for the ring-order proof.
module rpk_ring_formal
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
    input logic [      3:0] pstrb,
    input logic [      2:0] pprot,

    // DMA responses
    input logic         cmd_ready,
    input logic         desc_valid,
    input logic [511:0] desc_data,
    input logic         dma_done,
    input logic         dma_err,
    input logic         dma_err_write,
    input logic [  1:0] dma_err_resp,
    input logic         dma_idle,
    input logic         record_issued,

    // sequencer responses
    input logic                 job_idle,
    input logic                 job_done,
    input status_e              job_status,
    input logic    [CountW-1:0] job_products0,
    input logic    [CountW-1:0] job_products1,

    // sweeps
    input logic sweep_busy,
    input logic boot_done,

    // key port
    input logic                 key_busy,
    input logic                 key_done,
    input logic                 key_ok,
    input logic [KeyEbitsW-1:0] key_ebits,

    input logic qreqn
);

  logic                pready;
  logic [   ApbDw-1:0] prdata;
  logic                pslverr;
  logic                irq;
  logic                qacceptn;
  logic                qdeny;
  logic                qactive;
  logic [NumGates-1:0] gclk;

  rpk_dma_if dma ();
  rpk_job_if job ();
  rpk_sweep_if sweep ();
  rpk_key_if key ();
  rpk_pwr_if pwr ();

  assign dma.cmd_ready     = cmd_ready;
  assign dma.desc_valid    = desc_valid;
  assign dma.desc_data     = desc_data;
  assign dma.done          = dma_done;
  assign dma.err           = dma_err;
  assign dma.err_write     = dma_err_write;
  assign dma.err_resp      = dma_err_resp;
  assign dma.idle          = dma_idle;
  assign dma.record_issued = record_issued;

  assign job.idle          = job_idle;
  assign job.done          = job_done;
  assign job.status        = job_status;
  assign job.products0     = job_products0;
  assign job.products1     = job_products1;

  assign sweep.busy        = sweep_busy;
  assign sweep.boot_done   = boot_done;

  assign key.busy          = key_busy;
  assign key.done          = key_done;
  assign key.ok            = key_ok;
  assign key.ebits         = key_ebits;

  rpk_host u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr),
      .irq    (irq),
      .dma    (dma),
      .job    (job),
      .sweep  (sweep),
      .key    (key),
      .pwr    (pwr)
  );

  rpk_pwr u_pwr (
      .clk     (clk),
      .rst_n   (rst_n),
      .test_en (1'b0),
      .qreqn   (qreqn),
      .qacceptn(qacceptn),
      .qdeny   (qdeny),
      .qactive (qactive),
      .pwr     (pwr),
      .active  ('0),
      .gclk    (gclk)
  );

  // RESET
  // The proof starts in reset, and later resets are free.
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) m_reset_first : assume (!rst_n);
  end

`ifdef RING_WRAP
  always_comb begin
    if (!init_q) begin
      m_wrap_running : assume (rst_n && qreqn && boot_done && !sweep_busy && cmd_ready);
      m_wrap_quiet : assume (!desc_valid && !job_done && !key_done);
      m_wrap_apb : assume (psel && penable && pwrite && (pstrb == 4'hf) && (pprot == 3'b000));
      m_wrap_ring0 : assume ((paddr == 12'h118) || ((paddr == 12'h114) && (pwdata == 32'd1)));
    end
  end
`endif

  // DOORBELL IN Q_STOPPED
  // A doorbell that gives an empty ring work while power control has granted
  // quiescence is fetched once the block is back in Q_RUN.
  logic             doorbell;
  logic             stopped;
  logic             fetch_first;
  logic             fetch_waiting_q;
  logic             stopped_doorbell_q;
  logic [RingW-1:0] stopped_ring_q;
  logic [RingW-1:0] doorbell_ring;

  assign stopped = u_pwr.state_q == 3'b000;
  assign doorbell_ring = paddr[7:6];
  assign doorbell      = psel && penable && pwrite && !pslverr && (paddr[11:8] == RingPage) &&
      (paddr[5:0] == 6'h18) && (u_host.u_regs.prod_q[doorbell_ring] ==
      u_host.u_regs.cons_q[doorbell_ring]) && (pwdata[RingIdxW-1:0] !=
      u_host.u_regs.cons_q[doorbell_ring]);
  assign fetch_first = dma.cmd_valid && (dma.cmd.op == DMA_FETCH) && !fetch_waiting_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_waiting_q    <= 1'b0;
      stopped_doorbell_q <= 1'b0;
      stopped_ring_q     <= '0;
    end else begin
      fetch_waiting_q <= dma.cmd_valid && (dma.cmd.op == DMA_FETCH) && !cmd_ready && !dma.abort;
      if (doorbell && stopped && !stopped_doorbell_q) begin
        stopped_doorbell_q <= 1'b1;
        stopped_ring_q     <= doorbell_ring;
      end
    end
  end

`ifndef RING_WRAP
  always_comb begin
    if (rst_n) begin
      c_stopped_doorbell :
      cover (fetch_first && stopped_doorbell_q && (u_host.job_ring == stopped_ring_q));
    end
  end
`endif

endmodule
