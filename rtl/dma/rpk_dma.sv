// 128-bit AXI4 manager for descriptors, operands and completion records.
module rpk_dma
  import rpk_pkg::*;
  import rpk_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    rpk_dma_if.dma ctl,
    rpk_spad_if.requester spad,

    // write address
    output logic [AxiIdW-1:0] m_axi_awid,
    output logic [ AxiAw-1:0] m_axi_awaddr,
    output logic [       7:0] m_axi_awlen,
    output logic [       2:0] m_axi_awsize,
    output logic [       1:0] m_axi_awburst,
    output logic              m_axi_awlock,
    output logic [       3:0] m_axi_awcache,
    output logic [       2:0] m_axi_awprot,
    output logic              m_axi_awvalid,
    input  logic              m_axi_awready,

    // write data
    output logic [AxiDw-1:0] m_axi_wdata,
    output logic [AxiSw-1:0] m_axi_wstrb,
    output logic             m_axi_wlast,
    output logic             m_axi_wvalid,
    input  logic             m_axi_wready,

    // write response
    input  logic [AxiIdW-1:0] m_axi_bid,
    input  logic [       1:0] m_axi_bresp,
    input  logic              m_axi_bvalid,
    output logic              m_axi_bready,

    // read address
    output logic [AxiIdW-1:0] m_axi_arid,
    output logic [ AxiAw-1:0] m_axi_araddr,
    output logic [       7:0] m_axi_arlen,
    output logic [       2:0] m_axi_arsize,
    output logic [       1:0] m_axi_arburst,
    output logic              m_axi_arlock,
    output logic [       3:0] m_axi_arcache,
    output logic [       2:0] m_axi_arprot,
    output logic              m_axi_arvalid,
    input  logic              m_axi_arready,

    // read data
    input  logic [AxiIdW-1:0] m_axi_rid,
    input  logic [ AxiDw-1:0] m_axi_rdata,
    input  logic [       1:0] m_axi_rresp,
    input  logic              m_axi_rlast,
    input  logic              m_axi_rvalid,
    output logic              m_axi_rready
);

  localparam logic [2:0] SizeBeat = 3'b100;  // 16 bytes
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0010;
  localparam int unsigned ReadCountW = $clog2(ReadCmdDepth + 1);
  localparam int unsigned WriteCountW = $clog2(WriteCmdDepth + 1);

  logic abort;
  assign abort = ctl.abort;

  // COMMAND REGISTER
  logic pend_valid_q;
  dma_cmd_t pend_q;
  logic accept;
  logic dispatch;

  assign ctl.cmd_ready = !abort && (!pend_valid_q || dispatch);
  assign accept = ctl.cmd_valid && ctl.cmd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
    end else if (accept) begin
      pend_valid_q <= 1'b1;
    end else if (dispatch) begin
      pend_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) pend_q <= ctl.cmd;
  end

  // DISPATCH
  // Reads and writes never overlap. A command of the other kind waits until
  // every earlier command is done, which keeps done pulses in command order
  // and keeps a STORE from reading words that a LOAD has not yet written.
  logic pend_read;
  logic [ReadCountW-1:0] read_pending;
  logic [WriteCountW-1:0] write_pending;
  logic read_full;
  logic [OpLenW:0] pend_last_byte;
  logic [BeatsW-1:0] pend_beats;
  logic dispatch_read;
  logic dispatch_write;

  assign pend_read = (pend_q.op == DMA_FETCH) || (pend_q.op == DMA_LOAD);
  assign dispatch = pend_valid_q && (pend_read
      ? (write_pending == '0 && !read_full)
      : (read_pending == '0 && write_pending < WriteCountW'(WriteCmdDepth)));
  assign dispatch_read = dispatch && pend_read;
  assign dispatch_write = dispatch && !pend_read;

  assign pend_last_byte = {7'd0, pend_q.addr[3:0]} + (OpLenW + 1)'(pend_q.len[OpLenW-1:0])
                        - (OpLenW + 1)'(1);

  always_comb begin
    unique case (pend_q.op)
      DMA_FETCH:  pend_beats = BeatsW'(DescBeats);
      DMA_RECORD: pend_beats = BeatsW'(1);
      default:    pend_beats = BeatsW'(pend_last_byte >> 4) + BeatsW'(1);
    endcase
  end

  burst_cmd_t burst_cmd;
  load_cmd_t  load_cmd;
  store_cmd_t store_cmd;

  assign burst_cmd.line        = pend_q.addr[AxiAw-1:4];
  assign burst_cmd.beats       = pend_beats;
  assign burst_cmd.nonsecure   = pend_q.nonsecure;
  assign burst_cmd.record      = (pend_q.op == DMA_RECORD);

  assign load_cmd.fetch        = (pend_q.op == DMA_FETCH);
  assign load_cmd.offset       = pend_q.addr[3:0];
  assign load_cmd.len          = pend_q.len[OpLenW-1:0];
  assign load_cmd.base         = pend_q.base;
  assign load_cmd.words        = pend_q.words;

  assign store_cmd.record      = (pend_q.op == DMA_RECORD);
  assign store_cmd.offset      = pend_q.addr[3:0];
  assign store_cmd.len         = pend_q.len[OpLenW-1:0];
  assign store_cmd.base        = pend_q.base;
  assign store_cmd.record_data = pend_q.record;

  // READ QUEUES
  logic load_has_data;
  burst_cmd_t ar_head;
  logic ar_cmd_empty;
  logic ar_cmd_full;
  logic [ReadCountW-1:0] ar_cmd_count;
  logic ar_cmd_pop;
  load_cmd_t load_head;
  logic load_empty;
  logic load_pop;

  assign load_has_data = (pend_q.op == DMA_FETCH) || (pend_q.len[OpLenW-1:0] != '0);

  rpk_dma_fifo #(
      .Width($bits(burst_cmd_t)),
      .Depth(ReadCmdDepth)
  ) u_ar_cmds (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (dispatch_read && load_has_data),
      .push_data(burst_cmd),
      .pop      (ar_cmd_pop),
      .head     (ar_head),
      .empty    (ar_cmd_empty),
      .full     (ar_cmd_full),
      .count    (ar_cmd_count)
  );

  rpk_dma_fifo #(
      .Width($bits(load_cmd_t)),
      .Depth(ReadCmdDepth)
  ) u_load_cmds (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (dispatch_read),
      .push_data(load_cmd),
      .pop      (load_pop),
      .head     (load_head),
      .empty    (load_empty),
      .full     (read_full),
      .count    (read_pending)
  );

  // WRITE QUEUES
  burst_cmd_t aw_head;
  logic aw_cmd_empty;
  logic aw_cmd_full;
  logic [WriteCountW-1:0] aw_cmd_count;
  logic aw_cmd_pop;
  store_cmd_t store_head;
  logic store_empty;
  logic store_full;
  logic [WriteCountW-1:0] store_count;
  logic store_pop;

  rpk_dma_fifo #(
      .Width($bits(burst_cmd_t)),
      .Depth(WriteCmdDepth)
  ) u_aw_cmds (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (dispatch_write),
      .push_data(burst_cmd),
      .pop      (aw_cmd_pop),
      .head     (aw_head),
      .empty    (aw_cmd_empty),
      .full     (aw_cmd_full),
      .count    (aw_cmd_count)
  );

  rpk_dma_fifo #(
      .Width($bits(store_cmd_t)),
      .Depth(WriteCmdDepth)
  ) u_store_cmds (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (dispatch_write),
      .push_data(store_cmd),
      .pop      (store_pop),
      .head     (store_head),
      .empty    (store_empty),
      .full     (store_full),
      .count    (store_count)
  );

  // READ ADDRESS
  logic [OutstandingW-1:0] ar_outstanding_q;
  logic ar_issue;
  logic ar_busy;
  logic ar_nonsecure;
  logic r_last_fire;
  logic ar_cmd_ready;
  logic ar_valid;
  logic ar_record;
  logic [3:0] ar_issue_len;
  logic ar_issue_last;

  rpk_dma_burst u_ar (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (abort),
      .allow       (ar_outstanding_q < OutstandingW'(MaxOutstanding)),
      .cmd_valid   (!ar_cmd_empty),
      .cmd_ready   (ar_cmd_ready),
      .cmd         (ar_head),
      .ax_valid    (ar_valid),
      .ax_ready    (m_axi_arready),
      .ax_addr     (m_axi_araddr),
      .ax_len      (m_axi_arlen),
      .ax_nonsecure(ar_nonsecure),
      .ax_record   (ar_record),
      .issue       (ar_issue),
      .issue_len   (ar_issue_len),
      .issue_last  (ar_issue_last),
      .busy        (ar_busy)
  );

  assign ar_cmd_pop  = ar_cmd_ready && !ar_cmd_empty;
  assign r_last_fire = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  // An AR counts as outstanding from its first ARVALID cycle until its last beat.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_outstanding_q <= '0;
    end else begin
      ar_outstanding_q <= ar_outstanding_q + OutstandingW'(ar_issue) - OutstandingW'(r_last_fire);
    end
  end

  assign m_axi_arid    = '0;
  assign m_axi_arsize  = SizeBeat;
  assign m_axi_arburst = BurstIncr;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = CacheModifiable;
  assign m_axi_arprot  = {1'b0, ar_nonsecure, 1'b0};

  // READ DATA AND LOAD ALIGNER
  logic load_spad_req;
  logic [HalfAw-1:0] load_spad_addr;
  logic [WordW-1:0] load_spad_wdata;
  logic load_done;
  logic load_err;
  logic [1:0] load_err_resp;
  logic reads_open;
  logic load_r_ready;

  assign reads_open = m_axi_arvalid || (ar_outstanding_q != '0);

  rpk_dma_load u_load (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .reads_open(reads_open),
      .cmd_valid (!load_empty),
      .cmd       (load_head),
      .cmd_pop   (load_pop),
      .r_data    (m_axi_rdata),
      .r_resp    (m_axi_rresp),
      .r_valid   (m_axi_rvalid),
      .r_ready   (load_r_ready),
      .spad_req  (load_spad_req),
      .spad_addr (load_spad_addr),
      .spad_wdata(load_spad_wdata),
      .spad_gnt  (spad.gnt && load_spad_req),
      .desc_valid(ctl.desc_valid),
      .desc_data (ctl.desc_data),
      .done      (load_done),
      .err       (load_err),
      .err_resp  (load_err_resp)
  );

  // WRITE ADDRESS
  logic aw_issue;
  logic [3:0] aw_issue_len;
  logic aw_issue_last;
  logic aw_busy;
  logic aw_nonsecure;
  logic aw_record;
  logic aw_cmd_ready;
  logic aw_valid;
  logic w_valid;
  logic [OutstandingW-1:0] aw_outstanding;

  rpk_dma_burst u_aw (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (abort),
      .allow       (aw_outstanding < OutstandingW'(MaxOutstanding)),
      .cmd_valid   (!aw_cmd_empty),
      .cmd_ready   (aw_cmd_ready),
      .cmd         (aw_head),
      .ax_valid    (aw_valid),
      .ax_ready    (m_axi_awready),
      .ax_addr     (m_axi_awaddr),
      .ax_len      (m_axi_awlen),
      .ax_nonsecure(aw_nonsecure),
      .ax_record   (aw_record),
      .issue       (aw_issue),
      .issue_len   (aw_issue_len),
      .issue_last  (aw_issue_last),
      .busy        (aw_busy)
  );

  assign aw_cmd_pop = aw_cmd_ready && !aw_cmd_empty;

  assign m_axi_awid    = '0;
  assign m_axi_awsize  = SizeBeat;
  assign m_axi_awburst = BurstIncr;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = CacheModifiable;
  assign m_axi_awprot  = {1'b0, aw_nonsecure, 1'b0};

  // STORE ALIGNER
  logic store_spad_req;
  logic [HalfAw-1:0] store_spad_addr;
  logic beat_valid;
  logic beat_ready;
  logic [AxiDw-1:0] beat_data;
  logic [AxiSw-1:0] beat_strb;
  logic store_quiet;

  rpk_dma_store u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .abort      (abort),
      .cmd_valid  (!store_empty),
      .cmd        (store_head),
      .cmd_pop    (store_pop),
      .spad_req   (store_spad_req),
      .spad_addr  (store_spad_addr),
      .spad_gnt   (spad.gnt && !load_spad_req),
      .spad_rvalid(spad.rvalid),
      .spad_rdata (spad.rdata),
      .beat_valid (beat_valid),
      .beat_ready (beat_ready),
      .beat_data  (beat_data),
      .beat_strb  (beat_strb),
      .quiet      (store_quiet)
  );

  // WRITE DATA AND RESPONSES
  logic write_quiet;
  logic write_done;
  logic write_err;
  logic [1:0] write_err_resp;
  logic write_b_ready;

  rpk_dma_write u_write (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (abort),
      .cmd_added     (dispatch_write),
      .pending       (write_pending),
      .aw_issue      (aw_issue),
      .aw_issue_len  (aw_issue_len),
      .aw_issue_last (aw_issue_last),
      .aw_open       (aw_busy || !aw_cmd_empty),
      .store_quiet   (store_quiet),
      .aw_outstanding(aw_outstanding),
      .beat_valid    (beat_valid),
      .beat_ready    (beat_ready),
      .beat_data     (beat_data),
      .beat_strb     (beat_strb),
      .w_data        (m_axi_wdata),
      .w_strb        (m_axi_wstrb),
      .w_last        (m_axi_wlast),
      .w_valid       (w_valid),
      .w_ready       (m_axi_wready),
      .b_resp        (m_axi_bresp),
      .b_valid       (m_axi_bvalid),
      .b_ready       (write_b_ready),
      .quiet         (write_quiet),
      .done          (write_done),
      .err           (write_err),
      .err_resp      (write_err_resp)
  );

  // SCRATCHPAD PORT
  // Loads and stores never run together, so the port needs no arbiter.
  assign spad.req      = load_spad_req || store_spad_req;
  assign spad.we       = load_spad_req;
  assign spad.addr     = load_spad_req ? load_spad_addr : store_spad_addr;
  assign spad.wdata    = load_spad_wdata;

  // VALID GATING
  // The reset is synchronous, so a valid flop still reads high in the first
  // cycle of reset. Masking with rst_n keeps every valid low for the whole
  // reset, and the two ready outputs take no beat while the DMA is in reset.
  assign m_axi_arvalid = ar_valid && rst_n;
  assign m_axi_awvalid = aw_valid && rst_n;
  assign m_axi_wvalid  = w_valid && rst_n;
  assign m_axi_rready  = load_r_ready && rst_n;
  assign m_axi_bready  = write_b_ready && rst_n;

  // COMPLETION
  assign ctl.done      = load_done || write_done;
  assign ctl.err       = load_err || write_err;
  assign ctl.err_write = write_err;
  assign ctl.err_resp  = load_err_resp | write_err_resp;

  // COMMIT POINT
  logic record_seen_q;
  logic record_presented;

  assign record_presented = m_axi_awvalid && aw_record;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_seen_q <= 1'b0;
    end else if (accept) begin
      record_seen_q <= 1'b0;
    end else if (record_presented) begin
      record_seen_q <= 1'b1;
    end
  end

  assign ctl.record_issued = record_seen_q || record_presented;

  // IDLE
  assign ctl.idle = !pend_valid_q && (read_pending == '0) && (write_pending == '0)
                  && !reads_open && !ar_busy && ar_cmd_empty && write_quiet && store_quiet
                  && !load_spad_req;

  // UNUSED
  // Responses carry one ID, and the queue depths already bound the counts.
  logic unused;
  assign unused = ^{m_axi_bid, m_axi_rid, ar_cmd_full, ar_cmd_count, aw_cmd_full, aw_cmd_count,
                    store_full, store_count, ar_record, ar_issue_len, ar_issue_last};

endmodule
