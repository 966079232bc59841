module rpk_km_model
  import rpk_pkg::*;
  import rpk_tb_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  longint unsigned             cycle,
    input  logic                        km_req,
    output logic                        km_valid,
    output logic            [WordW-1:0] km_data,
    output logic                        km_last,
    input  logic                        km_ready
);

  /* verilator lint_off BLKSEQ */  // model state is updated in order inside one clocked process
  /* verilator lint_off PROCASSINIT */  // models are not reset with the DUT and start from declared values

  logic            [WordW-1:0] stream                                                    [$];
  int                          last_index = -1;
  int                          next_index = 0;
  int unsigned                 rate = 100;  // percent of cycles that offer the next word
  /* verilator lint_off UNUSEDSIGNAL */  // passed by reference, which lint does not follow
  longint unsigned             rng_state = 64'h4b4d_0000;
  /* verilator lint_on UNUSEDSIGNAL */

  logic            [WordW-1:0] words_taken                                               [$];
  int unsigned                 streams_dropped = 0;
  int unsigned                 error_count = 0;

  logic                        valid = 0;
  logic            [WordW-1:0] data = '0;
  logic                        last = 0;
  logic                        req_seen = 0;
  logic                        rst_seen = 1;  // rst_n at the previous edge

  function automatic void model_error(string msg);
    error_count++;
    $display("ERROR: key manager model: %s (cycle %0d)", msg, cycle);
  endfunction

  function automatic void set_seed(int unsigned seed);
    rng_state = stream_seed(seed, 64'h4b4d_0000);
  endfunction

  function automatic void set_rate(int percent);
    if (percent < 1 || percent > 100) begin
      model_error($sformatf("set_rate(%0d) needs 1 to 100", percent));
      return;
    end
    rate = percent;
  endfunction

  // Replaces any stream not yet sent. km_last goes on word last_at, so a
  // value outside the stream never raises it.
  function automatic void load_stream(bit [63:0] words[$], int last_at);
    stream.delete();
    foreach (words[i]) stream.push_back(words[i]);
    last_index = last_at;
    next_index = 0;
    valid      = 0;
  endfunction

  function automatic bit stream_done();
    return stream.size() == 0 && !valid;
  endfunction

  function automatic void clear_log();
    words_taken.delete();
    streams_dropped = 0;
  endfunction

  always @(posedge clk) begin
    // A flop clears at the first edge of a synchronous reset, so the check
    // starts at the second
    if (!rst_n && !rst_seen && (km_req || km_ready)) model_error("km_req or km_ready high in reset");
    rst_seen = rst_n;

    if (rst_n && valid && km_ready) begin
      if (!km_req) model_error("word taken with km_req low");
      words_taken.push_back(data);
      valid = 0;
    end

    if (req_seen && !km_req) begin
      if (valid || stream.size() != 0) streams_dropped++;
      stream.delete();
      valid = 0;
    end else if (!valid && km_req && stream.size() != 0 && (rate == 100 || (splitmix_next(
            rng_state
        ) % 100) < 64'(rate))) begin
      data  = stream.pop_front();
      last  = (next_index == last_index);
      valid = 1;
      next_index++;
    end
    req_seen = km_req;

    km_valid <= valid;
    km_data  <= data;
    km_last  <= valid && last;
  end

endmodule
