module rpk_trng_model
  import rpk_pkg::*;
  import rpk_tb_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  longint unsigned             cycle,
    output logic                        trng_valid,
    output logic            [WordW-1:0] trng_data,
    input  logic                        trng_ready
);

  /* verilator lint_off BLKSEQ */  // model state is updated in order inside one clocked process
  /* verilator lint_off PROCASSINIT */  // models are not reset with the DUT and start from declared values

  bit                          starve = 0;
  int unsigned                 rate = 100;  // percent of idle cycles that offer a word
  /* verilator lint_off UNUSEDSIGNAL */  // passed by reference, which lint does not follow
  longint unsigned             rng_state = 64'h5452_4e47;
  /* verilator lint_on UNUSEDSIGNAL */

  logic            [WordW-1:0] words_taken                                             [$];
  int unsigned                 error_count = 0;

  logic                        valid = 0;
  logic            [WordW-1:0] data = '0;
  longint unsigned             offer_cycle = 0;  // 0 when no offer is planned

  function automatic void model_error(string msg);
    error_count++;
    $display("ERROR: trng model: %s (cycle %0d)", msg, cycle);
  endfunction

  function automatic void set_seed(int unsigned seed);
    rng_state = stream_seed(seed, 64'h5452_4e47);
  endfunction

  // A word already offered stays valid until taken
  function automatic void set_starve(bit on);
    starve = on;
  endfunction

  function automatic void set_rate(int percent);
    if (percent < 1 || percent > 100) begin
      model_error($sformatf("set_rate(%0d) needs 1 to 100", percent));
      return;
    end
    rate = percent;
  endfunction

  // One word with trng_valid first high in cycle `at`, also while starved
  function automatic void offer_at(longint unsigned at);
    if (valid) model_error($sformatf("offer_at(%0d) while a word is already offered", at));
    offer_cycle = at;
  endfunction

  function automatic void clear_log();
    words_taken.delete();
  endfunction

  always @(posedge clk) begin
    if (!rst_n && trng_ready) model_error("trng_ready high in reset");

    if (rst_n && valid && trng_ready) begin
      words_taken.push_back(data);
      valid = 0;
    end

    // trng_valid follows one edge later, in cycle + 1
    if (!valid && offer_cycle != 0 && cycle + 1 >= offer_cycle) begin
      data = splitmix_next(rng_state);
      valid = 1;
      offer_cycle = 0;
    end

    if (!valid && !starve && (rate == 100 || (splitmix_next(rng_state) % 100) < 64'(rate))) begin
      data  = splitmix_next(rng_state);
      valid = 1;
    end

    trng_valid <= valid;
    trng_data  <= data;
  end

endmodule
