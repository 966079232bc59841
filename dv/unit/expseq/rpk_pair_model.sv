// Behavioural model of the Montgomery pair for the sequencer testbench.
/* verilator lint_off BLKSEQ */  // model state is updated in place inside its clocked process
module rpk_pair_model
  import rpk_pkg::*;
#(
    parameter int unsigned StallPercent = 20
) (
    input logic clk,
    input logic rst_n,
    rpk_pair_if.pair ctl,
    rpk_buf_if.responder buf_port
);

  typedef logic [MaxBits-1:0] big_t;
  typedef logic [2*MaxBits-1:0] wide_t;

  // STORAGE
  logic            [WordW-1:0] region       [       4] [MaxWords];
  logic            [WordW-1:0] modulus      [MaxWords];
  logic            [WordW-1:0] n0;

  // TIMING STATE
  longint unsigned             cycle;
  longint unsigned             done_at      [       2] [       $];
  int                          accept_wait;
  int                          clear_wait;
  int                          errors;

  // STREAM PORT
  logic            [WordW-1:0] stream_words [$];
  longint unsigned             stream_at;

  // The stall rate can be changed at run time with +stall=<percent>.
  int unsigned stall_percent;

  initial begin
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = StallPercent;
  end

  // PORT REGISTERS
  logic                        ready_q;
  logic                        idle_q;
  logic                        clearing_q;
  logic                        stall_q;
  logic            [      1:0] busy_q;
  logic            [      1:0] done_q;
  logic            [      1:0] pipe_valid_q;
  logic            [WordW-1:0] pipe_data_q  [       2];

  assign ctl.step_ready = ready_q;
  assign ctl.idle = idle_q;
  assign ctl.busy = busy_q;
  assign ctl.product_done = done_q;
  assign ctl.clearing = clearing_q;
  // A queue element cannot drive a continuous assignment.
  always_comb begin
    ctl.stream_valid = (stream_words.size() != 0) && (cycle >= stream_at);
    ctl.stream_data  = (stream_words.size() != 0) ? stream_words[0] : '0;
  end
  assign buf_port.gnt = buf_port.req && idle_q && !stall_q;
  assign buf_port.rvalid = pipe_valid_q[1];
  assign buf_port.rdata = pipe_data_q[1];

  // WIDE ARITHMETIC
  function automatic big_t get_region(logic [1:0] r, int s);
    big_t value = '0;
    for (int i = s - 1; i >= 0; i--) value = (value << WordW) | big_t'(region[r][i]);
    return value;
  endfunction

  function automatic big_t get_modulus(int s);
    big_t value = '0;
    for (int i = s - 1; i >= 0; i--) value = (value << WordW) | big_t'(modulus[i]);
    return value;
  endfunction

  function automatic void put_region(logic [1:0] r, int s, big_t value);
    for (int i = 0; i < s; i++) region[r][i] = value[i*WordW+:WordW];
  endfunction

  // Word-serial CIOS with the n0' held in the model, so a wrong n0' shows
  // up as a wrong product.
  function automatic big_t mont(big_t a, big_t b, big_t n, logic [WordW-1:0] n0_value, int s);
    logic [WordW-1:0] t[MaxWords+2];
    logic [2*WordW-1:0] acc;
    logic [WordW-1:0] m;
    big_t result;
    logic borrow;
    logic [WordW-1:0] diff[MaxWords+1];
    for (int j = 0; j < s + 2; j++) t[j] = '0;
    for (int i = 0; i < s; i++) begin
      acc = '0;
      for (int j = 0; j < s; j++) begin
        acc = {64'd0, t[j]} + {64'd0, a[j*WordW+:WordW]} * {64'd0, b[i*WordW+:WordW]} +
            {64'd0, acc[2*WordW-1:WordW]};
        t[j] = acc[WordW-1:0];
      end
      acc = {64'd0, t[s]} + {64'd0, acc[2*WordW-1:WordW]};
      t[s] = acc[WordW-1:0];
      t[s+1] = acc[2*WordW-1:WordW];
      m = t[0] * n0_value;
      acc = {64'd0, t[0]} + {64'd0, m} * {64'd0, n[WordW-1:0]};
      for (int j = 1; j < s; j++) begin
        acc = {64'd0, t[j]} + {64'd0, m} * {64'd0, n[j*WordW+:WordW]} +
            {64'd0, acc[2*WordW-1:WordW]};
        t[j-1] = acc[WordW-1:0];
      end
      acc = {64'd0, t[s]} + {64'd0, acc[2*WordW-1:WordW]};
      t[s-1] = acc[WordW-1:0];
      t[s] = t[s+1] + acc[2*WordW-1:WordW];
    end

    // final subtraction over s + 1 words
    borrow = 1'b0;
    for (int j = 0; j <= s; j++) begin
      logic [WordW:0] word;
      word = {1'b0, t[j]} - {1'b0, (j < s) ? n[j*WordW+:WordW] : 64'd0} - {64'd0, borrow};
      diff[j] = word[WordW-1:0];
      borrow = word[WordW];
    end
    result = '0;
    for (int j = 0; j < s; j++) result[j*WordW+:WordW] = borrow ? t[j] : diff[j];
    return result;
  endfunction

  function automatic big_t operand(logic [1:0] p_region, logic [1:0] q_region, bsrc_e bsrc, int s);
    unique case (bsrc)
      BSRC_P:  return get_region(p_region, s);
      BSRC_Q:  return get_region(q_region, s);
      default: return big_t'(1);
    endcase
  endfunction

  // A plain product of len_a words of the P stream and len_b words of its
  // B source, into a region or onto the stream.
  task automatic accept_plain(pair_step_t step);
    int    la;
    int    lb;
    int    latency;
    wide_t a, b, product;
    la = int'(step.len_a);
    lb = int'(step.len_b);
    if (step.mont1.en || !step.mont0.en) begin
      $error("pair model: plain products run on mont0 alone");
      errors++;
      return;
    end
    if (lb < 1 || lb > 32 || (step.mont0.dst != DstStream && la + lb > MaxWords)) begin
      $error("pair model: plain product of %0d x %0d words", la, lb);
      errors++;
      return;
    end
    a = '0;
    b = '0;
    for (int i = la - 1; i >= 0; i--) a = (a << WordW) | wide_t'(region[step.p_region][i]);
    for (int i = lb - 1; i >= 0; i--) begin
      b = (b << WordW) | wide_t'(region[(step.mont0.bsrc == BSRC_Q) ? step.q_region :
          step.p_region][i]);
    end
    if (step.mont0.bsrc == BSRC_ONE) b = wide_t'(1);
    product = a * b;
    latency = 22 + (lb - 1) * ((la > 6) ? la : 6) + la + lb;
    if (step.mont0.dst == DstStream) begin
      for (int i = 0; i < la + lb; i++) stream_words.push_back(product[i*WordW+:WordW]);
      stream_at = cycle + longint'(latency) - longint'(la) - longint'(lb);
    end else begin
      for (int i = 0; i < la + lb; i++) region[step.mont0.dst[1:0]][i] = product[i*WordW+:WordW];
      done_at[0].push_back(cycle + longint'(latency));
    end
    accept_wait = latency;
  endtask

  task automatic accept(pair_step_t step);
    int   s;
    int   latency;
    big_t n;
    big_t a0, b0, a1, b1, r0, r1;
    s = int'(step.len_a);
    if (s < 1 || s > MaxWords) begin
      $error("pair model: step length %0d", s);
      errors++;
      return;
    end
    if (step.mont0.plain || step.mont1.plain) begin
      accept_plain(step);
      return;
    end
    if ((step.mont0.en && step.mont0.dst > 3'd3) || (step.mont1.en && step.mont1.dst > 3'd3)) begin
      $error("pair model: modular result sent to the stream");
      errors++;
    end
    if ((n0 * modulus[0]) != '1) begin
      $error("pair model: n0' %h does not match N word 0 %h", n0, modulus[0]);
      errors++;
    end
    n = get_modulus(s);
    a0 = get_region(step.p_region, s);
    b0 = operand(step.p_region, step.q_region, step.mont0.bsrc, s);
    a1 = get_region(step.q_region, s);
    b1 = operand(step.p_region, step.q_region, step.mont1.bsrc, s);
    latency = s * s + 2 * s + 20;
    // One operand below N and the other below R keeps the product below 2N.
    if (step.mont0.en) begin
      if (a0 >= n && b0 >= n) begin
        $error("pair model: mont0 operand not below N");
        errors++;
      end
      r0 = mont(a0, b0, n, n0, s);
      done_at[0].push_back(cycle + longint'(latency));
    end
    if (step.mont1.en) begin
      if (a1 >= n && b1 >= n) begin
        $error("pair model: mont1 operand not below N");
        errors++;
      end
      r1 = mont(a1, b1, n, n0, s);
      done_at[1].push_back(cycle + longint'(latency));
    end

    // Results are visible at once, which stands in for the pair's bypass.
    if (step.mont0.en) put_region(step.mont0.dst[1:0], s, r0);
    if (step.mont1.en) put_region(step.mont1.dst[1:0], s, r1);
    accept_wait = latency - 10;
  endtask

  // CYCLE
  always @(posedge clk) begin
    logic [1:0] done_now;
    logic read_valid;
    logic [WordW-1:0] read_data;
    if (!rst_n) begin
      cycle = 0;
      done_at[0].delete();
      done_at[1].delete();
      accept_wait = 0;
      clear_wait  = 0;
      stream_words.delete();
      ready_q <= 1'b0;
      idle_q <= 1'b1;
      clearing_q <= 1'b0;
      stall_q <= 1'b0;
      busy_q <= '0;
      done_q <= '0;
      pipe_valid_q <= '0;
    end else begin
      cycle++;
      done_now = '0;
      for (int k = 0; k < 2; k++) begin
        if (done_at[k].size() != 0 && done_at[k][0] <= cycle) begin
          void'(done_at[k].pop_front());
          done_now[k] = 1'b1;
        end
      end
      if (accept_wait > 0) accept_wait--;
      if (ctl.stream_valid && ctl.stream_ready) begin
        void'(stream_words.pop_front());
        if (stream_words.size() == 0) done_now[0] = 1'b1;
      end
      if (ctl.step_valid && ready_q) accept(ctl.step);

      // buffer port
      read_valid = 1'b0;
      read_data  = '0;
      if (buf_port.req && idle_q && !stall_q) begin
        if (buf_port.sel > PairSelN0) begin
          $error("pair model: buffer select %0d", buf_port.sel);
          errors++;
        end else if (buf_port.we) begin
          if (buf_port.sel == PairSelN0) n0 = buf_port.wdata;
          else if (buf_port.sel == PairSelN) modulus[buf_port.addr] = buf_port.wdata;
          else region[buf_port.sel[1:0]][buf_port.addr] = buf_port.wdata;
        end else begin
          read_valid = 1'b1;
          if (buf_port.sel == PairSelN0) read_data = n0;
          else if (buf_port.sel == PairSelN) read_data = modulus[buf_port.addr];
          else read_data = region[buf_port.sel[1:0]][buf_port.addr];
        end
      end
      pipe_valid_q   <= {pipe_valid_q[0], read_valid};
      pipe_data_q[0] <= read_data;
      pipe_data_q[1] <= pipe_data_q[0];

      // abort and clear
      // An abort never cuts a clear short.
      if (ctl.abort) begin
        done_at[0].delete();
        done_at[1].delete();
        stream_words.delete();
        accept_wait = 0;
        done_now = '0;
      end
      if (ctl.clear) begin
        if (!idle_q) begin
          $error("pair model: clear while busy");
          errors++;
        end
        for (int r = 0; r < 4; r++) for (int i = 0; i < MaxWords; i++) region[r][i] = '0;
        for (int i = 0; i < MaxWords; i++) modulus[i] = '0;
        n0 = '0;
        clear_wait = 4;
      end else if (clear_wait > 0) begin
        clear_wait--;
      end

      idle_q <= (done_at[0].size() == 0) && (done_at[1].size() == 0) && (clear_wait == 0) &&
          (stream_words.size() == 0);
      clearing_q <= (clear_wait != 0);
      busy_q <= {done_at[1].size() != 0, done_at[0].size() != 0 || stream_words.size() != 0};
      done_q <= done_now;
      ready_q <= (accept_wait == 0) && (clear_wait == 0) && !ctl.abort &&
          (stream_words.size() == 0) &&
          !(ctl.step_valid && ready_q) && ($urandom_range(
          99
      ) >= stall_percent);
      stall_q <= $urandom_range(99) < stall_percent;
    end
  end

endmodule
