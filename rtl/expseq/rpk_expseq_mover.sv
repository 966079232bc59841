// Word mover between the scratchpad, the unit buffers and the word sources.
module rpk_expseq_mover
  import rpk_pkg::*;
  import rpk_expseq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // transfer request
    input  logic                  start,
    input  ep_kind_e              src_kind,
    input  logic     [       2:0] src_sel,
    input  ep_kind_e              dst_kind,
    input  logic     [       2:0] dst_sel,
    input  logic     [SpadAw-1:0] src_addr,   // resolved first word of the source
    input  logic     [HalfAw-1:0] dst_addr,
    input  logic     [  LenW-1:0] count,
    input  logic                  clear_lsb,
    input  logic                  carry,      // added to the first word
    input  logic                  flush,
    input  logic                  wipe,       // zero the word registers
    output logic                  busy,

    // scratchpad port, shared with the exponent readers
    output logic              spad_req,
    output logic              spad_we,
    output logic [SpadAw-1:0] spad_addr,
    output logic [ WordW-1:0] spad_wdata,
    input  logic              spad_gnt,
    input  logic              spad_rvalid,
    input  logic [ WordW-1:0] spad_rdata,

    rpk_buf_if.requester pair_buf,
    rpk_buf_if.requester addinv_buf,

    // plain-product stream
    input  logic             stream_valid,
    output logic             stream_ready,
    input  logic [WordW-1:0] stream_data,

    // random words
    input  logic             trng_valid,
    output logic             trng_ready,
    input  logic [WordW-1:0] trng_data,

    // written words, for the operand checks
    output logic             word_fire,
    output logic [ LenW-1:0] word_index,
    output logic [WordW-1:0] word_data
);

  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned FillW = PtrW + 1;

  // TRANSFER STATE
  logic                       active_q;
  ep_kind_e                   src_kind_q;
  ep_kind_e                   dst_kind_q;
  logic     [            2:0] src_sel_q;
  logic     [            2:0] dst_sel_q;
  logic     [     SpadAw-1:0] src_addr_q;
  logic     [     HalfAw-1:0] dst_addr_q;
  logic     [       LenW-1:0] count_q;
  logic     [       LenW-1:0] read_index_q;
  logic     [       LenW-1:0] write_index_q;
  logic                       first_q;
  logic                       clear_lsb_q;
  logic                       carry_q;

  // READS IN FLIGHT
  // The pipe mirrors the fixed read latency, so each returning word is
  // matched to its request without a tag. A flush clears it, which drops
  // the words of reads granted before the flush.
  logic     [PortReadLat-1:0] pipe_q;
  logic     [      FillW-1:0] in_flight;

  // SKID FIFO
  // Formatting is off for this line because the formatter would align the
  // unpacked dimension with the trailing comments of its group.
  // verilog_format: off
  logic     [      WordW-1:0] fifo_q        [Depth];
  // verilog_format: on
  logic     [       PtrW-1:0] head_q;
  logic     [       PtrW-1:0] tail_q;
  logic     [      FillW-1:0] fill_q;
  logic                       push;
  logic                       pop;
  logic     [      WordW-1:0] push_data;
  logic     [      WordW-1:0] source_word;

  // PORT REQUESTS
  logic                       port_source;
  logic                       flow_source;
  logic                       flow_ready;
  logic                       flow_valid;
  logic                       flow_take;
  logic                       read_want;
  logic                       write_want;
  logic                       read_gnt;
  logic                       write_gnt;
  logic                       src_rvalid;
  logic     [      WordW-1:0] src_rdata;
  logic     [     SpadAw-1:0] read_addr;
  logic     [     HalfAw-1:0] write_addr;
  logic                       spad_write_allowed;
  logic                       read_waiting_q;  // a read was offered and not granted
  logic                       write_defer;
  logic                       same_port;

  assign in_flight = FillW'($countones(pipe_q));
  assign busy = active_q || (pipe_q != '0);

  // READ SIDE
  // A port read is issued only while the FIFO has room for it and for every
  // word still in flight, so a destination that withholds gnt never loses
  // data. Stream, TRNG and zero words enter the FIFO directly.
  assign port_source = (src_kind_q == EP_SPAD) || (src_kind_q == EP_VAULT) ||
      (src_kind_q == EP_PAIR) || (src_kind_q == EP_AI);
  assign flow_source = !port_source;
  assign read_want = active_q && port_source && (read_index_q != count_q) &&
      ((fill_q + in_flight) < FillW'(Depth));
  assign flow_ready = active_q && flow_source && !flush && (read_index_q != count_q) &&
      (fill_q < FillW'(Depth));

  always_comb begin
    unique case (src_kind_q)
      EP_STREAM: flow_valid = stream_valid;
      EP_TRNG, EP_BLIND: flow_valid = trng_valid;
      default: flow_valid = 1'b1;
    endcase
  end

  assign flow_take = flow_ready && flow_valid;
  assign stream_ready = flow_ready && (src_kind_q == EP_STREAM);
  assign trng_ready = flow_ready && ((src_kind_q == EP_TRNG) || (src_kind_q == EP_BLIND));

  assign write_want = active_q && (fill_q != '0) && (write_index_q != count_q);

  assign read_addr = src_addr_q + SpadAw'(read_index_q);
  assign write_addr = dst_addr_q + HalfAw'(write_index_q);

  // Words read from the key vault never reach the scratchpad. Such a
  // transfer runs to its end with every word dropped.
  assign spad_write_allowed = (src_kind_q != EP_VAULT);

  // PORT DRIVERS
  // A write wins when source and destination share a port, except over a
  // read already offered, which must stay on the port until it is granted.
  assign same_port = (src_kind_q == dst_kind_q) || (src_kind_q == EP_VAULT && dst_kind_q == EP_SPAD);
  assign write_defer = read_waiting_q && same_port;

  always_comb begin
    spad_req = 1'b0;
    spad_we = 1'b0;
    spad_addr = read_addr;
    spad_wdata = fifo_q[head_q];
    pair_buf.req = 1'b0;
    pair_buf.we = 1'b0;
    pair_buf.sel = src_sel_q;
    pair_buf.addr = read_addr[WidxW-1:0];
    pair_buf.wdata = fifo_q[head_q];
    addinv_buf.req = 1'b0;
    addinv_buf.we = 1'b0;
    addinv_buf.sel = src_sel_q;
    addinv_buf.addr = read_addr[WidxW-1:0];
    addinv_buf.wdata = fifo_q[head_q];
    write_gnt = 1'b0;
    read_gnt = 1'b0;

    unique case (src_kind_q)
      EP_SPAD, EP_VAULT: begin
        spad_req = read_want;
        read_gnt = read_want && spad_gnt;
      end
      EP_PAIR: begin
        pair_buf.req = read_want;
        read_gnt = read_want && pair_buf.gnt;
      end
      EP_AI: begin
        addinv_buf.req = read_want;
        read_gnt = read_want && addinv_buf.gnt;
      end
      default: ;
    endcase

    if (write_want && !write_defer) begin
      unique case (dst_kind_q)
        EP_SPAD: begin
          if (spad_write_allowed) begin
            spad_req  = 1'b1;
            spad_we   = 1'b1;
            spad_addr = {1'b0, write_addr};
            write_gnt = spad_gnt;
            if (src_kind_q == EP_SPAD) read_gnt = 1'b0;
          end else begin
            write_gnt = 1'b1;
          end
        end
        EP_PAIR: begin
          pair_buf.req = 1'b1;
          pair_buf.we = 1'b1;
          pair_buf.sel = dst_sel_q;
          pair_buf.addr = write_addr[WidxW-1:0];
          write_gnt = pair_buf.gnt;
          if (src_kind_q == EP_PAIR) read_gnt = 1'b0;
        end
        EP_AI: begin
          addinv_buf.req = 1'b1;
          addinv_buf.we = 1'b1;
          addinv_buf.sel = dst_sel_q;
          addinv_buf.addr = write_addr[WidxW-1:0];
          write_gnt = addinv_buf.gnt;
          if (src_kind_q == EP_AI) read_gnt = 1'b0;
        end
        // Source-only kinds drop the words.
        default: write_gnt = 1'b1;
      endcase
    end
  end

  // RETURNING WORDS
  always_comb begin
    unique case (src_kind_q)
      EP_SPAD, EP_VAULT: begin
        src_rvalid = spad_rvalid;
        src_rdata  = spad_rdata;
      end
      EP_PAIR: begin
        src_rvalid = pair_buf.rvalid;
        src_rdata  = pair_buf.rdata;
      end
      EP_AI: begin
        src_rvalid = addinv_buf.rvalid;
        src_rdata  = addinv_buf.rdata;
      end
      default: begin
        src_rvalid = 1'b0;
        src_rdata  = '0;
      end
    endcase
  end

  always_comb begin
    unique case (src_kind_q)
      EP_STREAM: source_word = stream_data;
      EP_TRNG:   source_word = trng_data;
      EP_BLIND:  source_word = {1'b1, trng_data[WordW-2:1], 1'b1};
      EP_ZERO:   source_word = '0;
      default:   source_word = src_rdata;
    endcase
  end

  assign push = (pipe_q[PortReadLat-1] && src_rvalid) || flow_take;
  assign push_data = first_q ? ((source_word & ~WordW'(clear_lsb_q)) + WordW'(carry_q)) :
      source_word;
  assign pop = write_want && write_gnt;

  assign word_fire = pop;
  assign word_index = write_index_q;
  assign word_data = fifo_q[head_q];

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      src_kind_q     <= EP_SPAD;
      dst_kind_q     <= EP_SPAD;
      src_sel_q      <= '0;
      dst_sel_q      <= '0;
      src_addr_q     <= '0;
      dst_addr_q     <= '0;
      count_q        <= '0;
      read_index_q   <= '0;
      write_index_q  <= '0;
      first_q        <= 1'b0;
      clear_lsb_q    <= 1'b0;
      carry_q        <= 1'b0;
      pipe_q         <= '0;
      head_q         <= '0;
      tail_q         <= '0;
      fill_q         <= '0;
      read_waiting_q <= 1'b0;
    end else if (flush) begin
      read_waiting_q <= 1'b0;
      active_q <= 1'b0;
      pipe_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      fill_q <= '0;
    end else begin
      pipe_q <= {pipe_q[PortReadLat-2:0], read_gnt};
      read_waiting_q <= read_want && !read_gnt && !start &&
          !(write_want && !write_defer && same_port);

      if (start) begin
        active_q      <= (count != '0);
        src_kind_q    <= src_kind;
        dst_kind_q    <= dst_kind;
        src_sel_q     <= src_sel;
        dst_sel_q     <= dst_sel;
        src_addr_q    <= src_addr;
        dst_addr_q    <= dst_addr;
        count_q       <= count;
        read_index_q  <= '0;
        write_index_q <= '0;
        first_q       <= 1'b1;
        clear_lsb_q   <= clear_lsb;
        carry_q       <= carry;
      end else begin
        if (read_gnt || flow_take) read_index_q <= read_index_q + 1'b1;
        if (pop) write_index_q <= write_index_q + 1'b1;
        if (pop && (write_index_q + 1'b1 == count_q)) active_q <= 1'b0;
        if (push) first_q <= 1'b0;
      end

      if (push) tail_q <= tail_q + 1'b1;
      if (pop) head_q <= head_q + 1'b1;
      fill_q <= fill_q + FillW'(push) - FillW'(pop);
    end
  end

  // FIFO STORAGE
  // The words are zeroed with the unit clear, because they may carry key words.
  always_ff @(posedge clk) begin
    for (int i = 0; i < Depth; i++) begin
      if (wipe) fifo_q[i] <= '0;
      else if (push && (tail_q == PtrW'(i))) fifo_q[i] <= push_data;
    end
  end

endmodule
