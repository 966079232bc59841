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
    input logic     dma_idle,
    input logic     record_issued,

    // sequencer and key port
    input logic job_start,
    input logic job_abort,
    input logic job_idle,
    input logic job_done,
    input status_e job_status,
    input logic key_start,
    input logic key_busy,
    input logic key_done,

    // sweeps
    input logic sweep_req,
    input logic sweep_busy,
    input logic boot_done,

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
