// Command port of the DMA, driven by the host.
interface rpk_dma_if;
  import rpk_pkg::*;

  dma_cmd_t         cmd;
  logic             cmd_valid;
  logic             cmd_ready;

  logic             desc_valid;  // pulse with the whole descriptor
  logic     [511:0] desc_data;

  // one pulse per command, in command order
  logic             done;
  logic             err;  // SLVERR or DECERR seen by this command
  logic             err_write;
  logic     [  1:0] err_resp;

  logic             abort;  // level, held until idle
  logic             idle;  // no command queued and no AXI transaction open
  logic             record_issued;  // AWVALID of a RECORD command has been raised

  modport host(
      output cmd, cmd_valid, abort,
      input cmd_ready, desc_valid, desc_data, done, err, err_write, err_resp, idle, record_issued
  );
  modport dma(
      input cmd, cmd_valid, abort,
      output cmd_ready, desc_valid, desc_data, done, err, err_write, err_resp, idle, record_issued
  );
  modport monitor(
      input cmd, cmd_valid, cmd_ready, abort, desc_valid, desc_data, done, err, err_write,
      input err_resp, idle, record_issued
  );
endinterface
