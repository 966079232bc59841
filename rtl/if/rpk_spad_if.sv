// Word port into the scratchpad, one request per cycle, reads in order.
interface rpk_spad_if #(
    parameter int unsigned Aw = rpk_pkg::SpadAw
);
  import rpk_pkg::*;

  logic             req;
  logic             gnt;  // request taken this cycle
  logic             we;
  logic [   Aw-1:0] addr;
  logic [WordW-1:0] wdata;
  logic             rvalid;  // PortReadLat cycles after a granted read
  logic [WordW-1:0] rdata;

  modport requester(output req, we, addr, wdata, input gnt, rvalid, rdata);
  modport responder(input req, we, addr, wdata, output gnt, rvalid, rdata);
  modport monitor(input req, gnt, we, addr, wdata, rvalid, rdata);
endinterface
