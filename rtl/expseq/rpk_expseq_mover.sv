// Word mover between the scratchpad, the unit buffers and the product stream.
module rpk_expseq_mover
  import rpk_pkg::*;
  import rpk_expseq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // transfer request
    input  logic                 start,
    input  endpoint_t            src,
    input  endpoint_t            dst,
    input  logic      [LenW-1:0] count,
    input  logic                 flush,
    output logic                 busy,

    // scratchpad port, shared with the recoder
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

    // written words, for the operand checks
    output logic             word_fire,
    output logic [ LenW-1:0] word_index,
    output logic [WordW-1:0] word_data
);

  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned FillW = PtrW + 1;

  // TRANSFER STATE
  logic                        active_q;
  endpoint_t                   src_q;
  endpoint_t                   dst_q;
  logic      [       LenW-1:0] count_q;
  logic      [       LenW-1:0] read_index_q;
  logic      [       LenW-1:0] write_index_q;

  // READS IN FLIGHT
  // The pipe mirrors the fixed read latency, so each returning word is
  // matched to its request without a tag. A flush clears it, which drops
  // the words of reads granted before the flush.
  logic      [PortReadLat-1:0] pipe_q;
  logic      [      FillW-1:0] in_flight;

  // SKID FIFO
  logic      [      WordW-1:0] fifo_q        [Depth];
  logic      [       PtrW-1:0] head_q;
  logic      [       PtrW-1:0] tail_q;
  logic      [      FillW-1:0] fill_q;
  logic                        push;
  logic                        pop;
  logic      [      WordW-1:0] push_data;

  // PORT REQUESTS
  logic                        read_want;
  logic                        write_want;
  logic                        read_gnt;
  logic                        write_gnt;
  logic                        src_rvalid;
  logic      [      WordW-1:0] src_rdata;
  logic      [      WidxW-1:0] read_widx;
  logic      [      WidxW-1:0] write_widx;
  logic      [     HalfAw-1:0] read_half;
  logic      [     HalfAw-1:0] write_half;

  assign in_flight = FillW'($countones(pipe_q));
  assign busy = active_q || (pipe_q != '0);

  // READ SIDE
  // A read is issued only while the FIFO has room for it and for every
  // word still in flight, so a destination that withholds gnt never loses
  // data.
  assign read_want = active_q && (src_q.kind != EP_STREAM) && (read_index_q != count_q) &&
      ((fill_q + in_flight) < FillW'(Depth));
  assign stream_ready = active_q && (src_q.kind == EP_STREAM) && (read_index_q != count_q) &&
      (fill_q < FillW'(Depth));

  assign write_want = active_q && (fill_q != '0) && (write_index_q != count_q);

  assign read_widx = read_index_q[WidxW-1:0];
  assign write_widx = write_index_q[WidxW-1:0];
  assign read_half = src_q.base + HalfAw'(read_index_q);
  assign write_half = dst_q.base + HalfAw'(write_index_q);

  // PORT DRIVERS
  // A write wins when source and destination share a port.
  always_comb begin
    spad_req = 1'b0;
    spad_we = 1'b0;
    spad_addr = {1'b0, read_half};
    spad_wdata = fifo_q[head_q];
    pair_buf.req = 1'b0;
    pair_buf.we = 1'b0;
    pair_buf.sel = src_q.sel;
    pair_buf.addr = read_widx;
    pair_buf.wdata = fifo_q[head_q];
    addinv_buf.req = 1'b0;
    addinv_buf.we = 1'b0;
    addinv_buf.sel = src_q.sel;
    addinv_buf.addr = read_widx;
    addinv_buf.wdata = fifo_q[head_q];
    write_gnt = 1'b0;
    read_gnt = 1'b0;

    unique case (src_q.kind)
      EP_SPAD: begin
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

    if (write_want) begin
      unique case (dst_q.kind)
        EP_SPAD: begin
          spad_req  = 1'b1;
          spad_we   = 1'b1;
          spad_addr = {1'b0, write_half};
          write_gnt = spad_gnt;
          if (src_q.kind == EP_SPAD) read_gnt = 1'b0;
        end
        EP_PAIR: begin
          pair_buf.req = 1'b1;
          pair_buf.we = 1'b1;
          pair_buf.sel = dst_q.sel;
          pair_buf.addr = write_widx;
          write_gnt = pair_buf.gnt;
          if (src_q.kind == EP_PAIR) read_gnt = 1'b0;
        end
        EP_AI: begin
          addinv_buf.req = 1'b1;
          addinv_buf.we = 1'b1;
          addinv_buf.sel = dst_q.sel;
          addinv_buf.addr = write_widx;
          write_gnt = addinv_buf.gnt;
          if (src_q.kind == EP_AI) read_gnt = 1'b0;
        end
        default: ;
      endcase
    end
  end

  // RETURNING WORDS
  always_comb begin
    unique case (src_q.kind)
      EP_SPAD: begin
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
        src_rdata  = stream_data;
      end
    endcase
  end

  assign push = (pipe_q[PortReadLat-1] && src_rvalid) || (stream_valid && stream_ready);
  assign push_data = (src_q.kind == EP_STREAM) ? stream_data : src_rdata;
  assign pop = write_want && write_gnt;

  assign word_fire = pop;
  assign word_index = write_index_q;
  assign word_data = fifo_q[head_q];

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      src_q         <= '0;
      dst_q         <= '0;
      count_q       <= '0;
      read_index_q  <= '0;
      write_index_q <= '0;
      pipe_q        <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      fill_q        <= '0;
    end else if (flush) begin
      active_q <= 1'b0;
      pipe_q   <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      fill_q   <= '0;
    end else begin
      pipe_q <= {pipe_q[PortReadLat-2:0], read_gnt};

      if (start) begin
        active_q      <= (count != '0);
        src_q         <= src;
        dst_q         <= dst;
        count_q       <= count;
        read_index_q  <= '0;
        write_index_q <= '0;
      end else begin
        if (read_gnt || (stream_valid && stream_ready)) read_index_q <= read_index_q + 1'b1;
        if (pop) write_index_q <= write_index_q + 1'b1;
        if (pop && (write_index_q + 1'b1 == count_q)) active_q <= 1'b0;
      end

      if (push) tail_q <= tail_q + 1'b1;
      if (pop) head_q <= head_q + 1'b1;
      fill_q <= fill_q + FillW'(push) - FillW'(pop);
    end
  end

  // FIFO STORAGE
  always_ff @(posedge clk) begin
    if (push) fifo_q[tail_q] <= push_data;
  end

endmodule
