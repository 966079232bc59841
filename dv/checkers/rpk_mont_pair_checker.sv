// Handshake and ordering rules at the ports of the Montgomery pair.
module rpk_mont_pair_checker
  import rpk_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input pair_step_t             step,
    input logic                   step_valid,
    input logic                   step_ready,
    input logic                   stream_valid,
    input logic                   stream_ready,
    input logic       [WordW-1:0] stream_data,
    input logic                   abort,
    input logic                   clear,
    input logic                   idle,
    input logic                   clearing,
    input logic       [      1:0] busy,
    input logic       [      1:0] product_done,
    input logic                   req,
    input logic                   gnt,
    input logic                   we,
    input logic       [      2:0] sel,
    input logic                   rvalid,
    input logic       [      3:0] region_re,
    input logic       [WidxW-1:0] stream_addr,
    input logic                   stream_read,
    input logic       [      1:0] pass_active,
    input logic       [      5:0] pass_dst,      // two 3-bit destinations
    input logic       [     15:0] pass_written,  // two 8-bit counts of words written
    input logic       [     15:0] pass_count,
    input logic       [      1:0] pass_write
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // STEP HANDSHAKE
  // A step request may also be dropped together with the abort pulse, which
  // the pair never accepts a step in.
  step_held :
  assert property (step_valid && !step_ready && !abort |=> abort || step_valid && $stable(step));
  ready_not_in_abort :
  assert property (step_ready |-> !abort);
  ready_means_engines :
  assert property (step_valid && step_ready |-> step.mont0.en || step.mont1.en);
  same_mode :
  assert property (step_valid && step_ready && step.mont0.en && step.mont1.en |->
                   step.mont0.plain == step.mont1.plain);

  distinct_destinations :
  assert property (step_valid && step_ready && step.mont0.en && step.mont1.en |->
                   step.mont0.dst != step.mont1.dst);
  region_product_fits_0 :
  assert property (step_valid && step_ready && step.mont0.en && step.mont0.plain &&
                   step.mont0.dst != DstStream |->
                   int'(step.len_a) + int'(step.len_b) <= int'(MaxWords));
  region_product_fits_1 :
  assert property (step_valid && step_ready && step.mont1.en && step.mont1.plain &&
                   step.mont1.dst != DstStream |->
                   int'(step.len_a) + int'(step.len_b) <= int'(MaxWords));
  step_lengths :
  assert property (step_valid && step_ready |-> step.len_a != '0 && step.len_a <= LenW'(MaxWords));
  plain_b_length :
  assert property (step_valid && step_ready && (step.mont0.en && step.mont0.plain ||
                   step.mont1.en && step.mont1.plain) |->
                   step.len_b != '0 && step.len_b <= LenW'(MaxWords / 2));

  // STREAM HANDSHAKE
  // A clear drops a waiting stream word as an abort does.
  stream_held :
  assert property (stream_valid && !stream_ready && !abort && !clear |=> stream_valid && $stable(
      stream_data
  ));

  // MOVER PORT
  grant_needs_request :
  assert property (gnt |-> req && idle);
  grant_known_select :
  assert property (gnt |-> sel <= PairSelN0);
  read_returns :
  assert property (gnt && !we |-> ##PortReadLat rvalid);
  read_only_after_grant :
  assert property (rvalid |-> $past(gnt && !we, PortReadLat));

  // CLEAR
  // A clear lasts MaxWords cycles from the cycle after its pulse, and no
  // abort or second pulse changes that.
  logic [LenW-1:0] clear_left;

  always_ff @(posedge clk) begin
    if (!rst_n) clear_left <= '0;
    else if (clear && clear_left == '0) clear_left <= LenW'(MaxWords);
    else if (clear_left != '0) clear_left <= clear_left - LenW'(1);
  end

  clearing_length :
  assert property (clearing == (clear_left != '0));
  clearing_not_idle :
  assert property (clearing |-> !idle && !step_ready);

  // STATUS
  done_while_busy_0 :
  assert property (product_done[0] |-> $past(busy[0]));
  done_while_busy_1 :
  assert property (product_done[1] |-> $past(busy[1]));
  idle_not_busy :
  assert property (idle && !(step_valid && step_ready) |-> busy == '0);
  busy_from_accept_0 :
  assert property (step_valid && step_ready && step.mont0.en |-> busy[0]);
  busy_from_accept_1 :
  assert property (step_valid && step_ready && step.mont1.en |-> busy[1]);

  // OUTPUT WRITES
  one_writer_per_region :
  assert property (pass_write == 2'b11 |-> pass_dst[2:0] != pass_dst[5:3]);

  // BYPASS ORDER
  // A stream read never reaches a word that an output pass has still to write,
  // except the word written in that very cycle.
  always_ff @(posedge clk) begin
    if (rst_n && !abort && stream_read) begin
      for (int u = 0; u < 2; u++) begin
        for (int r = 0; r < 4; r++) begin
          if (pass_active[u] && pass_dst[3*u+:3] == 3'(r) && region_re[r] &&
              8'(stream_addr) < pass_count[8*u+:8]) begin
            assert (8'(stream_addr) < pass_written[8*u+:8] ||
                    (8'(stream_addr) == pass_written[8*u+:8] && pass_write[u]))
            else $error("stream read of region %0d word %0d before its write", r, stream_addr);
          end
        end
      end
    end
  end

endmodule
