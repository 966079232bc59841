// Behavioural model of the sequencer's scratchpad port for the unit testbench.
/* verilator lint_off BLKSEQ */  // model state is updated in place inside its clocked process
module rpk_spad_model
  import rpk_pkg::*;
#(
    parameter int unsigned StallPercent = 20
) (
    input logic clk,
    input logic rst_n,
    rpk_spad_if.responder port
);

  localparam int unsigned Words = 2 ** SpadAw;

  logic [WordW-1:0] mem          [Words];
  int               vault_reads;
  int               vault_writes;

  // The stall rate can be changed at run time with +stall=<percent>.
  int unsigned stall_percent;

  initial begin
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = StallPercent;
  end

  // PORT REGISTERS
  logic             stall_q;
  logic [      1:0] pipe_valid_q;
  logic [WordW-1:0] pipe_data_q  [    2];

  assign port.gnt = port.req && !stall_q;
  assign port.rvalid = pipe_valid_q[1];
  assign port.rdata = pipe_data_q[1];

  always @(posedge clk) begin
    logic read_valid;
    logic [WordW-1:0] read_data;
    if (!rst_n) begin
      stall_q <= 1'b0;
      pipe_valid_q <= '0;
      vault_reads = 0;
      vault_writes = 0;
    end else begin
      read_valid = 1'b0;
      read_data  = '0;
      if (port.req && !stall_q) begin
        if (port.we) begin
          mem[port.addr] = port.wdata;
          if (port.addr[SpadAw-1]) vault_writes++;
        end else begin
          read_valid = 1'b1;
          read_data  = mem[port.addr];
          if (port.addr[SpadAw-1]) vault_reads++;
        end
      end
      pipe_valid_q   <= {pipe_valid_q[0], read_valid};
      pipe_data_q[0] <= read_data;
      pipe_data_q[1] <= pipe_data_q[0];
      stall_q        <= $urandom_range(99) < stall_percent;
    end
  end

endmodule
