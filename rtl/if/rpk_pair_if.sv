// Step control of the Montgomery pair.
interface rpk_pair_if;
  import rpk_pkg::*;

  // step issue
  pair_step_t             step;
  logic                   step_valid;
  logic                   step_ready;

  // result stream of a plain product sent to DstStream
  logic                   stream_valid;
  logic                   stream_ready;
  logic       [WordW-1:0] stream_data;

  // flush and clear
  logic                   abort;  // pulse, drops every step and output pass
  logic                   clear;  // pulse while idle, zeroes every region, N, n0', T and T-N

  // status
  logic                   idle;  // no step, output pass or clear running
  logic                   clearing;  // a clear runs, which no abort cuts short
  logic       [      1:0] busy;  // per instance, until its output pass ends
  logic       [      1:0] product_done;  // pulse per finished product

  modport seq(
      output step, step_valid, stream_ready, abort, clear,
      input step_ready, stream_valid, stream_data, idle, clearing, busy, product_done
  );
  modport pair(
      input step, step_valid, stream_ready, abort, clear,
      output step_ready, stream_valid, stream_data, idle, clearing, busy, product_done
  );
  modport monitor(
      input step, step_valid, step_ready, stream_valid, stream_ready, stream_data, abort, clear,
      input idle, clearing, busy, product_done
  );
endinterface
