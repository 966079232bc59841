// AXI, command-order and scratchpad-port assertions for the DMA.
module rpk_dma_checker
  import rpk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    cmd_valid,
    input logic    cmd_ready,
    input dma_op_e cmd_op,
    input logic    abort,
    input logic    done,
    input logic    err,
    input logic    err_write,
    input logic    desc_valid,
    input logic    idle,
    input logic    record_issued,

    input logic spad_req,
    input logic spad_we,

    input logic [AxiIdW-1:0] awid,
    input logic [ AxiAw-1:0] awaddr,
    input logic [       7:0] awlen,
    input logic [       2:0] awsize,
    input logic [       1:0] awburst,
    input logic              awlock,
    input logic [       3:0] awcache,
    input logic [       2:0] awprot,
    input logic              awvalid,
    input logic              awready,

    input logic [AxiDw-1:0] wdata,
    input logic [AxiSw-1:0] wstrb,
    input logic             wlast,
    input logic             wvalid,
    input logic             wready,

    input logic bvalid,
    input logic bready,

    input logic [AxiIdW-1:0] arid,
    input logic [ AxiAw-1:0] araddr,
    input logic [       7:0] arlen,
    input logic [       2:0] arsize,
    input logic [       1:0] arburst,
    input logic              arlock,
    input logic [       3:0] arcache,
    input logic [       2:0] arprot,
    input logic              arvalid,
    input logic              arready,

    input logic rvalid,
    input logic rready,
    input logic rlast
);

  localparam int unsigned MaxOutstanding = 8;
  localparam int unsigned PageBytes = 4096;

  // RESET
  always @(posedge clk) begin
    if (!rst_n) begin
      assert (!awvalid && !arvalid && !wvalid)
      else $error("dma: AXI valid high in reset");
    end
  end

  // HANDSHAKE STABILITY
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {araddr, arlen, arsize, arburst, arlock, arcache, arprot, arid}
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awid}
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));

  // BURST SHAPE
  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |->
      arlen < 8'd16 && (32'(araddr[11:0]) + 32'((arlen + 8'd1) << 4)) <= PageBytes);
  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |->
      awlen < 8'd16 && (32'(awaddr[11:0]) + 32'((awlen + 8'd1) << 4)) <= PageBytes);

  // OUTSTANDING ADDRESSES
  // An address counts from the first cycle of its VALID.
  logic ar_new;
  logic aw_new;
  logic ar_waiting_q;
  logic aw_waiting_q;
  int unsigned ar_open_q;
  int unsigned aw_open_q;

  assign ar_new = arvalid && !ar_waiting_q;
  assign aw_new = awvalid && !aw_waiting_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting_q <= 1'b0;
      aw_waiting_q <= 1'b0;
      ar_open_q    <= 0;
      aw_open_q    <= 0;
    end else begin
      ar_waiting_q <= arvalid && !arready;
      aw_waiting_q <= awvalid && !awready;
      ar_open_q    <= ar_open_q + 32'(ar_new) - 32'(rvalid && rready && rlast);
      aw_open_q    <= aw_open_q + 32'(aw_new) - 32'(bvalid && bready);
    end
  end

  a_ar_limit :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open_q <= MaxOutstanding);
  a_aw_limit :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open_q <= MaxOutstanding);
  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rready |-> ar_open_q != 0);
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && bready |-> aw_open_q != 0);

  // W BEATS PER BURST
  // Every W beat belongs to an AW already presented, which is stricter than
  // the AXI allowance of one burst ahead.
  int unsigned burst_beats[$];
  int unsigned w_beat_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_beats.delete();
      w_beat_q <= 0;
    end else begin
      if (aw_new) burst_beats.push_back(awlen + 1);
      if (wvalid) begin
        assert (burst_beats.size() != 0)
        else $error("dma: W beat ahead of every presented AW");
      end
      if (wvalid && wready && burst_beats.size() != 0) begin
        assert (wlast == (w_beat_q == burst_beats[0] - 1))
        else
          $error("dma: WLAST %0d on beat %0d of a %0d-beat burst", wlast, w_beat_q, burst_beats[0]);
        if (wlast) begin
          void'(burst_beats.pop_front());
          w_beat_q <= 0;
        end else begin
          w_beat_q <= w_beat_q + 1;
        end
      end
    end
  end

  // COMMAND ORDER
  dma_op_e open_ops[$];
  bit desc_seen_q;
  int unsigned open_records;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_ops.delete();
      desc_seen_q <= 1'b0;
    end else begin
      if (abort) begin
        assert (!cmd_ready)
        else $error("dma: command accepted during abort");
      end
      if (desc_valid) begin
        assert (open_ops.size() != 0 && open_ops[0] == DMA_FETCH)
        else $error("dma: descriptor without a FETCH at the head");
      end
      if (done) begin
        assert (open_ops.size() != 0)
        else $error("dma: done without an open command");
        if (open_ops.size() != 0) begin
          assert (open_ops[0] != DMA_FETCH || desc_valid || desc_seen_q || abort)
          else $error("dma: FETCH done before its descriptor");
          assert (!err_write || open_ops[0] == DMA_STORE || open_ops[0] == DMA_RECORD)
          else $error("dma: write error on a read command");
          assert (!err || err_write || open_ops[0] == DMA_FETCH || open_ops[0] == DMA_LOAD)
          else $error("dma: read error on a write command");
          void'(open_ops.pop_front());
        end
        desc_seen_q <= 1'b0;
      end else if (desc_valid) begin
        desc_seen_q <= 1'b1;
      end
      if (cmd_valid && cmd_ready) open_ops.push_back(cmd_op);
    end
  end

  always_comb begin
    open_records = 0;
    foreach (open_ops[k]) if (open_ops[k] == DMA_RECORD) open_records++;
  end

  // COMMIT POINT
  a_record_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(record_issued) |-> awvalid);
  a_record_open :
  assert property (@(posedge clk) disable iff (!rst_n) record_issued && !$past(
      record_issued
  ) |-> open_records != 0);
  a_record_clear :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready |=> !record_issued
      || awvalid);

  // IDLE
  // The last done pulse may come in the first idle cycle.
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> open_ops.size() == 32'(done)
      && ar_open_q == 0 && aw_open_q == 0 && !arvalid && !awvalid && !wvalid && !spad_req);

  // SCRATCHPAD PORT
  logic read_side_open;
  logic write_side_open;

  always_comb begin
    read_side_open  = 1'b0;
    write_side_open = 1'b0;
    foreach (open_ops[k]) begin
      if (open_ops[k] == DMA_LOAD) read_side_open = 1'b1;
      if (open_ops[k] == DMA_STORE) write_side_open = 1'b1;
    end
  end

  a_spad_write :
  assert property (@(posedge clk) disable iff (!rst_n) spad_req && spad_we |-> read_side_open);
  a_spad_read :
  assert property (@(posedge clk) disable iff (!rst_n) spad_req && !spad_we |-> write_side_open);

endmodule

bind rpk_dma rpk_dma_checker u_dma_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmd_valid    (ctl.cmd_valid),
    .cmd_ready    (ctl.cmd_ready),
    .cmd_op       (ctl.cmd.op),
    .abort        (ctl.abort),
    .done         (ctl.done),
    .err          (ctl.err),
    .err_write    (ctl.err_write),
    .desc_valid   (ctl.desc_valid),
    .idle         (ctl.idle),
    .record_issued(ctl.record_issued),
    .spad_req     (spad.req),
    .spad_we      (spad.we),
    .awid         (m_axi_awid),
    .awaddr       (m_axi_awaddr),
    .awlen        (m_axi_awlen),
    .awsize       (m_axi_awsize),
    .awburst      (m_axi_awburst),
    .awlock       (m_axi_awlock),
    .awcache      (m_axi_awcache),
    .awprot       (m_axi_awprot),
    .awvalid      (m_axi_awvalid),
    .awready      (m_axi_awready),
    .wdata        (m_axi_wdata),
    .wstrb        (m_axi_wstrb),
    .wlast        (m_axi_wlast),
    .wvalid       (m_axi_wvalid),
    .wready       (m_axi_wready),
    .bvalid       (m_axi_bvalid),
    .bready       (m_axi_bready),
    .arid         (m_axi_arid),
    .araddr       (m_axi_araddr),
    .arlen        (m_axi_arlen),
    .arsize       (m_axi_arsize),
    .arburst      (m_axi_arburst),
    .arlock       (m_axi_arlock),
    .arcache      (m_axi_arcache),
    .arprot       (m_axi_arprot),
    .arvalid      (m_axi_arvalid),
    .arready      (m_axi_arready),
    .rvalid       (m_axi_rvalid),
    .rready       (m_axi_rready),
    .rlast        (m_axi_rlast)
);
