// Protocol and result checks on the add, subtract and inverse unit.
module rpk_addinv_checker
  import rpk_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input ai_cmd_t                  cmd,
    input logic                     cmd_valid,
    input logic                     cmd_ready,
    input logic                     done,
    input logic                     flag,
    input logic                     busy,
    input logic                     abort,
    input logic                     req,
    input logic                     gnt,
    input logic                     we,
    input logic                     rvalid,
    input logic    [5:0]            rf_we,
    input logic    [5:0][WidxW-1:0] rf_waddr,
    input logic    [5:0][WordW-1:0] rf_wdata
);

  localparam int unsigned NumBufs = 6;

  // SHADOW OF THE BUFFERS
  // Follows every buffer write, from the mover port and from the datapath.
  logic [WordW-1:0] shadow[NumBufs][MaxWords];

  always_ff @(posedge clk) begin
    for (int k = 0; k < NumBufs; k++) begin
      if (rf_we[k]) shadow[k][rf_waddr[k]] <= rf_wdata[k];
    end
  end

  function automatic logic [MaxBits-1:0] value_of(input logic [2:0] index,
                                                  input logic [LenW-1:0] count);
    logic [MaxBits-1:0] value;
    value = '0;
    if (index < 3'(NumBufs)) begin
      for (int w = 0; w < MaxWords; w++) begin
        if (w < int'(count)) value[w*WordW+:WordW] = shadow[index][w];
      end
    end
    return value;
  endfunction

  // RESULT BOUND
  // A result is checked against N only when the command's own operands were
  // in range when it was accepted.
  logic               accepted;
  logic               bound_armed;
  logic [        2:0] bound_dst;
  logic [   LenW-1:0] bound_words;
  logic [MaxBits-1:0] modulus_now;

  logic               a_in_range;
  logic               b_in_range;

  assign accepted    = cmd_valid && cmd_ready;
  assign modulus_now = value_of(AiSelN, cmd.words);
  assign a_in_range  = value_of(cmd.a, cmd.words) < modulus_now;
  assign b_in_range  = value_of(cmd.b, cmd.words) < modulus_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bound_armed <= 1'b0;
    end else if (accepted) begin
      bound_dst   <= cmd.dst;
      bound_words <= cmd.words;
      unique case (cmd.op)
        AI_ADD, AI_SUB: bound_armed <= a_in_range && b_in_range;
        AI_R2: bound_armed <= modulus_now > (MaxBits'(1) << (WordW * (int'(cmd.words) - 1)));
        AI_INV: bound_armed <= shadow[AiSelN][0][0];
        default: bound_armed <= 1'b0;
      endcase
    end else if (done || (abort && busy)) begin
      bound_armed <= 1'b0;
    end
  end

  function automatic logic result_below_n();
    return value_of(bound_dst, bound_words) < value_of(AiSelN, bound_words);
  endfunction

  a_result_below_n :
  assert property (@(posedge clk) disable iff (!rst_n) done && bound_armed |-> result_below_n())
  else $error("addinv result not below N");

  // PLAIN SUM
  // The sum of an ADDP is taken from the shadow when the command is accepted
  // and compared with dst and the flag at done.
  logic               sum_armed;
  logic [MaxBits:0]   sum_expected;
  logic [   LenW-1:0] sum_words;
  logic [        2:0] sum_dst;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_armed <= 1'b0;
    end else if (accepted) begin
      sum_armed    <= cmd.op == AI_ADDP;
      sum_expected <= {1'b0, value_of(cmd.a, cmd.words)} + {1'b0, value_of(cmd.b, cmd.words)};
      sum_words    <= cmd.words;
      sum_dst      <= cmd.dst;
    end else if (done || (abort && busy)) begin
      sum_armed <= 1'b0;
    end
  end

  function automatic logic sum_matches();
    logic [MaxBits:0] low_mask;
    low_mask = ((MaxBits + 1)'(1) << (WordW * int'(sum_words))) - (MaxBits + 1)'(1);
    return {1'b0, value_of(sum_dst, sum_words)} == (sum_expected & low_mask) &&
        flag == sum_expected[WordW*int'(sum_words)];
  endfunction

  a_plain_sum :
  assert property (@(posedge clk) disable iff (!rst_n) done && sum_armed |-> sum_matches())
  else $error("addinv ADDP sum or carry wrong");

  // COMMAND HANDSHAKE
  // The zero select is a legal operand of the word-serial ops.
  function automatic logic operand_legal(input logic [2:0] sel);
    return sel < 3'(NumBufs) || sel == AiSelZero;
  endfunction

  function automatic logic command_legal(input ai_cmd_t c);
    logic sized;
    logic value_dst;
    sized = c.words >= LenW'(1) && c.words <= LenW'(MaxWords);
    value_dst = c.dst < 3'(NumBufs) && c.dst != AiSelN;
    unique case (c.op)
      AI_ADD, AI_SUB, AI_ADDP:
      return sized && value_dst && operand_legal(c.a) && operand_legal(c.b);
      AI_CMP: return sized && operand_legal(c.a) && operand_legal(c.b);
      AI_R2: return sized && value_dst;
      AI_INV: return sized && value_dst && c.a < 3'(NumBufs) && c.a != AiSelN && c.dst != c.a;
      AI_N0, AI_CLEAR: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  a_cmd_legal :
  assert property (@(posedge clk) disable iff (!rst_n) accepted |-> command_legal(cmd))
  else $error("addinv illegal command %p", cmd);

  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready && !abort |=> cmd_valid && $stable(
      cmd
  ))
  else $error("addinv command dropped or changed before it was taken");

  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ready |-> !busy)
  else $error("addinv ready while busy");

  a_busy_from_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(busy) |-> $past(accepted))
  else $error("addinv busy without a command");

  a_done_ends_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(busy) && !busy)
  else $error("addinv done outside a command");

  // CLEAR
  // A clear runs its full length to done whatever aborts arrive meanwhile.
  localparam int unsigned ClearCycles = MaxWords + 7;

  logic [7:0] clear_count;

  always_ff @(posedge clk) begin
    if (!rst_n) clear_count <= '0;
    else if (accepted && cmd.op == AI_CLEAR) clear_count <= 8'(1);
    else if (clear_count != '0 && busy) clear_count <= clear_count + 8'(1);
    else clear_count <= '0;
  end

  a_clear_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_count != '0 |-> (done == (clear_count == 8'(ClearCycles))) &&
                            (busy == (clear_count < 8'(ClearCycles))))
  else $error("addinv CLEAR cut short or late");

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort && busy && clear_count == '0 |=> !busy && !done)
  else $error("addinv still busy or done after abort");

  // MOVER PORT
  a_gnt_idle :
  assert property (@(posedge clk) disable iff (!rst_n) gnt |-> req && !busy)
  else $error("addinv buffer port granted while busy");

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) gnt && !we |-> ##PortReadLat rvalid)
  else $error("addinv read data late");

  a_no_stray_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> $past(gnt && !we, PortReadLat))
  else $error("addinv read data without a request");

endmodule

bind rpk_addinv rpk_addinv_checker u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .cmd      (ctl.cmd),
    .cmd_valid(ctl.cmd_valid),
    .cmd_ready(ctl.cmd_ready),
    .done     (ctl.done),
    .flag     (ctl.flag),
    .busy     (ctl.busy),
    .abort    (ctl.abort),
    .req      (buf_port.req),
    .gnt      (buf_port.gnt),
    .we       (buf_port.we),
    .rvalid   (buf_port.rvalid),
    .rf_we    (rf_we),
    .rf_waddr (rf_waddr),
    .rf_wdata (rf_wdata)
);
