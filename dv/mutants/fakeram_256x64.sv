// Black-box stand-in for the ASAP7 SRAM macro in equivalence runs.
/* verilator lint_off UNUSEDSIGNAL */  // a black box has no body
/* verilator lint_off UNDRIVEN */  // a black box has no body
(* blackbox *)
module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
endmodule
