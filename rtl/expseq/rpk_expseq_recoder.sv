// On-the-fly signed-digit recoder of the exponent, least significant digit first.
module rpk_expseq_recoder
  import rpk_pkg::*;
  import rpk_expseq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic              start,
    input  logic              binary,    // plain binary digits, no carry
    input  logic              constant,  // binary, with a product on every digit
    input  logic              stop,
    input  logic              wipe,      // zero the word registers
    input  logic [SpadAw-1:0] base,      // word 0 of the exponent
    input  logic [ BitsW-1:0] ebits,
    input  logic [  LenW-1:0] ewords,
    output logic              busy,

    // exponent words from the scratchpad
    output logic              read_req,
    output logic [SpadAw-1:0] read_addr,
    input  logic              read_gnt,
    input  logic              read_rvalid,
    input  logic [ WordW-1:0] read_data,

    // digit steps
    output logic step_valid,
    output logic square,  // mont0 squares S
    output logic multiply,  // mont1 multiplies an accumulator by S
    output logic negative,  // the accumulator is D
    input logic step_take,
    output logic negative_seen
);

  // DIGIT STATE
  logic                   running_q;
  logic                   binary_q;
  logic                   constant_q;
  logic [     SpadAw-1:0] base_q;
  logic [      BitsW-1:0] remaining_q;  // exponent bits not yet consumed
  logic                   carry_q;
  logic [    BitIdxW-1:0] bit_q;

  // WORD BUFFER
  logic [      WordW-1:0] current_q;
  logic [      WordW-1:0] next_q;
  logic                   current_valid_q;
  logic                   next_valid_q;
  logic [       LenW-1:0] fetch_index_q;
  logic [PortReadLat-1:0] pipe_q;

  logic                   slot_free;
  logic                   fetch_needed;
  logic                   zero_fill;
  logic                   fill;
  logic [      WordW-1:0] fill_data;

  logic                   bit_low;
  logic                   bit_high;
  logic                   carry_next;
  logic                   last;
  logic                   available;
  logic                   skip;
  logic                   advance;
  logic                   word_end;

  // FETCH
  // Words past ewords are zero and are filled without a read. One read is
  // in flight at a time, which is ample because every word feeds 64 steps.
  assign slot_free = running_q && (!current_valid_q || !next_valid_q) && (pipe_q == '0);
  assign fetch_needed = fetch_index_q < ewords;
  assign read_req = slot_free && fetch_needed;
  assign read_addr = base_q + SpadAw'(fetch_index_q);
  assign zero_fill = slot_free && !fetch_needed;
  assign fill = (pipe_q[PortReadLat-1] && read_rvalid) || zero_fill;
  assign fill_data = zero_fill ? '0 : read_data;

  // DIGIT
  assign word_end = (bit_q == BitIdxW'(WordW - 1));
  assign bit_low = current_q[0] && (remaining_q != '0);
  assign bit_high = (word_end ? next_q[0] : current_q[1]) && (remaining_q > BitsW'(1));
  assign available = running_q && current_valid_q && (!word_end || next_valid_q);

  always_comb begin
    if (binary_q) begin
      // The constant form multiplies D on a zero digit, so every digit takes
      // the same products.
      carry_next = 1'b0;
      multiply   = bit_low || constant_q;
      negative   = constant_q && !bit_low;
      last       = (remaining_q <= BitsW'(1));
    end else begin
      carry_next = (bit_low && carry_q) || (bit_high && (bit_low || carry_q));
      multiply   = bit_low ^ carry_q;
      negative   = multiply && bit_high;
      last       = ((remaining_q == BitsW'(1)) && !carry_next) || (remaining_q == '0);
    end
  end

  // The squaring after the last digit is not needed.
  assign square = !last;
  assign step_valid = available && (square || multiply);
  assign skip = available && !square && !multiply;
  assign advance = (step_valid && step_take) || skip;
  assign busy = running_q || (pipe_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q       <= 1'b0;
      binary_q        <= 1'b0;
      constant_q      <= 1'b0;
      base_q          <= '0;
      remaining_q     <= '0;
      carry_q         <= 1'b0;
      bit_q           <= '0;
      current_valid_q <= 1'b0;
      next_valid_q    <= 1'b0;
      fetch_index_q   <= '0;
      pipe_q          <= '0;
      negative_seen   <= 1'b0;
    end else if (stop) begin
      running_q <= 1'b0;
      pipe_q    <= '0;
    end else if (start) begin
      running_q       <= 1'b1;
      binary_q        <= binary;
      constant_q      <= constant;
      base_q          <= base;
      remaining_q     <= ebits;
      carry_q         <= 1'b0;
      bit_q           <= '0;
      current_valid_q <= 1'b0;
      next_valid_q    <= 1'b0;
      fetch_index_q   <= '0;
      pipe_q          <= '0;
      negative_seen   <= 1'b0;
    end else begin
      pipe_q <= {pipe_q[PortReadLat-2:0], read_req && read_gnt};
      if ((read_req && read_gnt) || zero_fill) fetch_index_q <= fetch_index_q + 1'b1;

      if (fill) begin
        if (!current_valid_q) current_valid_q <= 1'b1;
        else next_valid_q <= 1'b1;
      end

      if (advance) begin
        bit_q   <= bit_q + 1'b1;
        carry_q <= carry_next;
        if (remaining_q != '0) remaining_q <= remaining_q - 1'b1;
        if (step_valid && negative && !constant_q) negative_seen <= 1'b1;
        if (last) running_q <= 1'b0;
        if (word_end) begin
          current_valid_q <= next_valid_q;
          next_valid_q    <= 1'b0;
        end
      end
    end
  end

  // WORD DATA
  // Zeroed with the unit clear, because the words may be secret.
  always_ff @(posedge clk) begin
    if (wipe) begin
      current_q <= '0;
      next_q    <= '0;
    end else if (fill && !current_valid_q) current_q <= fill_data;
    else if (advance) current_q <= word_end ? next_q : current_q >> 1;

    if (!wipe && fill && current_valid_q) next_q <= fill_data;
  end

endmodule
