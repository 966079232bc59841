// Behavioural model of the add, subtract and inverse unit for the sequencer testbench.
/* verilator lint_off BLKSEQ */  // model state is updated in place inside its clocked process
module rpk_addinv_model
  import rpk_pkg::*;
#(
    parameter int unsigned StallPercent = 20
) (
    input logic clk,
    input logic rst_n,
    rpk_addinv_if.addinv ctl,
    rpk_buf_if.responder buf_port
);

  localparam int unsigned NumBuffers = 6;
  localparam int unsigned WideW = MaxBits + WordW;
  typedef logic [MaxBits-1:0] big_t;
  typedef logic [WideW-1:0] wide_t;
  localparam int unsigned CoefW = MaxBits + WordW;
  typedef logic [CoefW-1:0] coef_t;

  // STORAGE
  logic   [WordW-1:0] buffer        [NumBuffers] [MaxWords];
  logic   [WordW-1:0] n0;

  // COMMAND STATE
  int                 countdown;
  ai_op_e             command_op;
  logic   [      2:0] command_dst;
  logic   [ LenW-1:0] command_words;
  big_t               result;
  logic               result_flag;
  int                 errors;

  // The stall rate can be changed at run time with +stall=<percent>.
  int unsigned stall_percent;

  initial begin
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = StallPercent;
  end

  // PORT REGISTERS
  logic               busy_q;
  logic               done_q;
  logic               flag_q;
  logic               stall_q;
  logic   [      1:0] pipe_valid_q;
  logic   [WordW-1:0] pipe_data_q   [         2];

  assign ctl.cmd_ready = !busy_q;
  assign ctl.busy = busy_q;
  assign ctl.done = done_q;
  assign ctl.flag = flag_q;
  assign buf_port.gnt = buf_port.req && !busy_q && !stall_q;
  assign buf_port.rvalid = pipe_valid_q[1];
  assign buf_port.rdata = pipe_data_q[1];

  // WIDE ARITHMETIC
  // Select 6 reads as zero.
  function automatic big_t get_buffer(logic [2:0] b, int s);
    big_t value = '0;
    if (b == 3'd6 || b == AiSelN0) return '0;
    for (int i = s - 1; i >= 0; i--) value = (value << WordW) | big_t'(buffer[b][i]);
    return value;
  endfunction

  function automatic void put_buffer(logic [2:0] b, int s, big_t value);
    if (b >= 3'd6) begin
      $error("addinv model: result into select %0d", b);
      errors++;
      return;
    end
    for (int i = 0; i < s; i++) buffer[b][i] = value[i*WordW+:WordW];
  endfunction

  // Extended Euclid. The coefficients stay below N in magnitude, so they
  // are kept in two's complement one word wider than an operand.
  function automatic big_t inverse(big_t a, big_t n, output logic not_invertible);
    big_t r0, r1, r2, q;
    coef_t t0, t1, t2;
    r0 = n;
    r1 = a;
    t0 = '0;
    t1 = coef_t'(1);
    while (r1 != '0) begin
      q  = r0 / r1;
      r2 = r0 % r1;
      t2 = t0 - coef_t'(q) * t1;
      r0 = r1;
      r1 = r2;
      t0 = t1;
      t1 = t2;
    end
    not_invertible = (r0 != big_t'(1));
    if (t0[CoefW-1]) t0 = t0 + coef_t'(n);
    return not_invertible ? '0 : big_t'(t0);
  endfunction

  function automatic logic [WordW-1:0] newton_n0(logic [WordW-1:0] n_low);
    logic [WordW-1:0] x;
    x = n_low;
    for (int i = 0; i < 5; i++) x = x * (64'd2 - n_low * x);
    return -x;
  endfunction

  task automatic start(ai_cmd_t cmd);
    int s;
    int odd_part;
    big_t a, b, n;
    wide_t sum;
    s = int'(cmd.words);
    a = get_buffer(cmd.a, s);
    b = get_buffer(cmd.b, s);
    n = get_buffer(AiSelN, s);
    result = '0;
    result_flag = 1'b0;
    command_op = cmd.op;
    command_dst = cmd.dst;
    command_words = cmd.words;
    unique case (cmd.op)
      AI_ADD: begin
        sum = wide_t'(a) + wide_t'(b);
        result = big_t'((sum >= wide_t'(n)) ? sum - wide_t'(n) : sum);
        countdown = s + 6;
      end
      AI_SUB: begin
        sum = wide_t'(a) + wide_t'(n) - wide_t'(b);
        result = big_t'((sum >= wide_t'(n)) ? sum - wide_t'(n) : sum);
        countdown = s + 6;
      end
      AI_CMP: begin
        result_flag = (a >= b);
        countdown   = s + 4;
      end
      AI_ADDP: begin
        sum = wide_t'(a) + wide_t'(b);
        result = big_t'(sum);
        result_flag = sum[WordW*s];
        countdown = s + 6;
      end
      AI_R2: begin
        odd_part = s;
        while (odd_part % 2 == 0) odd_part = odd_part / 2;
        sum = wide_t'(1);
        for (int i = 0; i < WordW * s + odd_part; i++) begin
          sum = sum << 1;
          if (sum >= wide_t'(n)) sum = sum - wide_t'(n);
        end
        result = big_t'(sum);
        countdown = (64 + odd_part) * 2 + s + 8;
      end
      AI_INV: begin
        if (cmd.dst == cmd.a) begin
          $error("addinv model: INV with dst equal to a");
          errors++;
        end
        if (a >= n) begin
          $error("addinv model: INV operand not below N");
          errors++;
        end
        result = inverse(a, n, result_flag);
        countdown = 2 * WordW * s + 20;
      end
      AI_N0: countdown = 12;
      AI_CLEAR: countdown = MaxWords + 4;
      default: begin
        $error("addinv model: unknown command %0d", cmd.op);
        errors++;
        countdown = 4;
      end
    endcase
  endtask

  // Results land at the end of a command. INV leaves junk in every buffer
  // but N and dst, as the unit uses them as scratch.
  task automatic finish();
    int s;
    s = int'(command_words);
    unique case (command_op)
      AI_ADD, AI_SUB, AI_R2, AI_ADDP: put_buffer(command_dst, s, result);
      AI_INV: begin
        for (int b = 0; b < NumBuffers; b++) begin
          if (b != int'(AiSelN) && b != int'(command_dst)) begin
            for (int i = 0; i < MaxWords; i++) buffer[b][i] = {$urandom, $urandom};
          end
        end
        put_buffer(command_dst, s, result);
      end
      AI_N0: n0 = newton_n0(buffer[AiSelN][0]);
      AI_CLEAR: begin
        for (int b = 0; b < NumBuffers; b++) for (int i = 0; i < MaxWords; i++) buffer[b][i] = '0;
        n0 = '0;
      end
      default: ;
    endcase
  endtask

  // CYCLE
  always @(posedge clk) begin
    logic read_valid;
    logic [WordW-1:0] read_data;
    logic busy_next;
    logic done_next;
    if (!rst_n) begin
      countdown = 0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
      flag_q <= 1'b0;
      stall_q <= 1'b0;
      pipe_valid_q <= '0;
    end else begin
      busy_next = busy_q;
      done_next = 1'b0;
      if (ctl.cmd_valid && !busy_q) begin
        start(ctl.cmd);
        busy_next = 1'b1;
      end else if (busy_q && ctl.abort && command_op != AI_CLEAR) begin
        busy_next = 1'b0;
      end else if (busy_q) begin
        countdown--;
        if (countdown <= 0) begin
          finish();
          busy_next = 1'b0;
          done_next = 1'b1;
          flag_q <= result_flag;
        end
      end

      // buffer port
      read_valid = 1'b0;
      read_data  = '0;
      if (buf_port.req && !busy_q && !stall_q) begin
        if (buf_port.sel == 3'd6) begin
          read_valid = !buf_port.we;
        end else if (buf_port.we) begin
          if (buf_port.sel == AiSelN0) n0 = buf_port.wdata;
          else buffer[buf_port.sel][buf_port.addr] = buf_port.wdata;
        end else begin
          read_valid = 1'b1;
          if (buf_port.sel == AiSelN0) read_data = n0;
          else read_data = buffer[buf_port.sel][buf_port.addr];
        end
      end
      pipe_valid_q <= {pipe_valid_q[0], read_valid};
      pipe_data_q[0] <= read_data;
      pipe_data_q[1] <= pipe_data_q[0];

      busy_q <= busy_next;
      done_q <= done_next;
      stall_q <= $urandom_range(99) < stall_percent;
    end
  end

endmodule
