module rpk_axi_checker
  import rpk_pkg::*;
#(
    parameter int unsigned MaxReads  = 8,
    parameter int unsigned MaxWrites = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [AxiIdW-1:0] awid,
    input logic [ AxiAw-1:0] awaddr,
    input logic [       7:0] awlen,
    input logic [       2:0] awsize,
    input logic [       1:0] awburst,
    input logic              awlock,
    input logic [       3:0] awcache,
    input logic [       2:0] awprot,
    input logic              awvalid,
    input logic              awready,

    input logic [AxiDw-1:0] wdata,
    input logic [AxiSw-1:0] wstrb,
    input logic             wlast,
    input logic             wvalid,
    input logic             wready,

    input logic [AxiIdW-1:0] bid,
    input logic [       1:0] bresp,
    input logic              bvalid,
    input logic              bready,

    input logic [AxiIdW-1:0] arid,
    input logic [ AxiAw-1:0] araddr,
    input logic [       7:0] arlen,
    input logic [       2:0] arsize,
    input logic [       1:0] arburst,
    input logic              arlock,
    input logic [       3:0] arcache,
    input logic [       2:0] arprot,
    input logic              arvalid,
    input logic              arready,

    input logic [AxiIdW-1:0] rid,
    input logic [ AxiDw-1:0] rdata,
    input logic [       1:0] rresp,
    input logic              rlast,
    input logic              rvalid,
    input logic              rready
);

  /* verilator lint_off BLKSEQ */  // burst tracking is updated in order inside one clocked process
  /* verilator lint_off PROCASSINIT */  // counters start from their declared values before the first reset

  localparam logic [2:0] Size16 = 3'd4;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0010;

  int unsigned error_count = 0;
  longint unsigned cycle = 0;  // same count as the testbench's

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    error_count++;
    $display("ERROR: axi checker: %s (cycle %0d)", msg, cycle);
  endfunction

  function automatic logic crosses_page(logic [11:4] beat_in_page, logic [7:0] len);
    return 9'(beat_in_page) + 9'(len) > 9'd255;
  endfunction

  // OUTSTANDING COUNTS
  int unsigned reads_open = 0;
  int unsigned writes_open = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_open  <= 0;
      writes_open <= 0;
    end else begin
      reads_open  <= reads_open + 32'(arvalid && arready) - 32'(rvalid && rready && rlast);
      writes_open <= writes_open + 32'(awvalid && awready) - 32'(bvalid && bready);
    end
  end

  // W BURST TRACKING
  // W beats may run ahead of their AW. The length of the open W burst is
  // known once its AW has been accepted and no earlier W burst still waits
  // for one, and from then on WLAST is checked beat by beat. Bursts that
  // end before their AW arrives are compared when it does.
  int unsigned aw_lens[$];
  int unsigned early_bursts[$];
  int unsigned beat_in_burst = 0;
  logic len_known = 0;
  logic expect_last = 0;

  always @(posedge clk) begin
    int unsigned beats;
    if (!rst_n) begin
      aw_lens.delete();
      early_bursts.delete();
      beat_in_burst = 0;
    end else begin
      if (wvalid && wready) begin
        beats = beat_in_burst + 1;
        if (len_known) begin
          if (wlast || beats == aw_lens[0] + 1) begin
            void'(aw_lens.pop_front());
            beats = 0;
          end
        end else if (wlast || beats == 16) begin
          if (!wlast) fail("16 W beats without WLAST");
          early_bursts.push_back(beats);
          beats = 0;
        end
        beat_in_burst = beats;
      end

      if (awvalid && awready) aw_lens.push_back(int'(awlen));

      while (early_bursts.size() != 0 && aw_lens.size() != 0) begin
        if (early_bursts[0] != aw_lens[0] + 1)
          fail($sformatf("W burst of %0d beats for an AW with len %0d", early_bursts[0], aw_lens[0]
               ));
        void'(early_bursts.pop_front());
        void'(aw_lens.pop_front());
      end

      if (early_bursts.size() == 0 && aw_lens.size() != 0 && beat_in_burst > aw_lens[0]) begin
        fail($sformatf(
             "W burst already %0d beats long for an AW with len %0d", beat_in_burst, aw_lens[0]));
        void'(aw_lens.pop_front());
        beat_in_burst = 0;
      end
    end

    len_known <= rst_n && early_bursts.size() == 0 && aw_lens.size() != 0;
    expect_last <= rst_n && early_bursts.size() == 0 && aw_lens.size() != 0 &&
        beat_in_burst == aw_lens[0];
  end

  // HANDSHAKES
  aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot}
  ))
  else fail("AW dropped or changed before AWREADY");

  w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else fail("W dropped or changed before WREADY");

  ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot}
  ))
  else fail("AR dropped or changed before ARREADY");

  r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else fail("R dropped or changed before RREADY");

  b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else fail("B dropped or changed before BREADY");

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !arvalid)
  else fail("AWVALID, WVALID or ARVALID high in reset");

  // REQUEST FIELDS
  aw_fixed_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> awid == '0 && awsize == Size16 && awburst == BurstIncr && !awlock &&
    awcache == CacheModifiable)
  else
    fail($sformatf(
         "AW id %0d size %0d burst %0d lock %0d cache %0h", awid, awsize, awburst, awlock, awcache
         ));

  ar_fixed_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> arid == '0 && arsize == Size16 && arburst == BurstIncr && !arlock &&
    arcache == CacheModifiable)
  else
    fail($sformatf(
         "AR id %0d size %0d burst %0d lock %0d cache %0h", arid, arsize, arburst, arlock, arcache
         ));

  aw_prot :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> !awprot[0] && !awprot[2])
  else fail($sformatf("AWPROT %0b", awprot));

  ar_prot :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> !arprot[0] && !arprot[2])
  else fail($sformatf("ARPROT %0b", arprot));

  aw_length :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awlen <= 8'd15 && !crosses_page(
      awaddr[11:4], awlen
  ))
  else fail($sformatf("AW at %0h with len %0d is too long or crosses 4 KiB", awaddr, awlen));

  ar_length :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arlen <= 8'd15 && !crosses_page(
      araddr[11:4], arlen
  ))
  else fail($sformatf("AR at %0h with len %0d is too long or crosses 4 KiB", araddr, arlen));

  // OUTSTANDING LIMITS
  read_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= MaxReads)
  else fail($sformatf("%0d reads outstanding", reads_open));

  write_limit :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= MaxWrites)
  else fail($sformatf("%0d writes outstanding", writes_open));

  r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> reads_open != 0)
  else fail("R beat with no read outstanding");

  b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> writes_open != 0)
  else fail("B response with no write outstanding");

  // WLAST
  wlast_place :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && len_known |-> wlast == expect_last)
  else
    fail($sformatf(
         "WLAST %0d on beat %0d of a burst with len %0d",
         wlast,
         beat_in_burst,
         aw_lens.size() != 0 ? aw_lens[0] : 0
         ));

endmodule
