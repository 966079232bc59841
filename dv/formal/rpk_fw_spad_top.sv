// One scratchpad with free inputs, for the port reach proofs.
module rpk_fw_spad_top
  import rpk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              dma_req,
    input logic              dma_we,
    input logic [HalfAw-1:0] dma_addr,
    input logic [ WordW-1:0] dma_wdata,

    input logic              seq_req,
    input logic              seq_we,
    input logic [SpadAw-1:0] seq_addr,
    input logic [ WordW-1:0] seq_wdata,

    input logic             sweep_req,
    input sweep_e           sweep_kind,
    input logic [SlotW-1:0] sweep_slot,

    input logic             key_start,
    input logic [SlotW-1:0] key_slot,
    input key_type_e        key_kind,
    input logic [ LenW-1:0] key_words,
    input logic             key_prime,
    input logic             key_abort,

    input logic             km_valid,
    input logic             km_last,
    input logic [WordW-1:0] km_data
);

  rpk_spad_if #(.Aw(HalfAw)) dma_port ();
  rpk_spad_if seq_port ();
  rpk_sweep_if sweep ();
  rpk_key_if key ();

  logic km_req;
  logic km_ready;

  rpk_spad u_spad (
      .clk     (clk),
      .rst_n   (rst_n),
      .dma_port(dma_port),
      .seq_port(seq_port),
      .sweep   (sweep),
      .key     (key),
      .km_req  (km_req),
      .km_valid(km_valid),
      .km_ready(km_ready),
      .km_data (km_data),
      .km_last (km_last)
  );

  always_comb begin
    dma_port.req   = dma_req;
    dma_port.we    = dma_we;
    dma_port.addr  = dma_addr;
    dma_port.wdata = dma_wdata;
    seq_port.req   = seq_req;
    seq_port.we    = seq_we;
    seq_port.addr  = seq_addr;
    seq_port.wdata = seq_wdata;
    sweep.req      = sweep_req;
    sweep.kind     = sweep_kind;
    sweep.slot     = sweep_slot;
    key.start      = key_start;
    key.slot       = key_slot;
    key.kind       = key_kind;
    key.words      = key_words;
    key.prime      = key_prime;
    key.abort      = key_abort;
  end

endmodule
