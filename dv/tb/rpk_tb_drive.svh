// Every port the testbench drives changes DriveSkew after a rising edge,
// with blocking assignments, because two nonblocking assignments to one
// signal in one time step can commit in the wrong order under Verilator's
// timing scheduler.
task automatic drive_slot();
  realtime slot;
  if (last_rise < 0.0 || $realtime > last_rise + DriveSkew) @(posedge clk);
  slot = last_rise + DriveSkew;
  /* verilator lint_off ZERODLY */  // the delay is positive whenever it runs
  if ($realtime < slot) #(slot - $realtime);
  /* verilator lint_on ZERODLY */
endtask

// TEST API
task automatic wait_cycles(input int n);
  repeat (n) @(posedge clk);
endtask

// Returns just after rst_n rises, so a caller can drive a port in the
// first cycle after reset.
task automatic dut_reset(input int cycles, input bit with_memory);
  if (cycles < 1) begin
    tb_error($sformatf("dut_reset(%0d) needs at least one cycle", cycles));
    return;
  end
  drive_slot();
  rst_n = 0;
  if (with_memory) mem_rst_n = 0;
  repeat (cycles) @(posedge clk);
  drive_slot();
  rst_n     = 1;
  mem_rst_n = 1;
endtask

// Ends the power-up reset after its first `edges` rising edges, with qreqn
// already low at the first one. rst_n is low from time 0, so a call at time 0
// gives a reset of exactly `edges` edges from the power-up value of every
// flop. Returns just after rst_n rises.
task automatic dut_power_up_reset(input int edges);
  #(DriveSkew);
  u_qch.qreqn = 0;
  repeat (edges) @(posedge clk);
  drive_slot();
  rst_n     = 1;
  mem_rst_n = 1;
endtask

// APB DRIVER
// A transfer called right after another one, in the same cycle, starts
// its setup phase back to back.
task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] data_in,
                            input logic [3:0] strb, input bit secure, output logic [31:0] data_out,
                            output bit slverr);
  while (apb_busy) @(posedge clk);
  if (clk_stop) begin
    tb_error($sformatf("APB transfer to 0x%03h with the design clock stopped", addr));
    data_out = '0;
    slverr   = 1;
    return;
  end
  apb_busy = 1;
  drive_slot();

  // setup phase
  paddr   = addr;
  pwrite  = write;
  pwdata  = write ? data_in : '0;
  pstrb   = write ? strb : '0;
  pprot   = {1'b0, !secure, 1'b0};
  psel    = 1;
  penable = 0;
  @(posedge clk);
  drive_slot();

  // access phase
  penable = 1;
  do @(posedge clk); while (!pready);
  data_out = prdata;
  slverr   = pslverr;
  drive_slot();
  psel     = 0;
  penable  = 0;
  apb_busy = 0;
endtask

task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, input bit secure,
                         output bit slverr);
  logic [31:0] unused_data;
  apb_transfer(1, addr, data, 4'hf, secure, unused_data, slverr);
endtask

task automatic apb_write_strb(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input bit secure, output bit slverr);
  logic [31:0] unused_data;
  apb_transfer(1, addr, data, strb, secure, unused_data, slverr);
endtask

task automatic apb_read(input logic [11:0] addr, input bit secure, output logic [31:0] data,
                        output bit slverr);
  apb_transfer(0, addr, '0, 4'h0, secure, data, slverr);
endtask
