// Job hand-over from the host to the sequencer.
interface rpk_job_if;
  import rpk_pkg::*;

  job_t                 params;
  logic    [CountW-1:0] trng_timeout;  // cycles a routine waits for one TRNG word, 0 forever
  logic                 start;  // pulse, only while idle is high
  logic                 abort;  // level, held until done
  logic                 idle;
  logic                 done;  // pulse
  status_e              status;  // valid with done
  logic    [CountW-1:0] products0;  // valid with done
  logic    [CountW-1:0] products1;

  modport host(
      output params, trng_timeout, start, abort,
      input idle, done, status, products0, products1
  );
  modport seq(
      input params, trng_timeout, start, abort,
      output idle, done, status, products0, products1
  );
  modport monitor(
      input params, trng_timeout, start, abort, idle, done, status, products0, products1
  );
endinterface
