// Flat-port shell around the scratchpad for equivalence runs.
module rpk_spad_flat
  import rpk_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                dma_req,
    input  logic                dma_we,
    input  logic   [HalfAw-1:0] dma_addr,
    input  logic   [ WordW-1:0] dma_wdata,
    output logic                dma_gnt,
    output logic                dma_rvalid,
    output logic   [ WordW-1:0] dma_rdata,
    input  logic                seq_req,
    input  logic                seq_we,
    input  logic   [SpadAw-1:0] seq_addr,
    input  logic   [ WordW-1:0] seq_wdata,
    output logic                seq_gnt,
    output logic                seq_rvalid,
    output logic   [ WordW-1:0] seq_rdata,
    input  logic                sweep_req,
    input  sweep_e              sweep_kind,
    input  logic   [ SlotW-1:0] sweep_slot,
    output logic                sweep_busy,
    output logic                sweep_boot_done,
    output logic                km_req,
    input  logic                km_valid,
    output logic                km_ready,
    input  logic   [ WordW-1:0] km_data,
    input  logic                km_last
);

  rpk_spad_if #(.Aw(HalfAw)) dma_port ();
  rpk_spad_if #(.Aw(SpadAw)) seq_port ();
  rpk_sweep_if sweep ();

  // DMA PORT
  assign dma_port.req    = dma_req;
  assign dma_port.we     = dma_we;
  assign dma_port.addr   = dma_addr;
  assign dma_port.wdata  = dma_wdata;
  assign dma_gnt         = dma_port.gnt;
  assign dma_rvalid      = dma_port.rvalid;
  assign dma_rdata       = dma_port.rdata;

  // SEQUENCER PORT
  assign seq_port.req    = seq_req;
  assign seq_port.we     = seq_we;
  assign seq_port.addr   = seq_addr;
  assign seq_port.wdata  = seq_wdata;
  assign seq_gnt         = seq_port.gnt;
  assign seq_rvalid      = seq_port.rvalid;
  assign seq_rdata       = seq_port.rdata;

  // SWEEP
  assign sweep.req       = sweep_req;
  assign sweep.kind      = sweep_kind;
  assign sweep.slot      = sweep_slot;
  assign sweep_busy      = sweep.busy;
  assign sweep_boot_done = sweep.boot_done;

  rpk_spad u_spad (
      .clk     (clk),
      .rst_n   (rst_n),
      .dma_port(dma_port),
      .seq_port(seq_port),
      .sweep   (sweep),
      .km_req  (km_req),
      .km_valid(km_valid),
      .km_ready(km_ready),
      .km_data (km_data),
      .km_last (km_last)
  );

endmodule
