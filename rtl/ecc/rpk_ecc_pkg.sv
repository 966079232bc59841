// Encodings, register map and micro-instruction format of the elliptic-curve engine.
package rpk_ecc_pkg;
  import rpk_pkg::*;

  // WIDTHS
  localparam int unsigned EccMaxWords = 6;  // P-384
  localparam int unsigned NumRegs = 32;
  localparam int unsigned RegW = 5;
  localparam int unsigned RegWords = 8;
  localparam int unsigned RegWordW = 3;  // word index inside a register
  localparam int unsigned ScalarWords = EccMaxWords + 2;  // blinded scalar and its carry word
  localparam int unsigned ScalarBitW = 9;  // bit index 0 to 511
  localparam int unsigned EccPcW = 9;
  localparam int unsigned EccNumInstr = 2 ** EccPcW;

  // Cycles from a read request on a register-file port to its data.
  localparam int unsigned RfReadLat = 1;

  // REGISTER-FILE BANKS
  // The words are split into banks of four registers, each laid out as a block.
  localparam int unsigned RfBanks = 8;
  localparam int unsigned RfBankAw = RegW + RegWordW - $clog2(RfBanks);
  localparam int unsigned RfWriters = 4;  // mont0, mont1, ALU, DMA
  localparam int unsigned RfReads = 7;  // a and b of mont0, mont1 and the ALU, then the DMA

  // CURVES
  // Carried in the descriptor's slot field. Other values give BAD_CURVE.
  typedef enum logic [1:0] {
    CURVE_P256    = 2'd0,
    CURVE_P384    = 2'd1,
    CURVE_ED25519 = 2'd2
  } curve_e;

  // FLAGS
  localparam int unsigned EccFlagBlind = 0;
  localparam int unsigned EccFlagVerify = 1;
  localparam int unsigned EccFlagBase = 2;
  localparam logic [7:0] EccFlagsMul = 8'h07;  // flags EC_MUL takes

  // DMA WINDOW
  // Word addresses on the DMA port. A point occupies 2s words: y in words 0
  // to s - 1 and x in words s to 2s - 1, as the DMA loads x followed by y.
  localparam logic [HalfAw-1:0] EccWinScalar = 11'h000;
  localparam logic [HalfAw-1:0] EccWinP = 11'h040;
  localparam logic [HalfAw-1:0] EccWinQ = 11'h080;
  localparam logic [HalfAw-1:0] EccWinOut = 11'h0c0;

  // FIXED REGISTERS
  // Targets of the DMA window. The routine table owns every other register.
  localparam logic [RegW-1:0] RegK = 5'd31;
  localparam logic [RegW-1:0] RegPx = 5'd0;
  localparam logic [RegW-1:0] RegPy = 5'd1;
  localparam logic [RegW-1:0] RegQx = 5'd2;
  localparam logic [RegW-1:0] RegQy = 5'd3;
  localparam logic [RegW-1:0] RegOutX = 5'd4;
  localparam logic [RegW-1:0] RegOutY = 5'd5;

  // CLOCK GATES
  typedef enum logic [2:0] {
    EGATE_DMA   = 3'd0,
    EGATE_RF    = 3'd1,
    EGATE_MONT0 = 3'd2,
    EGATE_MONT1 = 3'd3,
    EGATE_ALU   = 3'd4,
    EGATE_SEQ   = 3'd5
  } ecc_gate_e;

  localparam int unsigned EccNumGates = 6;

  // CURVE CONSTANTS
  // Montgomery form means times R = 2^(64s) mod p.
  typedef enum logic [2:0] {
    CONST_ONE   = 3'd0,  // 1, plain, for the product that leaves Montgomery form
    CONST_RMONT = 3'd1,  // R mod p, the Montgomery form of 1
    CONST_R2    = 3'd2,  // R^2 mod p
    CONST_B     = 3'd3,  // b (NIST) or d (Ed25519), Montgomery form
    CONST_B2    = 3'd4,  // 2d (Ed25519), Montgomery form, 0 on the NIST curves
    CONST_GX    = 3'd5,  // generator, Montgomery form
    CONST_GY    = 3'd6,
    CONST_HN    = 3'd7   // whole group order h * n, plain, s words
  } ecc_const_e;

  // MULTIPLIER COMMAND
  typedef enum logic [0:0] {
    MUL_MONT  = 1'b0,  // dst = a * b * R^-1 mod p, a and b below p
    MUL_PLAIN = 1'b1   // dst = a * (word 0 of b), s + 1 words, no reduction
  } ecc_mul_op_e;

  typedef struct packed {
    ecc_mul_op_e     op;
    logic [RegW-1:0] dst;
    logic [RegW-1:0] a;
    logic [RegW-1:0] b;
  } ecc_mul_cmd_t;

  // ALU COMMAND
  // All operands are s words unless stated, and every operation takes the same
  // number of cycles for one s whatever the values.
  typedef enum logic [3:0] {
    ALU_ADD   = 4'd0,   // dst = (a + b) mod p
    ALU_SUB   = 4'd1,   // dst = (a - b) mod p
    ALU_ADDC  = 4'd2,   // dst = a + b over s + 1 words, carry into word s + 1
    ALU_SWAP  = 4'd3,   // a and b exchanged when cond is set, both written either way
    ALU_CMP   = 4'd4,   // flag = a >= p
    ALU_ZERO  = 4'd5,   // flag = a == 0
    ALU_EQ    = 4'd6,   // flag = a == b
    ALU_CONST = 4'd7,   // dst = curve constant
    ALU_WORD  = 4'd8,   // dst = imm in word 0, zero above
    ALU_MOVE  = 4'd9,   // dst = a
    ALU_KLOAD = 4'd10   // words 0 to s + 1 of a to the scalar register, word 0 first
  } ecc_alu_op_e;

  typedef struct packed {
    ecc_alu_op_e      op;
    logic [RegW-1:0]  dst;
    logic [RegW-1:0]  a;
    logic [RegW-1:0]  b;
    ecc_const_e       sel;   // ALU_CONST
    logic             cond;  // ALU_SWAP
    logic [WordW-1:0] imm;   // ALU_WORD
  } ecc_alu_cmd_t;

  // MICRO-INSTRUCTIONS
  typedef enum logic [1:0] {
    UNIT_CTL  = 2'd0,
    UNIT_ALU  = 2'd1,
    UNIT_MUL0 = 2'd2,
    UNIT_MUL1 = 2'd3
  } ecc_unit_e;

  typedef enum logic [3:0] {
    CTL_END      = 4'd0,   // wait until every unit is idle, end with status imm
    CTL_BRANCH   = 4'd1,   // to target when cond holds
    CTL_CALL     = 4'd2,   // to target, return address pushed
    CTL_RET      = 4'd3,
    CTL_LOOP_SET = 4'd4,   // loop counter a[0] = length selected by imm (ecc_len_e)
    CTL_LOOP     = 4'd5,   // decrement loop counter a[0], to target unless it reached 0
    CTL_TRNG     = 4'd6,   // take one TRNG word into random word a[0]
    CTL_BIT      = 4'd7,   // next scalar bit from the top, swap bit = bit ^ previous bit
    CTL_BIT_LAST = 4'd8,   // swap bit = previous bit, for the last swap
    CTL_EXP_LOAD = 4'd9,   // public exponent register = p - 2
    CTL_EXP_NEXT = 4'd10,  // exponent bit = lowest bit, then shift right
    CTL_WAIT     = 4'd11   // wait until every unit is idle and every flag is settled
  } ecc_ctl_op_e;

  typedef enum logic [3:0] {
    BR_ALWAYS  = 4'd0,
    BR_FLAG    = 4'd1,   // flag of the last ALU compare, waits for it
    BR_NFLAG   = 4'd2,
    BR_EBIT    = 4'd3,   // public exponent bit
    BR_NEBIT   = 4'd4,
    BR_OP_MUL  = 4'd5,
    BR_OP_ADD  = 4'd6,
    BR_OP_CHK  = 4'd7,
    BR_BASE    = 4'd8,
    BR_BLIND   = 4'd9,
    BR_VERIFY  = 4'd10,
    BR_EDWARDS = 4'd11
  } ecc_cond_e;

  // Loop lengths
  typedef enum logic [1:0] {
    LEN_LADDER = 2'd0,  // 8 * bytes, plus 65 with BLIND
    LEN_EXP    = 2'd1,  // bit length of p - 2
    LEN_WORDS  = 2'd2   // s
  } ecc_len_e;

  // Random words: 0 is the scalar blinding factor r (bits 63 and 0 set), 1 the
  // coordinate factor lambda (bit 63 set). ALU_WORD with b = 0 or 1 writes one.
  localparam int unsigned NumRandom = 2;

  typedef struct packed {
    ecc_unit_e         unit;
    logic [3:0]        op;         // ecc_ctl_op_e, ecc_alu_op_e or ecc_mul_op_e
    logic              with_next;  // issue in the same cycle as the next instruction
    logic [RegW-1:0]   dst;
    logic [RegW-1:0]   a;
    logic [RegW-1:0]   b;
    ecc_cond_e         cond;
    logic [7:0]        imm;        // status, constant or length select
    logic [EccPcW-1:0] target;
  } ecc_instr_t;

endpackage
