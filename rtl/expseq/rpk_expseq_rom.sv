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
  localparam logic [PcW-1:0] Unsupported = 9'd0;
  localparam logic [PcW-1:0] FailEven = 9'd1;
  localparam logic [PcW-1:0] FailLength = 9'd2;
  localparam logic [PcW-1:0] FailRange = 9'd3;
  localparam logic [PcW-1:0] FailInverse = 9'd4;
  localparam logic [PcW-1:0] ModMul = 9'd5;
  localparam logic [PcW-1:0] ModInv = 9'd31;
  localparam logic [PcW-1:0] ModExpPub = 9'd43;
  localparam logic [PcW-1:0] PubPositive = 9'd73;
  localparam logic [PcW-1:0] PubStore = 9'd74;
  localparam logic [PcW-1:0] PubRerun = 9'd77;
  localparam logic [PcW-1:0] ModExpSec = 9'd82;
  localparam logic [PcW-1:0] SecSlot = 9'd88;
  localparam logic [PcW-1:0] SecRange = 9'd90;
  localparam logic [PcW-1:0] SecSetup = 9'd110;
  localparam logic [PcW-1:0] SecSlotLadder = 9'd121;
  localparam logic [PcW-1:0] SecKeyLadder = 9'd124;
  localparam logic [PcW-1:0] SecStore = 9'd125;
  localparam logic [PcW-1:0] Rsa = 9'd129;
  localparam logic [PcW-1:0] RsaPlainBase = 9'd160;
  localparam logic [PcW-1:0] RsaHalfP = 9'd161;
  localparam logic [PcW-1:0] RsaHalfQ = 9'd196;
  localparam logic [PcW-1:0] RsaLadderQ = 9'd233;
  localparam logic [PcW-1:0] RsaKeyLadderQ = 9'd240;
  localparam logic [PcW-1:0] RsaOutQ = 9'd241;
  localparam logic [PcW-1:0] RsaKeyLadderP = 9'd251;
  localparam logic [PcW-1:0] RsaGarner = 9'd252;
  localparam logic [PcW-1:0] RsaSub = 9'd260;
  localparam logic [PcW-1:0] RsaResult = 9'd287;
  localparam logic [PcW-1:0] RsaStore = 9'd304;
  localparam logic [PcW-1:0] FailVerify = 9'd306;

  // ADD/INV VALUE BUFFERS
  localparam logic [2:0] AiSelA = 3'd0;
  localparam logic [2:0] AiSelB = 3'd1;
  localparam logic [2:0] AiSelC = 3'd2;

  // WORKING-HALF SCRATCH
  // Values derived from key words live here, never the key words. The host
  // sweeps the working half after every secret job.
  localparam logic [HalfAw-1:0] WorkR2N = 11'h100;  // R^2 mod n
  localparam logic [HalfAw-1:0] WorkN0 = 11'h140;  // n0' of n, p and q
  localparam logic [HalfAw-1:0] WorkR = 11'h180;  // base blinding factor r
  localparam logic [HalfAw-1:0] WorkBase = 11'h200;  // base, 2h words
  localparam logic [HalfAw-1:0] WorkExp = 11'h200;  // blinded exponent, s + 1 words
  localparam logic [HalfAw-1:0] WorkR2P = 11'h280;  // R^2 mod p
  localparam logic [HalfAw-1:0] WorkRP = 11'h2a0;  // R mod p
  localparam logic [HalfAw-1:0] WorkRQ = 11'h2c0;
  localparam logic [HalfAw-1:0] WorkXP = 11'h2e0;  // base mod p, Montgomery form
  localparam logic [HalfAw-1:0] WorkXQ = 11'h300;
  localparam logic [HalfAw-1:0] WorkDP = 11'h340;  // blinded dp, h + 1 words
  localparam logic [HalfAw-1:0] WorkDQ = 11'h380;
  localparam logic [HalfAw-1:0] WorkMQ = 11'h3c0;  // m_q
  localparam logic [HalfAw-1:0] WorkRInv = 11'h400;  // r^-1 mod n
  localparam logic [HalfAw-1:0] WorkResult = 11'h440;

  // PROGRAM
  // verilog_format: off
  localparam instr_t Program[NumInstr] = '{
    // EXITS
    0:   done(ST_UNSUPPORTED),
    1:   done(ST_EVEN_MODULUS),
    2:   done(ST_MODULUS_LENGTH),
    3:   done(ST_OPERAND_RANGE),
    4:   done(ST_NOT_INVERTIBLE),

    // MODMUL
    5:   move_check(ep_spad(WorkN),   ep_pair(PairSelN)),
    6:   move      (ep_spad(WorkN),   ep_ai(AiSelN),         SZ_S),
    7:   branch    (C_EVEN,           FailEven),
    8:   branch    (C_LENGTH,         FailLength),
    9:   move      (ep_spad(WorkA),   ep_ai(AiSelA),         SZ_S),
    10:  move      (ep_spad(WorkB),   ep_ai(AiSelB),         SZ_S),
    11:  ai        (AI_CMP,           AiSelA, AiSelN, AiSelA),
    12:  ai_wait   (),
    13:  branch    (C_FLAG,           FailRange),
    14:  ai        (AI_CMP,           AiSelB, AiSelN, AiSelA),
    15:  ai_wait   (),
    16:  branch    (C_FLAG,           FailRange),
    17:  ai        (AI_N0,            AiSelA, AiSelA, AiSelA),
    18:  ai_wait   (),
    19:  move      (ep_ai(AiSelN0),   ep_pair(PairSelN0),    SZ_ONE),
    20:  ai        (AI_R2,            AiSelA, AiSelA, AiSelC),
    21:  move      (ep_spad(WorkA),   ep_region(RegS),       SZ_S),
    22:  move      (ep_spad(WorkB),   ep_region(RegC),       SZ_S),
    23:  ai_wait   (),
    24:  move      (ep_ai(AiSelC),    ep_region(RegR2),      SZ_S),
    25:  square_r2 (SZ_S),
    26:  mont0     (RegS,  RegR2, BSRC_Q, RegS),
    27:  mont0     (RegS,  RegC,  BSRC_Q, RegD),
    28:  pair_wait (),
    29:  move      (ep_region(RegD),  ep_spad(WorkOut),      SZ_S),
    30:  done      (ST_OK),

    // MODINV
    31:  move_check(ep_spad(WorkN),   ep_ai(AiSelN)),
    32:  branch    (C_EVEN,           FailEven),
    33:  branch    (C_LENGTH,         FailLength),
    34:  move      (ep_spad(WorkA),   ep_ai(AiSelA),         SZ_S),
    35:  ai        (AI_CMP,           AiSelA, AiSelN, AiSelA),
    36:  ai_wait   (),
    37:  branch    (C_FLAG,           FailRange),
    38:  ai        (AI_INV,           AiSelA, AiSelA, AiSelB),
    39:  ai_wait   (),
    40:  branch    (C_FLAG,           FailInverse),
    41:  move      (ep_ai(AiSelB),    ep_spad(WorkOut),      SZ_S),
    42:  done      (ST_OK),

    // MODEXP_PUB WITH SIGNED DIGITS RIGHT TO LEFT
    43:  move_check(ep_spad(WorkN),   ep_pair(PairSelN)),
    44:  move      (ep_spad(WorkN),   ep_ai(AiSelN),         SZ_S),
    45:  branch    (C_EVEN,           FailEven),
    46:  branch    (C_LENGTH,         FailLength),
    47:  move      (ep_spad(WorkA),   ep_ai(AiSelA),         SZ_S),
    48:  ai        (AI_CMP,           AiSelA, AiSelN, AiSelA),
    49:  ai_wait   (),
    50:  branch    (C_FLAG,           FailRange),
    51:  ai        (AI_N0,            AiSelA, AiSelA, AiSelA),
    52:  ai_wait   (),
    53:  move      (ep_ai(AiSelN0),   ep_pair(PairSelN0),    SZ_ONE),
    54:  ai        (AI_R2,            AiSelA, AiSelA, AiSelB),
    55:  move      (ep_spad(WorkA),   ep_region(RegS),       SZ_S),
    56:  ai_wait   (),
    57:  move      (ep_ai(AiSelB),    ep_region(RegR2),      SZ_S),
    58:  square_r2 (SZ_S),
    59:  mont0     (RegS,  RegR2, BSRC_Q,   RegS),
    60:  mont0     (RegR2, RegR2, BSRC_ONE, RegC),
    61:  mont0     (RegR2, RegR2, BSRC_ONE, RegD),
    62:  msd       (1'b0),
    63:  branch    (C_NO_NEG,         PubPositive),
    64:  mont0     (RegD,  RegD,  BSRC_ONE, RegD),
    65:  pair_wait (),
    66:  move      (ep_region(RegD),  ep_ai(AiSelA),         SZ_S),
    67:  ai        (AI_INV,           AiSelA, AiSelA, AiSelB),
    68:  ai_wait   (),
    69:  branch    (C_FLAG,           PubRerun),
    70:  move      (ep_ai(AiSelB),    ep_region(RegD),       SZ_S),
    71:  mont0     (RegC,  RegD,  BSRC_Q,   RegS),
    72:  branch    (C_ALWAYS,         PubStore),
    73:  mont0     (RegC,  RegC,  BSRC_ONE, RegS),
    74:  pair_wait (),
    75:  move      (ep_region(RegS),  ep_spad(WorkOut),      SZ_S),
    76:  done      (ST_OK),

    // BINARY RERUN WHEN D HAS NO INVERSE
    77:  move      (ep_spad(WorkA),   ep_region(RegS),       SZ_S),
    78:  mont0     (RegS,  RegR2, BSRC_Q,   RegS),
    79:  mont0     (RegR2, RegR2, BSRC_ONE, RegC),
    80:  msd       (1'b1),
    81:  branch    (C_ALWAYS,         PubPositive),

    // MODEXP_SEC ON THE LADDER
    82:  branch    (C_SLOT,           SecSlot),
    83:  move_check(ep_spad(WorkN),   ep_pair(PairSelN)),
    84:  move      (ep_spad(WorkN),   ep_ai(AiSelN),         SZ_S),
    85:  branch    (C_EVEN,           FailEven),
    86:  branch    (C_LENGTH,         FailLength),
    87:  branch    (C_ALWAYS,         SecRange),
    88:  move      (ep_key(KF_N),     ep_pair(PairSelN),     SZ_S),
    89:  move      (ep_key(KF_N),     ep_ai(AiSelN),         SZ_S),
    90:  move      (ep_spad(WorkA),   ep_ai(AiSelA),         SZ_S),
    91:  ai        (AI_CMP,           AiSelA, AiSelN, AiSelA),
    92:  ai_wait   (),
    93:  branch    (C_FLAG,           FailRange),
    94:  ai        (AI_N0,            AiSelA, AiSelA, AiSelA),
    95:  ai_wait   (),
    96:  move      (ep_ai(AiSelN0),   ep_pair(PairSelN0),    SZ_ONE),
    97:  branch    (C_NO_BLIND,       SecSetup),

    // BLINDED EXPONENT
    // x + r(N - 1) in s + 1 words. Bits 63 and 0 of r are set as it is taken,
    // so a zero TRNG word cannot leave x or its low word unblinded.
    98:  move_less_one(ep_key(KF_N),  ep_region(RegC),       SZ_S),
    99:  move      (ep_of(EP_BLIND),    ep_region(RegD),     SZ_ONE),
    100: plain     (RegC,  RegD,  DstStream, SZ_S, 1'b1),
    101: move      (ep_of(EP_STREAM), ep_spad(WorkExp),      SZ_S1),
    102: move      (ep_key(KF_E),     ep_ai(AiSelA),         SZ_S),
    103: move      (ep_spad(WorkExp), ep_ai(AiSelB),         SZ_S),
    104: ai        (AI_CMP,           AiSelZero, AiSelA, AiSelA),
    105: ai_wait_zero(),
    106: ai        (AI_ADDP,          AiSelA, AiSelB, AiSelC),
    107: ai_wait   (),
    108: move      (ep_ai(AiSelC),    ep_spad(WorkExp),      SZ_S),
    109: move_carry(ep_spad_top(WorkExp), ep_spad_top(WorkExp)),

    110: ai        (AI_R2,            AiSelA, AiSelA, AiSelB),
    111: move      (ep_spad(WorkA),   ep_region(RegS),       SZ_S),
    112: ai_wait   (),
    113: move      (ep_ai(AiSelB),    ep_region(RegR2),      SZ_S),
    114: square_r2 (SZ_S),
    115: mont0     (RegS,  RegR2, BSRC_Q,   RegS),
    116: mont0     (RegR2, RegR2, BSRC_ONE, RegC),
    117: mont0     (RegR2, RegR2, BSRC_ONE, RegD),
    118: branch    (C_SLOT,           SecSlotLadder),
    119: ladder    (ep_spad(WorkB),   EL_EBITS, SZ_S, RegC, RegS),
    120: branch    (C_ALWAYS,         SecStore),
    121: branch    (C_NO_BLIND,       SecKeyLadder),
    122: ladder    (ep_spad(WorkExp), EL_S1,    SZ_S, RegC, RegS),
    123: branch    (C_ALWAYS,         SecStore),
    124: ladder    (ep_key(KF_E),     EL_S,     SZ_S, RegC, RegS),
    125: mont0_select(RegC, RegD, RegS),
    126: pair_wait (),
    127: move      (ep_region(RegS),  ep_spad(WorkOut),      SZ_S),
    128: done      (ST_OK),

    // RSA_CRT_PRIV CONTEXT, RANGE CHECK AND R^2 MOD N
    129: move      (ep_key(KF_N),     ep_pair(PairSelN),     SZ_S),
    130: move      (ep_key(KF_N),     ep_ai(AiSelN),         SZ_S),
    131: move      (ep_spad(WorkA),   ep_ai(AiSelA),         SZ_S),
    132: ai        (AI_CMP,           AiSelA, AiSelN, AiSelA),
    133: ai_wait   (),
    134: branch    (C_FLAG,           FailRange),
    135: ai        (AI_N0,            AiSelA, AiSelA, AiSelA),
    136: ai_wait   (),
    137: move      (ep_ai(AiSelN0),   ep_pair(PairSelN0),    SZ_ONE),
    138: move      (ep_ai(AiSelN0),   ep_spad(WorkN0),       SZ_ONE),
    139: ai        (AI_R2,            AiSelA, AiSelA, AiSelB),
    140: move      (ep_of(EP_ZERO),   ep_spad(WorkBase),     SZ_S1),
    141: ai_wait   (),
    142: move      (ep_ai(AiSelB),    ep_region(RegR2),      SZ_S),
    143: square_r2 (SZ_S),
    144: pair_wait (),
    145: move      (ep_region(RegR2), ep_spad(WorkR2N),      SZ_S),
    146: branch    (C_NO_BLIND,       RsaPlainBase),

    // BLINDED BASE
    // m r^e with r below 2^(64(s-1)). The words of r are used as taken, and
    // r = 0 ends the job on the failed inverse.
    147: move      (ep_of(EP_ZERO),   ep_spad(WorkR),        SZ_S),
    148: move      (ep_of(EP_TRNG),   ep_spad(WorkR),        SZ_SM1),
    149: move      (ep_spad(WorkR),   ep_region(RegS),       SZ_S),
    150: mont0     (RegS,  RegR2, BSRC_Q,   RegS),
    151: mont0     (RegR2, RegR2, BSRC_ONE, RegC),
    152: mont0     (RegR2, RegR2, BSRC_ONE, RegD),
    153: msd_key   (),
    154: pair_wait (),
    155: move      (ep_spad(WorkA),   ep_region(RegD),       SZ_S),
    156: mont0     (RegC,  RegD,  BSRC_Q,   RegD),
    157: pair_wait (),
    158: move      (ep_region(RegD),  ep_spad(WorkBase),     SZ_S),
    159: branch    (C_ALWAYS,         RsaHalfP),
    160: move      (ep_spad(WorkA),   ep_spad(WorkBase),     SZ_S),

    // P HALF
    // The halves of the base and m_q may exceed the prime, so they enter
    // as B, which only has to be below R. A must be below the modulus.
    161: move      (ep_key(KF_P),     ep_pair(PairSelN),     SZ_H),
    162: move      (ep_key(KF_P),     ep_ai(AiSelN),         SZ_H),
    163: ai_sized  (AI_N0,            AiSelA, AiSelA, AiSelA, SZ_H),
    164: ai_wait   (),
    165: move      (ep_ai(AiSelN0),   ep_pair(PairSelN0),    SZ_ONE),
    166: move      (ep_ai(AiSelN0),   ep_spad(WorkN0 + 1),   SZ_ONE),
    167: ai_sized  (AI_R2,            AiSelA, AiSelA, AiSelB, SZ_H),
    168: move      (ep_spad(WorkBase), ep_region(RegS),      SZ_H),
    169: move      (ep_spad_high(WorkBase), ep_region(RegC), SZ_H),
    170: ai_wait   (),
    171: move      (ep_ai(AiSelB),    ep_region(RegR2),      SZ_H),
    172: square_r2 (SZ_H),
    173: mont0_h   (RegR2, RegS,  BSRC_Q,   RegS),
    174: mont0_h   (RegR2, RegC,  BSRC_Q,   RegC),
    175: mont0_h   (RegC,  RegR2, BSRC_Q,   RegC),
    176: mont0_h   (RegR2, RegR2, BSRC_ONE, RegD),
    177: pair_wait (),
    178: move      (ep_region(RegS),  ep_ai(AiSelA),         SZ_H),
    179: move      (ep_region(RegC),  ep_ai(AiSelB),         SZ_H),
    180: ai_sized  (AI_ADD,           AiSelA, AiSelB, AiSelC, SZ_H),
    181: move      (ep_region(RegR2), ep_spad(WorkR2P),      SZ_H),
    182: move      (ep_region(RegD),  ep_spad(WorkRP),       SZ_H),
    183: ai_wait   (),
    184: move      (ep_ai(AiSelC),    ep_spad(WorkXP),       SZ_H),
    185: branch    (C_NO_BLIND,       RsaHalfQ),

    // BLINDED DP
    // dp + r_p(p - 1) in h + 1 words, with bits 63 and 0 of r_p set
    186: move_less_one(ep_key(KF_P),  ep_region(RegS),       SZ_H),
    187: move      (ep_of(EP_BLIND),    ep_region(RegC),     SZ_ONE),
    188: plain     (RegS,  RegC,  {1'b0, RegD}, SZ_H, 1'b1),
    189: pair_wait (),
    190: move      (ep_region(RegD),  ep_ai(AiSelB),         SZ_H1),
    191: move      (ep_of(EP_ZERO),   ep_ai(AiSelA),         SZ_H1),
    192: move      (ep_key(KF_DP),    ep_ai(AiSelA),         SZ_H),
    193: ai_sized  (AI_ADDP,          AiSelA, AiSelB, AiSelC, SZ_H1),
    194: ai_wait   (),
    195: move      (ep_ai(AiSelC),    ep_spad(WorkDP),       SZ_H1),

    // Q HALF
    196: move      (ep_key(KF_Q),     ep_pair(PairSelN),     SZ_H),
    197: move      (ep_key(KF_Q),     ep_ai(AiSelN),         SZ_H),
    198: ai_sized  (AI_N0,            AiSelA, AiSelA, AiSelA, SZ_H),
    199: ai_wait   (),
    200: move      (ep_ai(AiSelN0),   ep_pair(PairSelN0),    SZ_ONE),
    201: move      (ep_ai(AiSelN0),   ep_spad(WorkN0 + 2),   SZ_ONE),
    202: ai_sized  (AI_R2,            AiSelA, AiSelA, AiSelB, SZ_H),
    203: move      (ep_spad(WorkBase), ep_region(RegS),      SZ_H),
    204: move      (ep_spad_high(WorkBase), ep_region(RegC), SZ_H),
    205: ai_wait   (),
    206: move      (ep_ai(AiSelB),    ep_region(RegR2),      SZ_H),
    207: square_r2 (SZ_H),
    208: mont0_h   (RegR2, RegS,  BSRC_Q,   RegS),
    209: mont0_h   (RegR2, RegC,  BSRC_Q,   RegC),
    210: mont0_h   (RegC,  RegR2, BSRC_Q,   RegC),
    211: mont0_h   (RegR2, RegR2, BSRC_ONE, RegD),
    212: pair_wait (),
    213: move      (ep_region(RegS),  ep_ai(AiSelA),         SZ_H),
    214: move      (ep_region(RegC),  ep_ai(AiSelB),         SZ_H),
    215: ai_sized  (AI_ADD,           AiSelA, AiSelB, AiSelC, SZ_H),
    216: move      (ep_region(RegD),  ep_spad(WorkRQ),       SZ_H),
    217: ai_wait   (),
    218: move      (ep_ai(AiSelC),    ep_spad(WorkXQ),       SZ_H),
    219: branch    (C_NO_BLIND,       RsaLadderQ),

    // BLINDED DQ
    220: move_less_one(ep_key(KF_Q),  ep_region(RegS),       SZ_H),
    221: move      (ep_of(EP_BLIND),    ep_region(RegC),     SZ_ONE),
    222: plain     (RegS,  RegC,  {1'b0, RegD}, SZ_H, 1'b1),
    223: pair_wait (),
    224: move      (ep_region(RegD),  ep_ai(AiSelB),         SZ_H1),
    225: move      (ep_of(EP_ZERO),   ep_ai(AiSelA),         SZ_H1),
    226: move      (ep_key(KF_DQ),    ep_ai(AiSelA),         SZ_H),
    227: ai_sized  (AI_ADDP,          AiSelA, AiSelB, AiSelC, SZ_H1),
    228: ai_wait   (),
    229: move      (ep_ai(AiSelC),    ep_spad(WorkDQ),       SZ_H1),

    // BLINDING INVERSE
    // r^-1 mod n runs on the add/inv unit during both ladders.
    230: move      (ep_key(KF_N),     ep_ai(AiSelN),         SZ_S),
    231: move      (ep_spad(WorkR),   ep_ai(AiSelA),         SZ_S),
    232: ai        (AI_INV,           AiSelA, AiSelA, AiSelB),

    // Q LADDER, M_Q OUT OF MONTGOMERY FORM
    233: move      (ep_key(KF_Q),     ep_pair(PairSelN),     SZ_H),
    234: move      (ep_spad(WorkN0 + 2), ep_pair(PairSelN0), SZ_ONE),
    235: move      (ep_spad(WorkRQ),  ep_region(RegC),       SZ_H),
    236: move      (ep_spad(WorkXQ),  ep_region(RegS),       SZ_H),
    237: branch    (C_NO_BLIND,       RsaKeyLadderQ),
    238: ladder    (ep_spad(WorkDQ),  EL_H1, SZ_H, RegC, RegS),
    239: branch    (C_ALWAYS,         RsaOutQ),
    240: ladder    (ep_key(KF_DQ),    EL_H,  SZ_H, RegC, RegS),
    241: mont0_h   (RegC,  RegC,  BSRC_ONE, RegD),
    242: pair_wait (),
    243: move      (ep_region(RegD),  ep_spad(WorkMQ),       SZ_H),

    // P LADDER, M_P KEPT IN MONTGOMERY FORM
    244: move      (ep_key(KF_P),     ep_pair(PairSelN),     SZ_H),
    245: move      (ep_spad(WorkN0 + 1), ep_pair(PairSelN0), SZ_ONE),
    246: move      (ep_spad(WorkRP),  ep_region(RegC),       SZ_H),
    247: move      (ep_spad(WorkXP),  ep_region(RegS),       SZ_H),
    248: branch    (C_NO_BLIND,       RsaKeyLadderP),
    249: ladder    (ep_spad(WorkDP),  EL_H1, SZ_H, RegC, RegS),
    250: branch    (C_ALWAYS,         RsaGarner),
    251: ladder    (ep_key(KF_DP),    EL_H,  SZ_H, RegC, RegS),

    // GARNER RECOMBINATION
    // m_q + q ((m_p - m_q) qinv mod p)
    252: pair_wait (),
    253: move      (ep_spad(WorkR2P), ep_region(RegR2),      SZ_H),
    254: move      (ep_spad(WorkMQ),  ep_region(RegD),       SZ_H),
    255: mont0_h   (RegR2, RegD,  BSRC_Q,   RegD),
    256: branch    (C_NO_BLIND,       RsaSub),
    257: ai_wait   (),
    258: branch    (C_FLAG,           FailInverse),
    259: move      (ep_ai(AiSelB),    ep_spad(WorkRInv),     SZ_S),
    260: pair_wait (),
    261: move      (ep_key(KF_P),     ep_ai(AiSelN),         SZ_H),
    262: move      (ep_region(RegC),  ep_ai(AiSelA),         SZ_H),
    263: move      (ep_region(RegD),  ep_ai(AiSelB),         SZ_H),
    264: ai_sized  (AI_SUB,           AiSelA, AiSelB, AiSelC, SZ_H),
    265: ai_wait   (),
    266: move      (ep_ai(AiSelC),    ep_region(RegS),       SZ_H),
    267: move      (ep_key(KF_QINV),  ep_region(RegD),       SZ_H),
    268: mont0_h   (RegS,  RegD,  BSRC_Q,   RegS),
    269: pair_wait (),
    270: move      (ep_key(KF_Q),     ep_region(RegC),       SZ_H),
    271: plain     (RegC,  RegS,  {1'b0, RegD}, SZ_H, 1'b0),
    272: pair_wait (),
    273: move      (ep_key(KF_N),     ep_ai(AiSelN),         SZ_S),
    274: move      (ep_of(EP_ZERO),   ep_ai(AiSelA),         SZ_S),
    275: move      (ep_spad(WorkMQ),  ep_ai(AiSelA),         SZ_H),
    276: move      (ep_region(RegD),  ep_ai(AiSelB),         SZ_S),
    277: ai        (AI_ADD,           AiSelA, AiSelB, AiSelC),
    278: ai_wait   (),

    // UNBLINDING IN N
    279: move      (ep_key(KF_N),     ep_pair(PairSelN),     SZ_S),
    280: move      (ep_spad(WorkN0),  ep_pair(PairSelN0),    SZ_ONE),
    281: move      (ep_spad(WorkR2N), ep_region(RegR2),      SZ_S),
    282: move      (ep_ai(AiSelC),    ep_region(RegS),       SZ_S),
    283: branch    (C_NO_BLIND,       RsaResult),
    284: move      (ep_spad(WorkRInv), ep_region(RegC),      SZ_S),
    285: mont0     (RegS,  RegC,  BSRC_Q,   RegS),
    286: mont0     (RegS,  RegR2, BSRC_Q,   RegS),
    287: pair_wait (),
    288: move      (ep_region(RegS),  ep_spad(WorkResult),   SZ_S),
    289: branch    (C_NO_VERIFY,      RsaStore),

    // VERIFY
    // result^e mod n must equal m
    290: mont0     (RegS,  RegR2, BSRC_Q,   RegS),
    291: mont0     (RegR2, RegR2, BSRC_ONE, RegC),
    292: mont0     (RegR2, RegR2, BSRC_ONE, RegD),
    293: msd_key   (),
    294: mont0     (RegC,  RegC,  BSRC_ONE, RegS),
    295: pair_wait (),
    296: move      (ep_region(RegS),  ep_ai(AiSelA),         SZ_S),
    297: move      (ep_spad(WorkA),   ep_ai(AiSelB),         SZ_S),
    298: ai        (AI_CMP,           AiSelA, AiSelB, AiSelA),
    299: ai_wait   (),
    300: branch    (C_NO_FLAG,        FailVerify),
    301: ai        (AI_CMP,           AiSelB, AiSelA, AiSelA),
    302: ai_wait   (),
    303: branch    (C_NO_FLAG,        FailVerify),
    304: move      (ep_spad(WorkResult), ep_spad(WorkOut),  SZ_S),
    305: done      (ST_OK),
    306: done      (ST_VERIFY_FAULT),

    default: done(ST_UNSUPPORTED)
  };
  // verilog_format: on

  // DISPATCH
  always_comb begin
    unique case (opcode)
      OP_MODMUL:       entry = ModMul;
      OP_MODINV:       entry = ModInv;
      OP_MODEXP_PUB:   entry = ModExpPub;
      OP_MODEXP_SEC:   entry = ModExpSec;
      OP_RSA_CRT_PRIV: entry = Rsa;
      default:         entry = Unsupported;
    endcase
  end

  assign instr = Program[pc];

endmodule
