// Read-data side of the DMA: descriptor capture and the big-endian load aligner.
module rpk_dma_load
  import rpk_pkg::*;
  import rpk_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic abort,
    input logic reads_open, // an AR is presented or R beats are still owed

    input  logic      cmd_valid,
    input  load_cmd_t cmd,
    output logic      cmd_pop,

    input  logic [AxiDw-1:0] r_data,
    input  logic [      1:0] r_resp,
    input  logic             r_valid,
    output logic             r_ready,

    output logic              spad_req,
    output logic [HalfAw-1:0] spad_addr,
    output logic [ WordW-1:0] spad_wdata,
    input  logic              spad_gnt,

    output logic             desc_valid,
    output logic [DescW-1:0] desc_data,

    output logic       done,
    output logic       err,
    output logic [1:0] err_resp
);

  typedef enum logic [2:0] {
    LdIdle,
    LdFetch,
    LdZero,
    LdData,
    LdFinish,
    LdDrain
  } load_state_e;

  load_state_e state_q;
  load_state_e state_d;

  // BEAT QUEUE
  logic [AxiDw+1:0] beat_head;
  logic beat_empty;
  logic beat_full;
  logic beat_pop;
  logic [1:0] beat_count;
  logic [AxiDw-1:0] beat_data;
  logic [1:0] beat_resp;
  logic beat_error;

  rpk_dma_fifo #(
      .Width(AxiDw + 2),
      .Depth(2)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (r_valid && r_ready),
      .push_data({r_resp, r_data}),
      .pop      (beat_pop),
      .head     (beat_head),
      .empty    (beat_empty),
      .full     (beat_full),
      .count    (beat_count)
  );

  assign r_ready = !beat_full;
  assign beat_data = beat_head[AxiDw-1:0];
  assign beat_resp = beat_head[AxiDw+:2];
  assign beat_error = beat_resp[1];

  // COMMAND GEOMETRY
  logic [LenW-1:0] data_words;  // words carrying operand bytes
  logic [3:0] top_count;
  logic [4:0] top_end;
  logic [1:0] first_emit;  // chunks read before the first complete word
  logic [3:0] shift;  // bytes of the older chunk dropped from a word, 1..8
  logic [OpLenW:0] last_byte;
  logic [BeatsW-1:0] total_beats;

  assign data_words = LenW'((cmd.len + OpLenW'(7)) >> 3);
  assign top_count = top_bytes(cmd.len);
  assign top_end = {1'b0, cmd.offset} + {1'b0, top_count};
  assign first_emit = 2'((top_end - 5'd1) >> 3);
  assign shift = (top_end[2:0] == 3'd0) ? 4'd8 : {1'b0, top_end[2:0]};
  assign last_byte = {7'd0, cmd.offset} + {1'b0, cmd.len} - (OpLenW + 1)'(1);
  assign total_beats = cmd.fetch ? BeatsW'(DescBeats) : BeatsW'(last_byte >> 4) + BeatsW'(1);

  // COUNTERS
  logic [BeatsW-1:0] beat_index_q;
  logic half_q;
  logic [LenW-1:0] emitted_q;
  logic [LenW-1:0] zero_index_q;
  logic [WordW-1:0] previous_q;
  logic err_q;
  logic [1:0] err_resp_q;

  // OUTPUT WORD
  logic out_valid_q;
  logic [HalfAw-1:0] out_addr_q;
  logic [WordW-1:0] out_data_q;
  logic out_free;

  assign out_free = !out_valid_q || spad_gnt;

  // CHUNK ALIGNER
  logic [WordW-1:0] chunk_raw;
  logic [WordW-1:0] chunk;
  logic [WordW-1:0] window;
  logic [WordW-1:0] aligned_word;
  logic [ChunkW-1:0] chunk_index;
  logic chunk_emits;

  assign chunk_raw   = half_q ? beat_data[AxiDw-1:WordW] : beat_data[WordW-1:0];
  assign chunk_index = {beat_index_q, half_q};

  // Bytes in front of the operand are cleared in the first beat, because the
  // top word picks them up as its leading zeros.
  always_comb begin
    for (int n = 0; n < WordW / 8; n++) begin
      chunk[8*n+:8] = chunk_raw[8*n+:8];
      if (beat_index_q == '0 && {half_q, 3'(n)} < cmd.offset) chunk[8*n+:8] = 8'h00;
    end
  end

  assign window = WordW'({chunk, previous_q} >> (8 * shift));
  assign aligned_word = byte_swap(window);
  assign chunk_emits = (chunk_index >= ChunkW'(first_emit)) && (emitted_q < data_words);

  // STEP CONTROL
  logic fetch_step;
  logic data_step;
  logic zero_step;
  logic last_beat;
  logic drained;
  logic finish_cmd;
  logic step_error;

  assign last_beat = (beat_index_q == total_beats - BeatsW'(1));
  assign fetch_step = (state_q == LdFetch) && !beat_empty;
  assign data_step = (state_q == LdData) && !beat_empty && (!chunk_emits || out_free);
  assign zero_step = (state_q == LdZero) && out_free;
  assign drained = !reads_open && beat_empty && !out_valid_q;

  always_comb begin
    beat_pop   = 1'b0;
    step_error = 1'b0;
    finish_cmd = 1'b0;
    state_d    = state_q;
    unique case (state_q)
      LdIdle: begin
        if (abort) begin
          state_d = LdDrain;
        end else if (cmd_valid) begin
          if (cmd.fetch) state_d = LdFetch;
          else if (cmd.words > data_words) state_d = LdZero;
          else if (data_words != '0) state_d = LdData;
          else state_d = LdFinish;
        end
      end
      LdFetch: begin
        beat_pop   = fetch_step;
        step_error = fetch_step && beat_error;
        if (fetch_step && last_beat) begin
          finish_cmd = 1'b1;
          state_d    = LdIdle;
        end
      end
      LdZero: begin
        if (zero_step && zero_index_q == data_words) begin
          state_d = (data_words != '0) ? LdData : LdFinish;
        end
      end
      LdData: begin
        beat_pop   = data_step && half_q;
        step_error = beat_pop && beat_error;
        if (beat_pop && last_beat) state_d = LdFinish;
      end
      LdFinish: begin
        if (!out_valid_q) begin
          finish_cmd = 1'b1;
          state_d    = LdIdle;
        end
      end
      LdDrain: begin
        beat_pop   = !beat_empty;
        step_error = !beat_empty && beat_error;
        if (!abort) state_d = LdIdle;
      end
      default: state_d = LdIdle;
    endcase

    // Any abort stops the aligner. Beats still owed are dropped in LdDrain.
    if (abort && state_q != LdDrain) begin
      beat_pop   = 1'b0;
      step_error = 1'b0;
      finish_cmd = 1'b0;
      state_d    = LdDrain;
    end
  end

  // Commands left at an abort end one per cycle once nothing is owed.
  logic flush_cmd;
  assign flush_cmd = (state_q == LdDrain) && drained && cmd_valid;
  assign cmd_pop   = finish_cmd || flush_cmd;

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= LdIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index_q <= '0;
      half_q       <= 1'b0;
      emitted_q    <= '0;
      zero_index_q <= '0;
    end else if (state_q == LdIdle) begin
      beat_index_q <= '0;
      half_q       <= 1'b0;
      emitted_q    <= '0;
      zero_index_q <= cmd.words - LenW'(1);
    end else begin
      if (fetch_step || (data_step && half_q)) beat_index_q <= beat_index_q + BeatsW'(1);
      if (data_step) half_q <= !half_q;
      if (data_step && chunk_emits) emitted_q <= emitted_q + LenW'(1);
      if (zero_step) zero_index_q <= zero_index_q - LenW'(1);
    end
  end

  // ALIGNER HISTORY
  always_ff @(posedge clk) begin
    if (state_q == LdIdle) begin
      previous_q <= '0;
    end else if (data_step) begin
      previous_q <= chunk;
    end
  end

  // ERRORS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_q      <= 1'b0;
      err_resp_q <= RespOkay;
    end else if (cmd_pop) begin
      err_q      <= 1'b0;
      err_resp_q <= RespOkay;
    end else if (step_error && !err_q) begin
      err_q      <= 1'b1;
      err_resp_q <= beat_resp;
    end
  end

  // SCRATCHPAD WRITE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (zero_step || (data_step && chunk_emits)) begin
      out_valid_q <= 1'b1;
    end else if (spad_gnt) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (zero_step) begin
      out_addr_q <= cmd.base + HalfAw'(zero_index_q);
      out_data_q <= '0;
    end else if (data_step && chunk_emits) begin
      out_addr_q <= cmd.base + HalfAw'(LenW'(data_words - emitted_q - LenW'(1)));
      out_data_q <= aligned_word;
    end
  end

  assign spad_req   = out_valid_q;
  assign spad_addr  = out_addr_q;
  assign spad_wdata = out_data_q;

  // DESCRIPTOR
  logic desc_valid_q;
  logic [DescW-1:0] desc_q;

  always_ff @(posedge clk) begin
    if (fetch_step) desc_q[AxiDw*beat_index_q[1:0]+:AxiDw] <= beat_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_valid_q <= 1'b0;
    end else begin
      desc_valid_q <= fetch_step && last_beat && !abort;
    end
  end

  assign desc_valid = desc_valid_q;
  assign desc_data  = desc_q;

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
      done_q      <= cmd_pop;
      done_err_q  <= err_q || step_error;
      done_resp_q <= err_q ? err_resp_q : beat_resp;
    end
  end

  assign done     = done_q;
  assign err      = done_q && done_err_q;
  assign err_resp = (done_q && done_err_q) ? done_resp_q : RespOkay;

  logic unused;
  assign unused = ^beat_count;

endmodule
