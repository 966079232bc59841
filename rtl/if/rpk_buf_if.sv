// Word port into a unit's own buffers, used by the sequencer's mover.
interface rpk_buf_if;
  import rpk_pkg::*;

  logic             req;
  logic             gnt;  // request taken this cycle
  logic             we;
  logic [      2:0] sel;  // buffer or register
  logic [WidxW-1:0] addr;
  logic [WordW-1:0] wdata;
  logic             rvalid;  // PortReadLat cycles after a granted read
  logic [WordW-1:0] rdata;

  modport requester(output req, we, sel, addr, wdata, input gnt, rvalid, rdata);
  modport responder(input req, we, sel, addr, wdata, output gnt, rvalid, rdata);
  modport monitor(input req, gnt, we, sel, addr, wdata, rvalid, rdata);
endinterface
