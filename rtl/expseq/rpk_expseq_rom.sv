// Routine table of the exponent sequencer, one routine per opcode.
module rpk_expseq_rom
  import rpk_pkg::*;
  import rpk_expseq_pkg::*;
(
    input  opcode_e           opcode,
    input  logic    [PcW-1:0] pc,
    output logic    [PcW-1:0] entry,
    output instr_t            instr
);

  // ENTRY POINTS AND LABELS
  localparam logic [PcW-1:0] Unsupported = 7'd0;
  localparam logic [PcW-1:0] FailEven = 7'd1;
  localparam logic [PcW-1:0] FailLength = 7'd2;
  localparam logic [PcW-1:0] FailRange = 7'd3;
  localparam logic [PcW-1:0] FailInverse = 7'd4;
  localparam logic [PcW-1:0] ModMul = 7'd5;
  localparam logic [PcW-1:0] ModInv = 7'd31;
  localparam logic [PcW-1:0] ModExpPub = 7'd43;
  localparam logic [PcW-1:0] PubPositive = 7'd73;
  localparam logic [PcW-1:0] PubStore = 7'd74;
  localparam logic [PcW-1:0] PubRerun = 7'd77;

  // PROGRAM
  // verilog_format: off
  localparam instr_t Program[NumInstr] = '{
    // exits
    0:  done(ST_UNSUPPORTED),
    1:  done(ST_EVEN_MODULUS),
    2:  done(ST_MODULUS_LENGTH),
    3:  done(ST_OPERAND_RANGE),
    4:  done(ST_NOT_INVERTIBLE),

    // MODMUL: a * b mod N
    5:  move_check(ep_spad(WorkN),   ep_pair(PairSelN)),
    6:  move      (ep_spad(WorkN),   ep_ai(AiSelN),       CNT_S),
    7:  branch    (C_EVEN,           FailEven),
    8:  branch    (C_LENGTH,         FailLength),
    9:  move      (ep_spad(WorkA),   ep_ai(3'd0),         CNT_S),
    10: move      (ep_spad(WorkB),   ep_ai(3'd1),         CNT_S),
    11: ai        (AI_CMP,           3'd0, AiSelN, 3'd0),
    12: ai_wait   (),
    13: branch    (C_FLAG,           FailRange),
    14: ai        (AI_CMP,           3'd1, AiSelN, 3'd0),
    15: ai_wait   (),
    16: branch    (C_FLAG,           FailRange),
    17: ai        (AI_N0,            3'd0, 3'd0, 3'd0),
    18: ai_wait   (),
    19: move      (ep_ai(AiSelN0),   ep_pair(PairSelN0),  CNT_ONE),
    20: ai        (AI_R2,            3'd0, 3'd0, 3'd2),
    21: move      (ep_spad(WorkA),   ep_pair({1'b0, RegS}), CNT_S),
    22: move      (ep_spad(WorkB),   ep_pair({1'b0, RegC}), CNT_S),
    23: ai_wait   (),
    24: move      (ep_ai(3'd2),      ep_pair({1'b0, RegR2}), CNT_S),
    25: square_r2 (),
    26: mont0     (RegS,  RegR2, BSRC_Q, RegS),
    27: mont0     (RegS,  RegC,  BSRC_Q, RegD),
    28: pair_wait (),
    29: move      (ep_pair({1'b0, RegD}), ep_spad(WorkOut), CNT_S),
    30: done      (ST_OK),

    // MODINV: a^-1 mod N
    31: move_check(ep_spad(WorkN),   ep_ai(AiSelN)),
    32: branch    (C_EVEN,           FailEven),
    33: branch    (C_LENGTH,         FailLength),
    34: move      (ep_spad(WorkA),   ep_ai(3'd0),         CNT_S),
    35: ai        (AI_CMP,           3'd0, AiSelN, 3'd0),
    36: ai_wait   (),
    37: branch    (C_FLAG,           FailRange),
    38: ai        (AI_INV,           3'd0, 3'd0, 3'd1),
    39: ai_wait   (),
    40: branch    (C_FLAG,           FailInverse),
    41: move      (ep_ai(3'd1),      ep_spad(WorkOut),    CNT_S),
    42: done      (ST_OK),

    // MODEXP_PUB: base^e mod N, signed digits right to left
    43: move_check(ep_spad(WorkN),   ep_pair(PairSelN)),
    44: move      (ep_spad(WorkN),   ep_ai(AiSelN),       CNT_S),
    45: branch    (C_EVEN,           FailEven),
    46: branch    (C_LENGTH,         FailLength),
    47: move      (ep_spad(WorkA),   ep_ai(3'd0),         CNT_S),
    48: ai        (AI_CMP,           3'd0, AiSelN, 3'd0),
    49: ai_wait   (),
    50: branch    (C_FLAG,           FailRange),
    51: ai        (AI_N0,            3'd0, 3'd0, 3'd0),
    52: ai_wait   (),
    53: move      (ep_ai(AiSelN0),   ep_pair(PairSelN0),  CNT_ONE),
    54: ai        (AI_R2,            3'd0, 3'd0, 3'd1),
    55: move      (ep_spad(WorkA),   ep_pair({1'b0, RegS}), CNT_S),
    56: ai_wait   (),
    57: move      (ep_ai(3'd1),      ep_pair({1'b0, RegR2}), CNT_S),
    58: square_r2 (),
    59: mont0     (RegS,  RegR2, BSRC_Q,   RegS),
    60: mont0     (RegR2, RegR2, BSRC_ONE, RegC),
    61: mont0     (RegR2, RegR2, BSRC_ONE, RegD),
    62: msd       (1'b0),
    63: branch    (C_NO_NEG,         PubPositive),
    64: mont0     (RegD,  RegD,  BSRC_ONE, RegD),
    65: pair_wait (),
    66: move      (ep_pair({1'b0, RegD}), ep_ai(3'd0),    CNT_S),
    67: ai        (AI_INV,           3'd0, 3'd0, 3'd1),
    68: ai_wait   (),
    69: branch    (C_FLAG,           PubRerun),
    70: move      (ep_ai(3'd1),      ep_pair({1'b0, RegD}), CNT_S),
    71: mont0     (RegC,  RegD,  BSRC_Q,   RegS),
    72: branch    (C_ALWAYS,         PubStore),
    73: mont0     (RegC,  RegC,  BSRC_ONE, RegS),
    74: pair_wait (),
    75: move      (ep_pair({1'b0, RegS}), ep_spad(WorkOut), CNT_S),
    76: done      (ST_OK),

    // rerun with binary digits when D has no inverse
    77: move      (ep_spad(WorkA),   ep_pair({1'b0, RegS}), CNT_S),
    78: mont0     (RegS,  RegR2, BSRC_Q,   RegS),
    79: mont0     (RegR2, RegR2, BSRC_ONE, RegC),
    80: msd       (1'b1),
    81: branch    (C_ALWAYS,         PubPositive),

    default: done(ST_UNSUPPORTED)
  };
  // verilog_format: on

  // DISPATCH
  always_comb begin
    unique case (opcode)
      OP_MODMUL:     entry = ModMul;
      OP_MODINV:     entry = ModInv;
      OP_MODEXP_PUB: entry = ModExpPub;
      default:       entry = Unsupported;
    endcase
  end

  assign instr = Program[pc];

endmodule
