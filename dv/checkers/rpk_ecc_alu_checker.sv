// Protocol, order and latency checks on the field ALU of the elliptic-curve engine.
module rpk_ecc_alu_checker
  import rpk_pkg::*;
  import rpk_ecc_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input curve_e                      curve,
    input logic         [    LenW-1:0] words,
    input ecc_alu_cmd_t                cmd,
    input logic                        valid,
    input logic                        ready,
    input logic                        done,
    input logic                        flag,
    input logic                        busy,
    input logic                        scalar_valid,
    input logic                        abort,
    input logic                        clear,
    input logic                        clearing,
    input logic                        rd_en,
    input logic         [    RegW-1:0] rd_reg_a,
    input logic         [    RegW-1:0] rd_reg_b,
    input logic         [RegWordW-1:0] rd_word,
    input logic                        wr_en,
    input logic         [    RegW-1:0] wr_reg,
    input logic         [RegWordW-1:0] wr_word
);

  localparam int unsigned Depth = 8;
  localparam int unsigned PtrW = 3;

  // FIXED FIGURES
  // Read beats, write beats and cycles from the accepting cycle to done.
  function automatic int read_beats(input ecc_alu_op_e op, input int s);
    unique case (op)
      ALU_ADDC:  return s + 1;
      ALU_KLOAD: return s + 2;
      default:   return s;
    endcase
  endfunction

  function automatic int reads_of(input ecc_alu_op_e op, input int s);
    return (op inside {ALU_CONST, ALU_WORD}) ? 0 : read_beats(op, s);
  endfunction

  function automatic int writes_of(input ecc_alu_op_e op, input int s);
    unique case (op)
      ALU_ADD, ALU_SUB, ALU_MOVE, ALU_CONST, ALU_WORD: return s;
      ALU_ADDC: return s + 2;
      ALU_SWAP: return 2 * s;
      default: return 0;
    endcase
  endfunction

  function automatic int latency_of(input ecc_alu_op_e op, input int s);
    int slots;
    slots = (writes_of(op, s) == 0) ? 1 : writes_of(op, s);
    return read_beats(op, s) + slots + int'(RfReadLat) + 3;
  endfunction

  function automatic int scalars_of(input ecc_alu_op_e op, input int s);
    return (op == ALU_KLOAD) ? s + 2 : 0;
  endfunction

  // COMMANDS IN FLIGHT
  // Every read, write and scalar word goes to the oldest command that still
  // expects one, in the order its register and word must follow.
  typedef struct packed {
    ecc_alu_cmd_t cmd;
    logic [31:0]  accepted;
    logic [7:0]   reads;
    logic [7:0]   writes;
    logic [7:0]   scalars;
  } entry_t;

  entry_t            entries[Depth];
  logic   [PtrW-1:0] head;
  logic   [  PtrW:0] count;
  logic   [    31:0] cycle;
  logic              accept;
  int                s;

  assign accept = valid && ready;
  assign s      = int'(words);

  // Oldest entry still owed a read, a write or a scalar word
  function automatic int owed(input int kind);
    for (int k = 0; k < int'(count); k++) begin
      entry_t e;
      e = entries[(int'(head)+k)%Depth];
      unique case (kind)
        0: if (int'(e.reads) < reads_of(e.cmd.op, s)) return k;
        1: if (int'(e.writes) < writes_of(e.cmd.op, s)) return k;
        default: if (int'(e.scalars) < scalars_of(e.cmd.op, s)) return k;
      endcase
    end
    return -1;
  endfunction

  int     read_owner;
  int     write_owner;
  int     scalar_owner;
  entry_t read_entry;
  entry_t write_entry;
  entry_t oldest;

  logic   stray_read;
  logic   bad_read;
  logic   stray_write;
  logic   bad_write;
  logic   stray_scalar;
  logic   stray_done;
  logic   late_done;
  logic   early_done;
  logic   short_done;
  logic   overflow;

  always_comb begin
    read_owner   = owed(0);
    write_owner  = owed(1);
    scalar_owner = owed(2);
    read_entry   = entries[(int'(head)+((read_owner<0)?0 : read_owner))%Depth];
    write_entry  = entries[(int'(head)+((write_owner<0)?0 : write_owner))%Depth];
    oldest       = entries[head];

    stray_read   = rd_en && read_owner < 0;
    bad_read     = 1'b0;
    if (rd_en && read_owner >= 0) begin
      bad_read = rd_reg_a != read_entry.cmd.a || int'(rd_word) != int'(read_entry.reads);
      if (read_entry.cmd.op inside {ALU_ADD, ALU_SUB, ALU_ADDC, ALU_SWAP, ALU_EQ})
        bad_read = bad_read || rd_reg_b != read_entry.cmd.b;
    end

    stray_write = wr_en && write_owner < 0;
    bad_write   = 1'b0;
    if (wr_en && write_owner >= 0) begin
      if (write_entry.cmd.op == ALU_SWAP) begin
        if (int'(write_entry.writes) < s)
          bad_write = wr_reg != write_entry.cmd.a || int'(wr_word) != int'(write_entry.writes);
        else
          bad_write = wr_reg != write_entry.cmd.b || int'(wr_word) != int'(write_entry.writes) - s;
      end else begin
        bad_write = wr_reg != write_entry.cmd.dst || int'(wr_word) != int'(write_entry.writes);
      end
    end

    stray_scalar = scalar_valid && scalar_owner < 0;

    stray_done = done && count == '0;
    early_done = done && count != '0 &&
        int'(cycle - oldest.accepted) != latency_of(oldest.cmd.op, s);
    late_done = !done && count != '0 &&
        int'(cycle - oldest.accepted) >= latency_of(oldest.cmd.op, s);
    short_done = done && count != '0 &&
        (int'(oldest.reads) != reads_of(oldest.cmd.op, s) || int'(oldest.writes) !=
         writes_of(oldest.cmd.op, s) || int'(oldest.scalars) != scalars_of(oldest.cmd.op, s));
    overflow = accept && int'(count) == Depth;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
      head  <= '0;
      count <= '0;
    end else begin
      cycle <= cycle + 32'd1;
      if (abort || clear) begin
        head  <= '0;
        count <= '0;
      end else begin
        if (rd_en && read_owner >= 0)
          entries[(int'(head)+read_owner)%Depth].reads <= read_entry.reads + 8'd1;
        if (wr_en && write_owner >= 0)
          entries[(int'(head)+write_owner)%Depth].writes <= write_entry.writes + 8'd1;
        if (scalar_valid && scalar_owner >= 0)
          entries[(int'(head) + scalar_owner) % Depth].scalars <=
              entries[(int'(head) + scalar_owner) % Depth].scalars + 8'd1;
        if (accept && !overflow) begin
          entries[(int'(head)+int'(count))%Depth] <= '{
              cmd: cmd,
              accepted: cycle,
              reads: 8'd0,
              writes: 8'd0,
              scalars: 8'd0
          };
        end
        if (done && count != '0) head <= head + PtrW'(1);
        count <= count + (PtrW + 1)'(accept && !overflow) - (PtrW + 1)'(done && count != '0);
      end
    end
  end

  // COMMAND HANDSHAKE
  // The sequencer withdraws a waiting command in the cycle of its abort.
  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && !ready && !abort && !clear |=> abort || clear || (valid && $stable(
      cmd
  )))
  else $error("ecc alu command dropped or changed before it was taken");

  a_cmd_legal :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> cmd.op <= ALU_KLOAD)
  else $error("ecc alu illegal command %p", cmd);

  a_job_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> curve inside {CURVE_P256, CURVE_P384, CURVE_ED25519} &&
          words >= LenW'(1) && words <= LenW'(EccMaxWords))
  else $error("ecc alu command with curve %0d and s = %0d", curve, words);

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy && $past(
      rst_n
  ) |-> $stable(
      curve
  ) && $stable(
      words
  ))
  else $error("ecc alu curve or s changed during a command");

  a_ready_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> !abort && !clear && !clearing)
  else $error("ecc alu ready during abort or clear");

  a_busy_count :
  assert property (@(posedge clk) disable iff (!rst_n) busy == (count != '0))
  else $error("ecc alu busy does not follow its commands");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow)
  else $error("ecc alu more than %0d commands in flight", Depth);

  // DONE ORDER AND LATENCY
  a_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_done)
  else $error("ecc alu done without a command");

  a_done_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) !early_done && !late_done)
  else
    $error(
        "ecc alu done of %s off its fixed latency %0d",
        oldest.cmd.op.name(),
        latency_of(
            oldest.cmd.op, s
        )
    );

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n) !short_done)
  else $error("ecc alu done before every read, write or scalar word of its command");

  a_flag_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) flag |-> done)
  else $error("ecc alu flag without done");

  // REGISTER FILE PORT
  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_read && !bad_read)
  else $error("ecc alu read outside a command or out of order");

  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_write && !bad_write)
  else $error("ecc alu write outside a command or out of order");

  a_scalar_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_scalar)
  else $error("ecc alu scalar word outside KLOAD");

  // ABORT AND CLEAR
  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort |=> !busy && !done && !wr_en && !rd_en && !scalar_valid)
  else $error("ecc alu still active after abort");

  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !busy || abort)
  else $error("ecc alu clear during a command");

  // The first sample after reset expects clearing at its reset value,
  // because the reset edge samples clear before it is reset and the unit
  // clock may stay off from that edge until Q_EXIT. From the second reset
  // edge on, clear comes from reset state and must be low.
  /* verilator lint_off PROCASSINIT */  // low from power-up, before any edge
  logic reset_seen_q = 1'b0;  // the previous sample was in reset
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_seen_q <= !rst_n;

  a_clearing_follows :
  assert property (@(posedge clk) disable iff (!rst_n) clearing == $past(rst_n && clear))
  else $error("ecc alu clearing does not follow clear");

  a_clear_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen_q |-> !clear)
  else $error("ecc alu clear high in reset");

endmodule

bind rpk_ecc_alu rpk_ecc_alu_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .curve       (ctl.curve),
    .words       (ctl.words),
    .cmd         (ctl.cmd),
    .valid       (ctl.valid),
    .ready       (ctl.ready),
    .done        (ctl.done),
    .flag        (ctl.flag),
    .busy        (ctl.busy),
    .scalar_valid(ctl.scalar_valid),
    .abort       (ctl.abort),
    .clear       (ctl.clear),
    .clearing    (ctl.clearing),
    .rd_en       (rf_port.rd_en),
    .rd_reg_a    (rf_port.rd_reg_a),
    .rd_reg_b    (rf_port.rd_reg_b),
    .rd_word     (rf_port.rd_word),
    .wr_en       (rf_port.wr_en),
    .wr_reg      (rf_port.wr_reg),
    .wr_word     (rf_port.wr_word)
);
