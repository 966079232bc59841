// Sweep requests from the host to the scratchpad.
interface rpk_sweep_if;
  import rpk_pkg::*;

  logic               req;  // pulse, only while busy is low
  sweep_e             kind;
  logic   [SlotW-1:0] slot;
  logic               busy;  // a requested sweep or the reset sweep runs
  logic               boot_done;  // the reset sweep has ended

  modport host(output req, kind, slot, input busy, boot_done);
  modport spad(input req, kind, slot, output busy, boot_done);
  modport monitor(input req, kind, slot, busy, boot_done);
endinterface
