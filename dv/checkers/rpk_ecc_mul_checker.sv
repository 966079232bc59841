// Command, stream-read and output rules of the elliptic-curve multipliers.
module rpk_ecc_mul_checker
  import rpk_pkg::*;
  import rpk_ecc_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic         [      LenW-1:0] words,
    input ecc_mul_cmd_t [           1:0] cmd,
    input logic         [           1:0] valid,
    input logic         [           1:0] ready,
    input logic         [           1:0] done,
    input logic         [           1:0] busy,
    input logic                          abort,
    input logic                          clear,
    input logic                          clearing,
    input logic         [           1:0] out_ready,  // of both rpk_mont instances
    input logic         [           1:0] rd_en,
    input logic         [    2*RegW-1:0] rd_reg_a,
    input logic         [    2*RegW-1:0] rd_reg_b,
    input logic         [2*RegWordW-1:0] rd_word,
    input logic         [           1:0] wr_en,
    input logic         [    2*RegW-1:0] wr_reg,
    input logic         [2*RegWordW-1:0] wr_word
);

  localparam int unsigned Units = 2;
  localparam int unsigned QueueDepth = 2;  // a command and the output pass before it

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [1:0] accept;
  logic flush;

  assign accept = valid & ready;
  assign flush  = abort || (clear && !clearing);

  // PORT RULES
  // The instances cannot wait, so their output ports must be tied ready.
  out_ready_tied :
  assert property (out_ready == 2'b11);
  ready_not_in_flush :
  assert property (ready != '0 |-> !abort && !clear && !clearing);
  words_in_range :
  assert property (accept != '0 |-> words != '0 && words < LenW'(RegWords));
  busy_from_accept_0 :
  assert property (accept[0] |-> busy[0]);
  busy_from_accept_1 :
  assert property (accept[1] |-> busy[1]);
  done_while_busy_0 :
  assert property (done[0] |-> $past(rst_n && busy[0]));
  done_while_busy_1 :
  assert property (done[1] |-> $past(rst_n && busy[1]));

  // CLEAR
  logic [LenW-1:0] clear_left;

  always_ff @(posedge clk) begin
    if (!rst_n) clear_left <= '0;
    else if (clear && clear_left == '0) clear_left <= LenW'(MaxWords);
    else if (clear_left != '0) clear_left <= clear_left - LenW'(1);
  end

  clearing_length :
  assert property (clearing == (clear_left != '0));

  // COMMAND BOOKKEEPING
  // Every accepted command gets a ticket in acceptance order. Its entry stays
  // in the queue of its instance until its output pass has written the last
  // word, and the stream reads of an instance belong to its newest command.
  typedef struct packed {
    logic [RegW-1:0] dst;
    logic            plain;
    logic [31:0]     ticket;
  } entry_t;

  entry_t queue[Units][QueueDepth];
  int unsigned queue_size[Units];
  logic [31:0] next_ticket;
  logic [31:0] newest_ticket[Units];
  int unsigned reads_seen[Units], reads_due[Units];
  logic [Units-1:0] plain_open;
  logic [Units-1:0] started;
  int unsigned written[Units];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int u = 0; u < Units; u++) begin
        queue_size[u] <= 0;
        reads_seen[u] <= 0;
        reads_due[u]  <= 0;
        written[u]    <= 0;
      end
      plain_open <= '0;
      started    <= '0;
      if (!rst_n) begin
        next_ticket   <= 0;
        newest_ticket <= '{default: 0};
      end
    end else begin
      for (int u = 0; u < Units; u++) begin
        automatic int unsigned size = queue_size[u];
        automatic int unsigned count;
        // output pass of the oldest entry
        if (wr_en[u]) begin
          count = queue[u][0].plain ? int'(words) + 1 : int'(words);
          assert (size != 0 && wr_reg[RegW*u+:RegW] == queue[u][0].dst &&
                  int'(wr_word[RegWordW*u+:RegWordW]) == written[u])
          else
            $error(
                "mont%0d wrote register %0d word %0d out of order",
                u,
                wr_reg[RegW*u+:RegW],
                wr_word[RegWordW*u+:RegWordW]
            );
          if (written[u] + 1 == count) begin
            written[u]  <= 0;
            queue[u][0] <= queue[u][1];
            size--;
          end else begin
            written[u] <= written[u] + 1;
          end
        end
        if (done[u]) plain_open[u] <= 1'b0;
        if (rd_en[u]) reads_seen[u] <= reads_seen[u] + 1;
        if (accept[u]) begin
          assert (size < QueueDepth)
          else $error("mont%0d accepted a command with %0d results pending", u, size);
          if (size < QueueDepth) begin
            queue[u][size] <= '{
                dst: cmd[u].dst,
                plain: cmd[u].op == MUL_PLAIN,
                ticket: next_ticket + 32'(u)
            };
          end
          size++;
          newest_ticket[u] <= next_ticket + 32'(u);
          reads_seen[u] <= 0;
          // two prologue words, then one pass of s words per outer iteration
          reads_due[u] <= 2 + int'(words) * (cmd[u].op == MUL_PLAIN ? 1 : int'(words));
          plain_open[u] <= cmd[u].op == MUL_PLAIN;
          started[u] <= 1'b1;
        end
        queue_size[u] <= size;
      end
      next_ticket <= next_ticket + 32'(Units);
    end
  end

  // READY MEANS READS ENDED
  // The sequencer frees the sources of a command, and may stream its
  // destination, from the cycle ready is high again. After a plain product
  // ready stays low until that output pass has ended.
  always_ff @(posedge clk) begin
    if (rst_n && !flush) begin
      for (int u = 0; u < Units; u++) begin
        if (ready[u] && started[u]) begin
          assert (reads_seen[u] == reads_due[u])
          else
            $error("mont%0d ready after %0d of %0d stream reads", u, reads_seen[u], reads_due[u]);
          assert (!plain_open[u])
          else $error("mont%0d ready before its plain product was written", u);
        end
      end
    end
  end

  // STREAM READS AFTER WRITES
  // A stream read of a register that an older command of either instance
  // still has to write must come no earlier than the cycle in which that
  // word is written, where the register file's bypass hands it over.
  always_ff @(posedge clk) begin
    if (rst_n && !flush) begin
      for (int v = 0; v < Units; v++) begin
        if (rd_en[v]) begin
          for (int u = 0; u < Units; u++) begin
            for (int e = 0; e < QueueDepth; e++) begin
              automatic entry_t entry = queue[u][e];
              automatic int unsigned count = entry.plain ? int'(words) + 1 : int'(words);
              automatic int unsigned word = int'(rd_word[RegWordW*v+:RegWordW]);
              automatic
              logic
              reads_it = rd_reg_a[RegW*v+:RegW] == entry.dst || rd_reg_b[RegW*v+:RegW] == entry.dst;
              if (e < queue_size[u] && entry.ticket < newest_ticket[v] && reads_it &&
                  word < count) begin
                assert (e == 0 && (word < written[u] || (word == written[u] && wr_en[u])))
                else
                  $error(
                      "mont%0d streams register %0d word %0d before mont%0d wrote it",
                      v,
                      entry.dst,
                      word,
                      u
                  );
              end
            end
          end
        end
      end
    end
  end

endmodule

bind rpk_ecc_mul rpk_ecc_mul_checker u_mul_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .words    (ctl.words),
    .cmd      (ctl.cmd),
    .valid    (ctl.valid),
    .ready    (ctl.ready),
    .done     (ctl.done),
    .busy     (ctl.busy),
    .abort    (ctl.abort),
    .clear    (ctl.clear),
    .clearing (ctl.clearing),
    .out_ready({g_unit[1].u_mont.out_ready, g_unit[0].u_mont.out_ready}),
    .rd_en    (rd_en),
    .rd_reg_a ({rd_reg_a[1], rd_reg_a[0]}),
    .rd_reg_b ({rd_reg_b[1], rd_reg_b[0]}),
    .rd_word  ({rd_word[1], rd_word[0]}),
    .wr_en    (wr_en),
    .wr_reg   ({wr_reg[1], wr_reg[0]}),
    .wr_word  ({wr_word[1], wr_word[0]})
);
