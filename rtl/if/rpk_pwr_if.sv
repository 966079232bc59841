// Quiescence handshake between the host and power control.
interface rpk_pwr_if;
  logic hold;  // start no job: a quiescence request is pending or granted
  logic quiet;  // no job open, no DMA transaction, no sweep and no APB transfer
  logic work;  // an enabled ring has a descriptor waiting

  modport host(input hold, output quiet, work);
  modport pwr(output hold, input quiet, work);
  modport monitor(input hold, quiet, work);
endinterface
