// Sequencer mover with free inputs, for the vault transfer proof.
module rpk_fw_mover_top
  import rpk_pkg::*;
  import rpk_expseq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   start,
    input ep_kind_e               src_kind,
    input logic      [       2:0] src_sel,
    input ep_kind_e               dst_kind,
    input logic      [       2:0] dst_sel,
    input logic      [SpadAw-1:0] src_addr,
    input logic      [HalfAw-1:0] dst_addr,
    input logic      [  LenW-1:0] count,
    input logic                   clear_lsb,
    input logic                   carry,
    input logic                   flush,
    input logic                   wipe,

    input logic             spad_gnt,
    input logic             spad_rvalid,
    input logic [WordW-1:0] spad_rdata,

    input logic             pair_gnt,
    input logic             pair_rvalid,
    input logic [WordW-1:0] pair_rdata,
    input logic             addinv_gnt,
    input logic             addinv_rvalid,
    input logic [WordW-1:0] addinv_rdata,

    input logic             stream_valid,
    input logic [WordW-1:0] stream_data,
    input logic             trng_valid,
    input logic [WordW-1:0] trng_data
);

  rpk_buf_if pair_buf ();
  rpk_buf_if addinv_buf ();

  logic              busy;
  logic              spad_req;
  logic              spad_we;
  logic [SpadAw-1:0] spad_addr;
  logic [ WordW-1:0] spad_wdata;
  logic              stream_ready;
  logic              trng_ready;
  logic              word_fire;
  logic [  LenW-1:0] word_index;
  logic [ WordW-1:0] word_data;

  rpk_expseq_mover u_mover (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .src_kind    (src_kind),
      .src_sel     (src_sel),
      .dst_kind    (dst_kind),
      .dst_sel     (dst_sel),
      .src_addr    (src_addr),
      .dst_addr    (dst_addr),
      .count       (count),
      .clear_lsb   (clear_lsb),
      .carry       (carry),
      .flush       (flush),
      .wipe        (wipe),
      .busy        (busy),
      .spad_req    (spad_req),
      .spad_we     (spad_we),
      .spad_addr   (spad_addr),
      .spad_wdata  (spad_wdata),
      .spad_gnt    (spad_gnt),
      .spad_rvalid (spad_rvalid),
      .spad_rdata  (spad_rdata),
      .pair_buf    (pair_buf),
      .addinv_buf  (addinv_buf),
      .stream_valid(stream_valid),
      .stream_ready(stream_ready),
      .stream_data (stream_data),
      .trng_valid  (trng_valid),
      .trng_ready  (trng_ready),
      .trng_data   (trng_data),
      .word_fire   (word_fire),
      .word_index  (word_index),
      .word_data   (word_data)
  );

  always_comb begin
    pair_buf.gnt      = pair_gnt;
    pair_buf.rvalid   = pair_rvalid;
    pair_buf.rdata    = pair_rdata;
    addinv_buf.gnt    = addinv_gnt;
    addinv_buf.rvalid = addinv_rvalid;
    addinv_buf.rdata  = addinv_rdata;
  end

endmodule
