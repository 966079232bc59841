// Schedule constants and slot token of the Montgomery pair.
package rpk_mont_pkg;
  import rpk_pkg::*;

  // SCHEDULE
  // Offsets are cycles after a slot token is generated.
  localparam int unsigned ModMinPeriod = 11;  // quotient chain of one outer iteration
  localparam int unsigned PlainMinPeriod = 6;  // T read after write distance
  localparam int unsigned FirstIterGap = 9;  // prologue word 0 to iteration 0
  localparam int unsigned StepGap = 13;  // final close to next prologue
  localparam int unsigned StreamStage = 2;  // operand file read issued
  localparam int unsigned OperandStage = 3;  // stream words at the multiplier inputs
  localparam int unsigned TReadStage = 7;
  localparam int unsigned Col1Stage = 8;  // products arrive
  localparam int unsigned Col3Stage = 10;  // carry recurrence
  localparam int unsigned SubStage = 11;  // T write and T-N subtraction
  localparam int unsigned SelStage = 12;  // T-N write, final select
  localparam int unsigned LastStage = SelStage;

  localparam int unsigned OutFifoDepth = 4;
  localparam int unsigned OutCountW = 8;  // up to 96 words of a plain product

  // SLOT TOKEN
  typedef struct packed {
    logic             stream;       // the slot reads word `word` of P, Q and N
    logic             issue;        // both multipliers take operands
    logic             pro;          // prologue slot
    logic             open;         // word 0 of an outer iteration
    logic             close;        // top column of the previous outer iteration
    logic             close_first;  // that iteration was iteration 0
    logic             close_final;  // that iteration was the last one
    logic             first_iter;
    logic             last_iter;
    logic             capture;      // B word passes by
    logic [WidxW-1:0] word;
    logic [LenW-1:0]  iter;
  } slot_t;

endpackage
