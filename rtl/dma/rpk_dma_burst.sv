// Splits one command into INCR bursts of up to 16 beats inside 4 KiB pages.
module rpk_dma_burst
  import rpk_pkg::*;
  import rpk_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       flush,      // drop the command in hand, hold a presented burst
    input  logic       allow,      // room for one more outstanding burst
    input  logic       cmd_valid,
    output logic       cmd_ready,
    input  burst_cmd_t cmd,

    output logic             ax_valid,
    input  logic             ax_ready,
    output logic [AxiAw-1:0] ax_addr,
    output logic [      7:0] ax_len,
    output logic             ax_nonsecure,
    output logic             ax_record,

    output logic       issue,       // a new burst is presented from the next cycle
    output logic [3:0] issue_len,
    output logic       issue_last,  // last burst of its command
    output logic       busy
);

  localparam int unsigned PageLines = 256;
  localparam int unsigned SizeW = $clog2(MaxBurst + 1);

  logic              active_q;
  logic [ LineW-1:0] line_q;
  logic [BeatsW-1:0] remain_q;
  logic              nonsecure_q;
  logic              record_q;

  logic              valid_q;
  logic [ LineW-1:0] addr_line_q;
  logic [       3:0] len_q;
  logic              ax_nonsecure_q;
  logic              ax_record_q;

  // BURST SIZE
  logic [       8:0] page_room;
  logic [ SizeW-1:0] size;
  logic              final_burst;
  logic              slot_free;
  logic              take;

  assign page_room = 9'(PageLines) - {1'b0, line_q[7:0]};

  always_comb begin
    size = SizeW'(MaxBurst);
    if (remain_q < BeatsW'(MaxBurst)) size = SizeW'(remain_q);
    if (page_room < 9'(size)) size = SizeW'(page_room);
  end

  assign final_burst = (remain_q == BeatsW'(size));
  assign slot_free = !valid_q || ax_ready;
  assign issue = active_q && allow && !flush && slot_free;
  assign issue_len = 4'(size - SizeW'(1));
  assign issue_last = final_burst;
  assign cmd_ready = !active_q || flush;
  assign take = cmd_valid && cmd_ready && !flush;

  // COMMAND STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (take) begin
      active_q <= (cmd.beats != '0);
    end else if (flush || (issue && final_burst)) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      line_q      <= cmd.line;
      remain_q    <= cmd.beats;
      nonsecure_q <= cmd.nonsecure;
      record_q    <= cmd.record;
    end else if (issue) begin
      line_q   <= line_q + LineW'(size);
      remain_q <= remain_q - BeatsW'(size);
    end
  end

  // PRESENTED BURST
  // A presented burst stays valid through a flush because AXI does not let
  // a valid address be withdrawn.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (issue) begin
      valid_q <= 1'b1;
    end else if (ax_ready) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      addr_line_q    <= line_q;
      len_q          <= issue_len;
      ax_nonsecure_q <= nonsecure_q;
      ax_record_q    <= record_q;
    end
  end

  assign ax_valid     = valid_q;
  assign ax_addr      = {addr_line_q, 4'h0};
  assign ax_len       = {4'h0, len_q};
  assign ax_nonsecure = ax_nonsecure_q;
  assign ax_record    = ax_record_q;
  assign busy         = active_q || valid_q;

endmodule
