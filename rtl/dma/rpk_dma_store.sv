// Scratchpad reader and big-endian store aligner of the DMA.
module rpk_dma_store
  import rpk_pkg::*;
  import rpk_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic abort,

    input  logic       cmd_valid,
    input  store_cmd_t cmd,
    output logic       cmd_pop,

    output logic              spad_req,
    output logic [HalfAw-1:0] spad_addr,
    input  logic              spad_gnt,
    input  logic              spad_rvalid,
    input  logic [ WordW-1:0] spad_rdata,

    output logic             beat_valid,
    input  logic             beat_ready,
    output logic [AxiDw-1:0] beat_data,
    output logic [AxiSw-1:0] beat_strb,

    output logic quiet  // no scratchpad read in flight and no command in hand
);

  localparam int unsigned WordDepth = 4;
  localparam int unsigned CreditW = $clog2(WordDepth + 1);
  localparam int unsigned ChunkBytes = WordW / 8;

  typedef enum logic [1:0] {
    StIdle,
    StData,
    StDrain
  } store_state_e;

  store_state_e state_q;

  // COMMAND GEOMETRY
  logic [LenW-1:0] data_words;
  logic [3:0] top_count;
  logic [4:0] top_end;
  logic [1:0] lead;  // chunk index of the first word's low part, plus one
  logic [2:0] word_shift;
  logic [OpLenW:0] last_byte;
  logic [ChunkW-1:0] first_chunk;
  logic [ChunkW-1:0] last_chunk;
  logic [ChunkW-1:0] end_chunk;

  assign data_words = LenW'((cmd.len + OpLenW'(7)) >> 3);
  assign top_count = top_bytes(cmd.len);
  assign top_end = {1'b0, cmd.offset} + {1'b0, top_count};
  assign lead = top_end[4:3];
  assign word_shift = top_end[2:0];
  assign last_byte = {7'd0, cmd.offset} + {1'b0, cmd.len} - (OpLenW + 1)'(1);
  assign first_chunk = ChunkW'(cmd.offset[3]);
  assign last_chunk = ChunkW'(last_byte >> 3);
  assign end_chunk = last_chunk | ChunkW'(1);

  // SCRATCHPAD READS
  logic [LenW-1:0] read_index_q;
  logic [CreditW-1:0] in_flight_q;
  logic [CreditW-1:0] word_count;
  logic read_room;
  logic [WordW-1:0] word_head;
  logic word_empty;
  logic word_full;
  logic word_pop;

  assign read_room = (in_flight_q + word_count) < CreditW'(WordDepth);
  assign spad_req  = (state_q == StData) && !abort && (read_index_q < data_words) && read_room;
  assign spad_addr = cmd.base + HalfAw'(LenW'(data_words - read_index_q - LenW'(1)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + CreditW'(spad_req && spad_gnt) - CreditW'(spad_rvalid);
    end
  end

  rpk_dma_fifo #(
      .Width(WordW),
      .Depth(WordDepth)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .push     (spad_rvalid),
      .push_data(spad_rdata),
      .pop      (word_pop),
      .head     (word_head),
      .empty    (word_empty),
      .full     (word_full),
      .count    (word_count)
  );

  // CHUNK STEP
  logic [LenW-1:0] used_q;
  logic [ChunkW-1:0] chunk_q;
  logic [WordW-1:0] carry_q;
  logic [WordW-1:0] low_data_q;
  logic [ChunkBytes-1:0] low_strb_q;

  logic prime;
  logic pad;
  logic word_step;
  logic need_word;
  logic emits;
  logic step;
  logic [2*WordW-1:0] placed;
  logic [WordW-1:0] chunk_data;
  logic [ChunkBytes-1:0] chunk_strb;

  // A word whose low part falls in front of the first beat only primes the
  // carry, and a first beat that starts past its low chunk gets a blank one.
  assign prime = (lead == 2'd0) && (used_q == '0);
  assign pad = (lead == 2'd2) && (chunk_q == '0);
  assign word_step = !pad && (used_q < data_words);
  assign need_word = prime || word_step;
  assign emits = !prime;
  assign step = (state_q == StData) && !abort && (!need_word || !word_empty)
              && (!emits || !chunk_q[0] || beat_ready);
  assign word_pop = step && need_word;
  assign placed = {{WordW{1'b0}}, byte_swap(word_head)} << (8 * word_shift);

  always_comb begin
    if (pad) chunk_data = '0;
    else if (word_step) chunk_data = carry_q | placed[WordW-1:0];
    else chunk_data = carry_q;
  end

  always_comb begin
    for (int n = 0; n < ChunkBytes; n++) begin
      chunk_strb[n] = ((chunk_q > first_chunk) || (chunk_q == first_chunk && 3'(n) >= cmd.offset[2:0]))
                   && ((chunk_q < last_chunk) || (chunk_q == last_chunk && 3'(n) <= last_byte[2:0]));
    end
  end

  // RECORD
  logic record_step;
  assign record_step = (state_q == StIdle) && !abort && cmd_valid && cmd.record && beat_ready;

  // BEAT OUT
  assign beat_valid  = record_step || (step && emits && chunk_q[0]);

  always_comb begin
    if (state_q != StData) begin
      beat_data = cmd.record_data;
      beat_strb = '1;
    end else begin
      for (int n = 0; n < ChunkBytes; n++) begin
        beat_data[8*n+:8] = low_strb_q[n] ? low_data_q[8*n+:8] : 8'h00;
        beat_data[WordW+8*n+:8] = chunk_strb[n] ? chunk_data[8*n+:8] : 8'h00;
      end
      beat_strb = {chunk_strb, low_strb_q};
    end
  end

  // STATE
  logic data_end;
  assign data_end = step && emits && (chunk_q == end_chunk);
  assign cmd_pop = record_step || data_end || ((state_q == StDrain) && cmd_valid && in_flight_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= StIdle;
    end else if (abort) begin
      state_q <= StDrain;
    end else begin
      unique case (state_q)
        StIdle:  if (cmd_valid && !cmd.record) state_q <= StData;
        StData:  if (data_end) state_q <= StIdle;
        StDrain: state_q <= StIdle;
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_index_q <= '0;
      used_q       <= '0;
      chunk_q      <= '0;
    end else if (state_q != StData) begin
      read_index_q <= '0;
      used_q       <= '0;
      chunk_q      <= '0;
    end else begin
      if (spad_req && spad_gnt) read_index_q <= read_index_q + LenW'(1);
      if (word_pop) used_q <= used_q + LenW'(1);
      if (step && emits) chunk_q <= chunk_q + ChunkW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q != StData) begin
      carry_q <= '0;
    end else if (step) begin
      if (need_word) carry_q <= placed[2*WordW-1:WordW];
      else carry_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (step && emits && !chunk_q[0]) begin
      low_data_q <= chunk_data;
      low_strb_q <= chunk_strb;
    end
  end

  assign quiet = (in_flight_q == '0) && !cmd_valid && (state_q != StData);

  // The read credit already keeps the word queue from filling.
  logic unused;
  assign unused = word_full;

endmodule
