// Host interface with a free environment, for the privilege proof at the job, key and sweep ports.
module rpk_fw_host_top
  import rpk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ApbAw-1:0] paddr,
    input logic             psel,
    input logic             penable,
    input logic             pwrite,
    input logic [ApbDw-1:0] pwdata,
    input logic [      3:0] pstrb,
    input logic [      2:0] pprot,

    input logic         dma_cmd_ready,
    input logic         dma_desc_valid,
    input logic [511:0] dma_desc_data,
    input logic         dma_done,
    input logic         dma_err,
    input logic         dma_err_write,
    input logic [  1:0] dma_err_resp,
    input logic         dma_idle,
    input logic         dma_record_issued,

    input logic              job_idle,
    input logic              job_done,
    input status_e           job_status,
    input logic [CountW-1:0] job_products0,
    input logic [CountW-1:0] job_products1,

    input logic sweep_busy,
    input logic sweep_boot_done,

    input logic                 key_busy,
    input logic                 key_done,
    input logic                 key_ok,
    input logic [KeyEbitsW-1:0] key_ebits,

    input logic pwr_hold
);

  rpk_dma_if dma ();
  rpk_job_if job ();
  rpk_sweep_if sweep ();
  rpk_key_if key ();
  rpk_pwr_if pwr ();

  logic             pready;
  logic [ApbDw-1:0] prdata;
  logic             pslverr;
  logic             irq;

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

  always_comb begin
    dma.cmd_ready     = dma_cmd_ready;
    dma.desc_valid    = dma_desc_valid;
    dma.desc_data     = dma_desc_data;
    dma.done          = dma_done;
    dma.err           = dma_err;
    dma.err_write     = dma_err_write;
    dma.err_resp      = dma_err_resp;
    dma.idle          = dma_idle;
    dma.record_issued = dma_record_issued;
    job.idle          = job_idle;
    job.done          = job_done;
    job.status        = job_status;
    job.products0     = job_products0;
    job.products1     = job_products1;
    sweep.busy        = sweep_busy;
    sweep.boot_done   = sweep_boot_done;
    key.busy          = key_busy;
    key.done          = key_done;
    key.ok            = key_ok;
    key.ebits         = key_ebits;
    pwr.hold          = pwr_hold;
  end

endmodule
