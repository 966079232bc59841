// W and B channels of the DMA: beat order, zero-strobe drain and write completion.
module rpk_dma_write
  import rpk_pkg::*;
  import rpk_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic abort,
    input logic cmd_added,  // a STORE or RECORD was handed to the write side
    output logic [$clog2(WriteCmdDepth+1)-1:0] pending,

    // AW presented for the first time
    input  logic                    aw_issue,
    input  logic [             3:0] aw_issue_len,
    input  logic                    aw_issue_last,
    input  logic                    aw_open,        // AW generator busy or AWVALID high
    input  logic                    store_quiet,
    output logic [OutstandingW-1:0] aw_outstanding,

    input  logic             beat_valid,
    output logic             beat_ready,
    input  logic [AxiDw-1:0] beat_data,
    input  logic [AxiSw-1:0] beat_strb,

    output logic [AxiDw-1:0] w_data,
    output logic [AxiSw-1:0] w_strb,
    output logic             w_last,
    output logic             w_valid,
    input  logic             w_ready,

    input  logic [1:0] b_resp,
    input  logic       b_valid,
    output logic       b_ready,

    output logic       quiet,    // no AW, W or B open
    output logic       done,
    output logic       err,
    output logic [1:0] err_resp
);

  localparam int unsigned PendingW = $clog2(WriteCmdDepth + 1);

  // BURSTS OWING DATA
  // An entry is added when AWVALID first rises, so the W beats of a burst can
  // go out before its AW is accepted.
  logic [3:0] burst_head;
  logic burst_empty;
  logic burst_full;
  logic burst_pop;
  logic [OutstandingW-1:0] burst_count;

  rpk_dma_fifo #(
      .Width(4),
      .Depth(MaxOutstanding)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (aw_issue),
      .push_data(aw_issue_len),
      .pop      (burst_pop),
      .head     (burst_head),
      .empty    (burst_empty),
      .full     (burst_full),
      .count    (burst_count)
  );

  // RESPONSES OWED
  logic response_last;
  logic response_empty;
  logic response_full;
  logic b_fire;

  rpk_dma_fifo #(
      .Width(1),
      .Depth(MaxOutstanding)
  ) u_responses (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (aw_issue),
      .push_data(aw_issue_last),
      .pop      (b_fire),
      .head     (response_last),
      .empty    (response_empty),
      .full     (response_full),
      .count    (aw_outstanding)
  );

  // BEAT QUEUE
  logic [AxiDw+AxiSw-1:0] data_head;
  logic data_empty;
  logic data_full;
  logic data_pop;
  logic [1:0] data_count;

  rpk_dma_fifo #(
      .Width(AxiDw + AxiSw),
      .Depth(2)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .push     (beat_valid && beat_ready),
      .push_data({beat_strb, beat_data}),
      .pop      (data_pop),
      .head     (data_head),
      .empty    (data_empty),
      .full     (data_full),
      .count    (data_count)
  );

  assign beat_ready = !data_full && !abort;

  // W CHANNEL
  // After an abort every beat still owed is sent with WSTRB = 0. A beat
  // already presented keeps its data until it is accepted.
  logic w_valid_q;
  logic [AxiDw-1:0] w_data_q;
  logic [AxiSw-1:0] w_strb_q;
  logic w_last_q;
  logic [3:0] w_beat_q;
  logic w_load;
  logic w_final;

  assign w_final = (w_beat_q == burst_head);
  assign w_load = (!w_valid_q || w_ready) && !burst_empty && (abort || !data_empty);
  assign data_pop = w_load && !abort;
  assign burst_pop = w_load && w_final;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_beat_q  <= '0;
    end else begin
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_beat_q  <= w_final ? 4'd0 : w_beat_q + 4'd1;
      end else if (w_ready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_data_q <= abort ? '0 : data_head[AxiDw-1:0];
      w_strb_q <= abort ? '0 : data_head[AxiDw+:AxiSw];
      w_last_q <= w_final;
    end
  end

  assign w_valid = w_valid_q;
  assign w_data  = w_data_q;
  assign w_strb  = w_strb_q;
  assign w_last  = w_last_q;

  // B CHANNEL
  assign b_ready = 1'b1;
  assign b_fire  = b_valid && b_ready;

  logic err_q;
  logic [1:0] err_resp_q;
  logic b_error;
  logic [PendingW-1:0] pending_q;
  logic finish_cmd;
  logic flush_cmd;

  assign b_error = b_fire && b_resp[1];
  assign quiet = response_empty && burst_empty && !w_valid_q && !aw_open;
  assign finish_cmd = b_fire && response_last;
  assign flush_cmd = abort && quiet && store_quiet && (pending_q != '0) && !finish_cmd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_q      <= 1'b0;
      err_resp_q <= RespOkay;
    end else if (finish_cmd || flush_cmd) begin
      err_q      <= 1'b0;
      err_resp_q <= RespOkay;
    end else if (b_error && !err_q) begin
      err_q      <= 1'b1;
      err_resp_q <= b_resp;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PendingW'(cmd_added) - PendingW'(finish_cmd || flush_cmd);
    end
  end

  assign pending = pending_q;

  // DONE
  logic done_q;
  logic done_err_q;
  logic [1:0] done_resp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q      <= 1'b0;
      done_err_q  <= 1'b0;
      done_resp_q <= RespOkay;
    end else begin
      done_q      <= finish_cmd || flush_cmd;
      done_err_q  <= err_q || b_error;
      done_resp_q <= err_q ? err_resp_q : b_resp;
    end
  end

  assign done     = done_q;
  assign err      = done_q && done_err_q;
  assign err_resp = (done_q && done_err_q) ? done_resp_q : RespOkay;

  // The outstanding-AW limit already keeps both burst queues from filling.
  logic unused;
  assign unused = ^{burst_full, burst_count, response_full, data_count};

endmodule
