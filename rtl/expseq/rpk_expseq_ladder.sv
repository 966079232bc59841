// Exponent bit reader of the Montgomery ladder, most significant bit first.
module rpk_expseq_ladder
  import rpk_pkg::*;
  import rpk_expseq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic              start,
    input  logic              stop,
    input  logic              wipe,    // zero the word registers
    input  logic [SpadAw-1:0] base,    // word 0 of the exponent
    input  logic [ BitsW-1:0] nbits,
    input  logic [  LenW-1:0] nwords,
    output logic              busy,

    // exponent words from the scratchpad or the key vault
    output logic              read_req,
    output logic [SpadAw-1:0] read_addr,
    input  logic              read_gnt,
    input  logic              read_rvalid,
    input  logic [ WordW-1:0] read_data,

    // ladder steps
    output logic step_valid,
    output logic step_bit,
    input  logic step_take
);

  localparam int unsigned WordBitsW = BitIdxW + 1;

  // BIT STATE
  logic                   running_q;
  logic [      BitsW-1:0] remaining_q;
  logic [  WordBitsW-1:0] word_bits_q;  // bits left in the current word
  logic [    BitIdxW-1:0] top_q;  // (nbits - 1) mod 64
  logic                   first_q;  // the next word loaded is the top word

  // WORD BUFFER
  logic [      WordW-1:0] current_q;
  logic [      WordW-1:0] next_q;
  logic                   current_valid_q;
  logic                   next_valid_q;
  logic [       LenW-1:0] fetch_left_q;
  logic [     SpadAw-1:0] fetch_addr_q;
  logic [PortReadLat-1:0] pipe_q;

  logic                   fill;
  logic                   word_end;
  logic                   advance;
  logic [      WordW-1:0] top_word;
  logic [  WordBitsW-1:0] top_bits;

  // FETCH
  // Words are read from the top down, one read in flight. The top word is
  // shifted on load so that its bit (nbits - 1) mod 64 comes first.
  assign read_req = running_q && (fetch_left_q != '0) && (!current_valid_q || !next_valid_q) &&
      (pipe_q == '0);
  assign read_addr = fetch_addr_q;
  assign fill = pipe_q[PortReadLat-1] && read_rvalid;
  assign top_word = read_data << (~top_q);
  assign top_bits = WordBitsW'(top_q) + 1'b1;

  // BIT
  assign step_valid = running_q && current_valid_q;
  assign step_bit = current_q[WordW-1];
  assign advance = step_valid && step_take;
  assign word_end = (word_bits_q == WordBitsW'(1));
  assign busy = running_q || (pipe_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q       <= 1'b0;
      remaining_q     <= '0;
      word_bits_q     <= '0;
      top_q           <= '0;
      first_q         <= 1'b0;
      current_valid_q <= 1'b0;
      next_valid_q    <= 1'b0;
      fetch_left_q    <= '0;
      fetch_addr_q    <= '0;
      pipe_q          <= '0;
    end else if (stop) begin
      running_q       <= 1'b0;
      current_valid_q <= 1'b0;
      next_valid_q    <= 1'b0;
      pipe_q          <= '0;
    end else if (start) begin
      running_q       <= (nbits != '0);
      remaining_q     <= nbits;
      top_q           <= BitIdxW'(nbits - 1'b1);
      first_q         <= 1'b1;
      current_valid_q <= 1'b0;
      next_valid_q    <= 1'b0;
      fetch_left_q    <= nwords;
      fetch_addr_q    <= base + SpadAw'(nwords) - 1'b1;
      pipe_q          <= '0;
    end else begin
      pipe_q <= {pipe_q[PortReadLat-2:0], read_req && read_gnt};
      if (read_req && read_gnt) begin
        fetch_left_q <= fetch_left_q - 1'b1;
        fetch_addr_q <= fetch_addr_q - 1'b1;
      end

      if (advance) begin
        remaining_q <= remaining_q - 1'b1;
        if (remaining_q == BitsW'(1)) running_q <= 1'b0;
      end

      // A word may return in the cycle the current word runs out, so the
      // returning word can go straight into the current slot.
      if (advance && word_end) begin
        if (next_valid_q) begin
          current_valid_q <= 1'b1;
          next_valid_q    <= fill;
          word_bits_q     <= WordBitsW'(WordW);
        end else if (fill) begin
          current_valid_q <= 1'b1;
          word_bits_q     <= WordBitsW'(WordW);
        end else begin
          current_valid_q <= 1'b0;
        end
      end else begin
        if (advance) word_bits_q <= word_bits_q - 1'b1;
        if (fill && !current_valid_q) begin
          current_valid_q <= 1'b1;
          first_q         <= 1'b0;
          word_bits_q     <= first_q ? top_bits : WordBitsW'(WordW);
        end else if (fill) begin
          next_valid_q <= 1'b1;
        end
      end
    end
  end

  // WORD DATA
  // Zeroed with the unit clear, because the words are secret.
  always_ff @(posedge clk) begin
    if (wipe) begin
      current_q <= '0;
      next_q    <= '0;
    end else if (advance && word_end) begin
      current_q <= next_valid_q ? next_q : read_data;
      if (next_valid_q && fill) next_q <= read_data;
    end else begin
      if (advance) current_q <= current_q << 1;
      if (fill && !current_valid_q) current_q <= first_q ? top_word : read_data;
      else if (fill) next_q <= read_data;
    end
  end

endmodule
