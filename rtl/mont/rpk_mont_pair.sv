// Two Montgomery multipliers sharing an operand file and one stream schedule.
module rpk_mont_pair
  import rpk_pkg::*;
  import rpk_mont_pkg::*;
(
    input logic                      clk,       // control and operand file
    input logic                [1:0] mont_clk,  // gated clocks of mont0 and mont1
    input logic                      rst_n,
          rpk_pair_if.pair           ctl,
          rpk_buf_if.responder       buf_port
);

  localparam int unsigned Regions = 4;
  localparam int unsigned Units = 2;
  localparam int unsigned GenCountW = 8;
  localparam logic [2:0] SelRegionMax = 3'd3;

  typedef enum logic [1:0] {
    GEN_IDLE,
    GEN_PRO,
    GEN_ITER,
    GEN_WAIT
  } gen_state_e;

  // STEP ACCEPTANCE
  pair_step_t step_q;
  logic [LenW-1:0] words_q, iters_q, period_q;
  gen_state_e state_q;
  logic clear_active_q;
  logic clear_start;
  logic flush;
  logic drain_q;
  logic idle;
  logic accept;
  logic step_plain, step_stream, step_short;
  logic [LenW-1:0] step_words, step_iters, step_period, step_min_period;
  logic [Units-1:0] unit_busy, unit_done, unit_start;

  assign idle = state_q == GEN_IDLE && unit_busy == '0 && !clear_active_q;
  assign ctl.step_ready = state_q == GEN_IDLE && !clear_active_q && !drain_q && !step_short &&
      !ctl.abort && !ctl.clear;
  assign accept = ctl.step_valid && ctl.step_ready;

  // A clear also drops a running step and every output pass, because any
  // word written after the clear would survive it.
  assign clear_start = ctl.clear && !clear_active_q;
  assign flush = ctl.abort || clear_start;

  assign step_plain = ctl.step.mont0.en ? ctl.step.mont0.plain : ctl.step.mont1.plain;
  assign step_words = (step_plain && ctl.step.len_b > ctl.step.len_a) ? ctl.step.len_b :
      ctl.step.len_a;
  assign step_iters = step_plain ? ctl.step.len_b : ctl.step.len_a;
  assign step_min_period = step_plain ? LenW'(PlainMinPeriod) : LenW'(ModMinPeriod);
  assign step_period = step_words > step_min_period ? step_words : step_min_period;

  always_ff @(posedge clk) begin
    if (accept) begin
      step_q   <= ctl.step;
      words_q  <= step_words;
      iters_q  <= step_iters;
      period_q <= step_period;
    end
  end

  // SLOT GENERATOR
  logic [GenCountW-1:0] count_q;
  logic [LenW-1:0] iter_q, pos_q;
  slot_t slot;
  logic iter_end, last_close;

  assign iter_end = pos_q == period_q - LenW'(1);
  assign last_close = (pos_q == words_q && iter_q == iters_q - LenW'(1)) ||
      (pos_q == '0 && iter_q == iters_q);

  always_comb begin
    slot = '0;
    unique case (state_q)
      GEN_PRO: begin
        slot.stream  = count_q < GenCountW'(2);
        slot.issue   = count_q == '0;
        slot.pro     = 1'b1;
        slot.capture = count_q == GenCountW'(1);
        slot.word    = WidxW'(count_q == GenCountW'(1));
      end
      GEN_ITER: begin
        slot.word = WidxW'(pos_q);
        slot.iter = iter_q;
        if (iter_q == iters_q) begin
          slot.close       = 1'b1;
          slot.close_first = iters_q == LenW'(1);
          slot.close_final = 1'b1;
        end else if (pos_q < words_q) begin
          slot.stream      = 1'b1;
          slot.issue       = 1'b1;
          slot.open        = pos_q == '0;
          slot.close       = pos_q == '0 && iter_q != '0 && words_q == period_q;
          slot.close_first = iter_q == LenW'(1);
          slot.first_iter  = iter_q == '0;
          slot.last_iter   = iter_q == iters_q - LenW'(1);
          slot.capture     = pos_q == iter_q + LenW'(2);
        end else if (pos_q == words_q) begin
          slot.close       = 1'b1;
          slot.close_first = iter_q == '0;
          slot.close_final = iter_q == iters_q - LenW'(1);
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state_q <= GEN_IDLE;
      count_q <= '0;
      iter_q  <= '0;
      pos_q   <= '0;
    end else begin
      unique case (state_q)
        GEN_IDLE: begin
          if (accept) begin
            state_q <= GEN_PRO;
            count_q <= '0;
          end
        end
        GEN_PRO: begin
          count_q <= count_q + GenCountW'(1);
          if (count_q == GenCountW'(FirstIterGap - 1)) begin
            state_q <= GEN_ITER;
            iter_q  <= '0;
            pos_q   <= '0;
          end
        end
        GEN_ITER: begin
          if (last_close) begin
            state_q <= GEN_WAIT;
            count_q <= '0;
          end else if (iter_end) begin
            iter_q <= iter_q + LenW'(1);
            pos_q  <= '0;
          end else begin
            pos_q <= pos_q + LenW'(1);
          end
        end
        GEN_WAIT: begin
          count_q <= count_q + GenCountW'(1);
          if (count_q == GenCountW'(StepGap - 3)) state_q <= GEN_IDLE;
        end
        default: state_q <= GEN_IDLE;
      endcase
    end
  end

  // DRAIN AND SHORT STEPS
  assign step_stream = (ctl.step.mont0.en && ctl.step.mont0.dst == DstStream) ||
      (ctl.step.mont1.en && ctl.step.mont1.dst == DstStream);

  // A step with fewer words per iteration than the step whose output pass
  // still runs would start its own pass, or read T, before that pass ends.
  assign step_short = unit_busy != '0 && step_words < words_q;

  // The next step waits for a plain product or a product sent to the stream
  // to leave, because the stream can stall that output pass while it still
  // reads T.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) drain_q <= 1'b0;
    else if (accept) drain_q <= step_plain || step_stream;
    else if (state_q == GEN_IDLE && unit_busy == '0) drain_q <= 1'b0;
  end

  // Stream reads are issued StreamStage cycles after the slot.
  /* verilator lint_off UNUSEDSIGNAL */  // only the read fields are used here
  slot_t slot_delay_q[1:StreamStage];
  /* verilator lint_on UNUSEDSIGNAL */
  logic stream_read;
  logic [WidxW-1:0] stream_addr;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int k = 1; k <= StreamStage; k++) slot_delay_q[k] <= '0;
    end else begin
      slot_delay_q[1] <= slot;
      for (int k = 2; k <= StreamStage; k++) slot_delay_q[k] <= slot_delay_q[k-1];
    end
  end

  assign stream_read = slot_delay_q[StreamStage].stream;
  assign stream_addr = slot_delay_q[StreamStage].word;

  // CLEAR
  // Neither abort nor a second clear pulse ends a clear early. From its
  // second cycle on, every register file also reads word 0, which is zero
  // by then, so no read register keeps an operand word.
  logic [WidxW-1:0] clear_addr_q;
  logic clear_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_active_q <= 1'b0;
      clear_addr_q   <= '0;
    end else if (clear_start) begin
      clear_active_q <= 1'b1;
      clear_addr_q   <= '0;
    end else if (clear_active_q) begin
      clear_addr_q <= clear_addr_q + WidxW'(1);
      if (clear_addr_q == '1) clear_active_q <= 1'b0;
    end
  end

  assign clear_read = clear_active_q && clear_addr_q != '0;

  // MOVER PORT
  logic mover_write, mover_read;

  assign buf_port.gnt = buf_port.req && idle;
  assign mover_write  = buf_port.gnt && buf_port.we;
  assign mover_read   = buf_port.gnt && !buf_port.we;

  // OUTPUT ROUTING
  logic [Units-1:0] out_valid, out_ready, out_stream;
  logic [WordW-1:0] out_data[Units];
  logic [WidxW-1:0] out_addr[Units];
  logic [2:0] out_dst[Units];

  always_comb begin
    for (int u = 0; u < Units; u++) out_stream[u] = out_valid[u] && out_dst[u] == DstStream;
    out_ready[0] = out_dst[0] == DstStream ? ctl.stream_ready : 1'b1;
    out_ready[1] = out_dst[1] == DstStream ? ctl.stream_ready && !out_stream[0] : 1'b1;
  end

  assign ctl.stream_valid = |out_stream;
  assign ctl.stream_data  = out_stream[0] ? out_data[0] : out_data[1];

  // OPERAND FILE
  logic [Regions-1:0] region_we, region_re, bypass_q;
  logic [WidxW-1:0] region_waddr[Regions], region_raddr[Regions];
  logic [WordW-1:0] region_wdata[Regions], region_rdata[Regions], bypass_data_q[Regions];
  logic [WordW-1:0] region_word[Regions];
  logic n_we, n_re;
  logic [WidxW-1:0] n_waddr, n_raddr;
  logic [WordW-1:0] n_wdata, n_rdata;
  logic [WordW-1:0] n0_q;

  always_comb begin
    for (int r = 0; r < Regions; r++) begin
      region_we[r]    = 1'b0;
      region_waddr[r] = buf_port.addr;
      region_wdata[r] = buf_port.wdata;
      if (clear_active_q) begin
        region_we[r]    = 1'b1;
        region_waddr[r] = clear_addr_q;
        region_wdata[r] = '0;
      end else if (mover_write && buf_port.sel == 3'(r)) begin
        region_we[r] = 1'b1;
      end else begin
        for (int u = Units - 1; u >= 0; u--) begin
          if (out_valid[u] && out_dst[u] == 3'(r)) begin
            region_we[r]    = 1'b1;
            region_waddr[r] = out_addr[u];
            region_wdata[r] = out_data[u];
          end
        end
      end
      region_re[r] = (mover_read && buf_port.sel == 3'(r)) || clear_read ||
          (stream_read && (step_q.p_region == 2'(r) || step_q.q_region == 2'(r)));
      region_raddr[r] = mover_read ? buf_port.addr : clear_active_q ? '0 : stream_addr;
    end
  end

  for (genvar r = 0; r < Regions; r++) begin : g_region
    rpk_rf_1r1w u_region (
        .clk  (clk),
        .we   (region_we[r]),
        .waddr(region_waddr[r]),
        .wdata(region_wdata[r]),
        .re   (region_re[r]),
        .raddr(region_raddr[r]),
        .rdata(region_rdata[r])
    );
  end

  // A stream word written by an output pass in the cycle it is read comes
  // through the bypass, because the register file returns the old word.
  always_ff @(posedge clk) begin
    for (int r = 0; r < Regions; r++) begin
      bypass_q[r]      <= region_we[r] && region_re[r] && region_waddr[r] == region_raddr[r];
      bypass_data_q[r] <= region_wdata[r];
    end
  end

  always_comb begin
    for (int r = 0; r < Regions; r++) begin
      region_word[r] = bypass_q[r] ? bypass_data_q[r] : region_rdata[r];
    end
  end

  assign n_we = clear_active_q || (mover_write && buf_port.sel == PairSelN);
  assign n_waddr = clear_active_q ? clear_addr_q : buf_port.addr;
  assign n_wdata = clear_active_q ? '0 : buf_port.wdata;
  assign n_re = stream_read || clear_read || (mover_read && buf_port.sel == PairSelN);
  assign n_raddr = mover_read ? buf_port.addr : clear_active_q ? '0 : stream_addr;

  rpk_rf_1r1w u_modulus (
      .clk  (clk),
      .we   (n_we),
      .waddr(n_waddr),
      .wdata(n_wdata),
      .re   (n_re),
      .raddr(n_raddr),
      .rdata(n_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) n0_q <= '0;
    else if (clear_active_q) n0_q <= '0;
    else if (mover_write && buf_port.sel == PairSelN0) n0_q <= buf_port.wdata;
  end

  // MOVER READ DATA
  logic read_q, rvalid_q;
  logic [2:0] read_sel_q;
  logic [WordW-1:0] read_n0_q, rdata_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q   <= 1'b0;
      rvalid_q <= 1'b0;
    end else begin
      read_q   <= mover_read;
      rvalid_q <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    read_sel_q <= buf_port.sel;
    read_n0_q  <= n0_q;
    // A read granted with the clear pulse still returns its word.
    if (read_q) begin
      if (read_sel_q <= SelRegionMax) rdata_q <= region_rdata[read_sel_q[1:0]];
      else if (read_sel_q == PairSelN) rdata_q <= n_rdata;
      else if (read_sel_q == PairSelN0) rdata_q <= read_n0_q;
      else rdata_q <= '0;
    end else if (clear_active_q) begin
      rdata_q <= '0;
    end
  end

  assign buf_port.rvalid = rvalid_q;
  assign buf_port.rdata  = rdata_q;

  // MULTIPLIERS
  mont_cfg_t unit_cfg[Units];
  logic [WordW-1:0] p_word, q_word;

  assign unit_cfg[0] = step_q.mont0;
  assign unit_cfg[1] = step_q.mont1;
  assign p_word = region_word[step_q.p_region];
  assign q_word = region_word[step_q.q_region];

  for (genvar u = 0; u < Units; u++) begin : g_unit
    slot_t unit_slot;

    assign unit_start[u] = accept && (u == 0 ? ctl.step.mont0.en : ctl.step.mont1.en);
    assign unit_slot = unit_cfg[u].en ? slot : '0;

    // The A source is a tied port rather than a parameter, so that one
    // layout of rpk_mont serves both instances.
    rpk_mont u_mont (
        .clk         (mont_clk[u]),
        .rst_n       (rst_n),
        .a_from_q    (1'(u)),
        .flush       (flush),
        .start       (unit_start[u]),
        .cfg         (unit_cfg[u]),
        .len_a       (step_q.len_a),
        .len_b       (step_q.len_b),
        .words       (words_q),
        .slot        (unit_slot),
        .p_word      (p_word),
        .q_word      (q_word),
        .n_word      (n_rdata),
        .n0_prime    (n0_q),
        .clear_we    (clear_active_q),
        .clear_addr  (clear_addr_q),
        .out_valid   (out_valid[u]),
        .out_ready   (out_ready[u]),
        .out_data    (out_data[u]),
        .out_addr    (out_addr[u]),
        .out_dst     (out_dst[u]),
        .busy        (unit_busy[u]),
        .product_done(unit_done[u])
    );
  end

  // STATUS
  assign ctl.idle = idle;
  assign ctl.clearing = clear_active_q;
  // Busy already covers the accepting cycle, because a clock gate enabled
  // from it must let the instance see its own start.
  assign ctl.busy = unit_busy | unit_start;
  assign ctl.product_done = unit_done;

endmodule
