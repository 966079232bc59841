// Micro-instruction format of the exponent sequencer.
package rpk_expseq_pkg;
  import rpk_pkg::*;

  localparam int unsigned PcW = 9;
  localparam int unsigned NumInstr = 2 ** PcW;
  localparam int unsigned BitIdxW = $clog2(WordW);  // bit index inside a word

  // OPERATIONS
  typedef enum logic [3:0] {
    I_MOVE      = 4'd0,  // mover transfer, waits until the last word is written
    I_STEP      = 4'd1,  // one pair step, or the R^2 squarings
    I_MSD       = 4'd2,  // every digit step of the exponent, least significant first
    I_LADDER    = 4'd3,  // one ladder step per exponent bit, most significant first
    I_AI        = 4'd4,  // start an add/inv command
    I_AI_WAIT   = 4'd5,  // wait for its done, keep the flag
    I_PAIR_WAIT = 4'd6,  // wait until every product is written
    I_BRANCH    = 4'd7,
    I_DONE      = 4'd8
  } iop_e;

  // MOVER ENDPOINTS
  typedef enum logic [2:0] {
    EP_SPAD   = 3'd0,  // working-half word address
    EP_PAIR   = 3'd1,  // operand-file region, N or n0'
    EP_AI     = 3'd2,  // add/inv buffer or n0'
    EP_STREAM = 3'd3,  // plain-product stream, source only
    EP_VAULT  = 3'd4,  // key field of the job's slot, source only
    EP_TRNG   = 3'd5,  // random words, source only
    EP_ZERO   = 3'd6,  // zero words, source only
    EP_BLIND  = 3'd7   // random words with bits 63 and 0 set, source only
  } ep_kind_e;

  // Word offset added to an endpoint's base
  typedef enum logic [1:0] {
    OFF_NONE = 2'd0,
    OFF_H    = 2'd1,
    OFF_S    = 2'd2
  } offset_e;

  typedef struct packed {
    ep_kind_e          kind;
    logic [2:0]        sel;     // buffer select, or the key field of a vault endpoint
    offset_e           offset;
    logic [HalfAw-1:0] base;
  } endpoint_t;

  // Word counts of moves, steps and add/inv commands, with h = ceil(s/2)
  typedef enum logic [2:0] {
    SZ_S      = 3'd0,
    SZ_H      = 3'd1,
    SZ_H1     = 3'd2,  // h + 1
    SZ_S1     = 3'd3,  // s + 1
    SZ_SM1    = 3'd4,  // s - 1
    SZ_ONE    = 3'd5,
    SZ_EWORDS = 3'd6
  } size_e;

  // Exponent length of a ladder or digit loop
  typedef enum logic [2:0] {
    EL_EBITS = 3'd0,  // ebits of the descriptor
    EL_KEY   = 3'd1,  // bit length of the slot's RSA e, one word
    EL_S     = 3'd2,  // 64s
    EL_S1    = 3'd3,  // 64(s + 1)
    EL_H     = 3'd4,  // 64h
    EL_H1    = 3'd5   // 64(h + 1)
  } exp_len_e;

  // BRANCH CONDITIONS
  typedef enum logic [3:0] {
    C_ALWAYS    = 4'd0,
    C_EVEN      = 4'd1,  // modulus word 0 is even
    C_LENGTH    = 4'd2,  // modulus top word does not match bits
    C_FLAG      = 4'd3,  // add/inv flag of the last command
    C_NO_NEG    = 4'd4,  // the last MSD pass had no negative digit
    C_NO_FLAG   = 4'd5,
    C_SLOT      = 4'd6,  // SLOT_EXP flag
    C_NO_BLIND  = 4'd7,
    C_NO_VERIFY = 4'd8
  } cond_e;

  // OPERAND-FILE REGIONS
  localparam logic [1:0] RegR2 = 2'd0;  // R^2 mod N
  localparam logic [1:0] RegS = 2'd1;  // base, then the squares, ladder R1
  localparam logic [1:0] RegC = 2'd2;  // positive accumulator, ladder R0
  localparam logic [1:0] RegD = 2'd3;  // negative or dummy accumulator

  typedef struct packed {
    iop_e           op;
    endpoint_t      src;          // mover source, or the exponent of MSD and LADDER
    endpoint_t      dst;
    size_e          size;
    logic           check;        // snoop the modulus for the operand checks
    logic           clear_lsb;    // clear bit 0 of the first word moved
    logic           carry_in;     // add the add/inv flag to the first word moved
    logic [1:0]     p_region;
    logic [1:0]     q_region;
    mont_cfg_t      mont0;
    mont_cfg_t      mont1;
    logic           b_one;        // plain product with a one-word B
    logic           repeat_r2;    // issue the step 6 + j times
    logic           binary;       // MSD with plain binary digits
    logic           constant;     // binary MSD that multiplies on every digit
    exp_len_e       exp_len;
    logic           zero_select;  // take A from q_region when the exponent was zero
    logic           keep_zero;    // AI_WAIT keeps the flag as the zero-exponent bit
    ai_op_e         ai_op;
    logic [2:0]     ai_a;
    logic [2:0]     ai_b;
    logic [2:0]     ai_dst;
    cond_e          cond;
    logic [PcW-1:0] target;
    status_e        status;
  } instr_t;

  // ENDPOINT CONSTRUCTORS
  function automatic endpoint_t ep_spad(logic [HalfAw-1:0] base);
    endpoint_t ep;
    ep = '{kind: EP_SPAD, sel: 3'd0, offset: OFF_NONE, base: base};
    return ep;
  endfunction

  // Working-half address plus h words
  function automatic endpoint_t ep_spad_high(logic [HalfAw-1:0] base);
    endpoint_t ep;
    ep = '{kind: EP_SPAD, sel: 3'd0, offset: OFF_H, base: base};
    return ep;
  endfunction

  // Working-half address plus s words
  function automatic endpoint_t ep_spad_top(logic [HalfAw-1:0] base);
    endpoint_t ep;
    ep = '{kind: EP_SPAD, sel: 3'd0, offset: OFF_S, base: base};
    return ep;
  endfunction

  function automatic endpoint_t ep_pair(logic [2:0] sel);
    endpoint_t ep;
    ep = '{kind: EP_PAIR, sel: sel, offset: OFF_NONE, base: '0};
    return ep;
  endfunction

  function automatic endpoint_t ep_region(logic [1:0] region);
    return ep_pair({1'b0, region});
  endfunction

  function automatic endpoint_t ep_ai(logic [2:0] sel);
    endpoint_t ep;
    ep = '{kind: EP_AI, sel: sel, offset: OFF_NONE, base: '0};
    return ep;
  endfunction

  function automatic endpoint_t ep_key(key_field_e field);
    endpoint_t ep;
    ep = '{kind: EP_VAULT, sel: field, offset: OFF_NONE, base: '0};
    return ep;
  endfunction

  function automatic endpoint_t ep_of(ep_kind_e kind);
    endpoint_t ep;
    ep = '{kind: kind, sel: 3'd0, offset: OFF_NONE, base: '0};
    return ep;
  endfunction

  // INSTRUCTION CONSTRUCTORS
  function automatic instr_t nop();
    instr_t instr;
    instr = '0;
    instr.op = I_BRANCH;
    instr.cond = C_ALWAYS;
    instr.status = ST_OK;
    instr.ai_op = AI_ADD;
    instr.mont0.bsrc = BSRC_P;
    instr.mont1.bsrc = BSRC_P;
    return instr;
  endfunction

  function automatic instr_t move(endpoint_t src, endpoint_t dst, size_e size);
    instr_t instr;
    instr = nop();
    instr.op = I_MOVE;
    instr.src = src;
    instr.dst = dst;
    instr.size = size;
    return instr;
  endfunction

  function automatic instr_t move_check(endpoint_t src, endpoint_t dst);
    instr_t instr;
    instr = move(src, dst, SZ_S);
    instr.check = 1'b1;
    return instr;
  endfunction

  // N - 1 for an odd N
  function automatic instr_t move_less_one(endpoint_t src, endpoint_t dst, size_e size);
    instr_t instr;
    instr = move(src, dst, size);
    instr.clear_lsb = 1'b1;
    return instr;
  endfunction

  function automatic instr_t move_carry(endpoint_t src, endpoint_t dst);
    instr_t instr;
    instr = move(src, dst, SZ_ONE);
    instr.carry_in = 1'b1;
    return instr;
  endfunction

  // mont0 alone, A from the P stream, s words
  function automatic instr_t mont0(logic [1:0] a, logic [1:0] b, bsrc_e bsrc, logic [1:0] dst);
    instr_t instr;
    instr = nop();
    instr.op = I_STEP;
    instr.size = SZ_S;
    instr.p_region = a;
    instr.q_region = b;
    instr.mont0 = '{en: 1'b1, plain: 1'b0, bsrc: bsrc, dst: {1'b0, dst}};
    return instr;
  endfunction

  function automatic instr_t mont0_h(logic [1:0] a, logic [1:0] b, bsrc_e bsrc, logic [1:0] dst);
    instr_t instr;
    instr = mont0(a, b, bsrc, dst);
    instr.size = SZ_H;
    return instr;
  endfunction

  // Conversion out of Montgomery form from a, or from alt when the exponent was zero
  function automatic instr_t mont0_select(logic [1:0] a, logic [1:0] alt, logic [1:0] dst);
    instr_t instr;
    instr = mont0(a, alt, BSRC_ONE, dst);
    instr.zero_select = 1'b1;
    return instr;
  endfunction

  // Plain product of a (size words) and b (one word, or size words), into dst
  function automatic instr_t plain(logic [1:0] a, logic [1:0] b, logic [2:0] dst, size_e size,
                                   logic b_one);
    instr_t instr;
    instr = nop();
    instr.op = I_STEP;
    instr.size = size;
    instr.p_region = a;
    instr.q_region = b;
    instr.b_one = b_one;
    instr.mont0 = '{en: 1'b1, plain: 1'b1, bsrc: BSRC_Q, dst: dst};
    return instr;
  endfunction

  function automatic instr_t square_r2(size_e size);
    instr_t instr;
    instr = mont0(RegR2, RegR2, BSRC_P, RegR2);
    instr.size = size;
    instr.repeat_r2 = 1'b1;
    return instr;
  endfunction

  function automatic instr_t msd(logic binary);
    instr_t instr;
    instr = nop();
    instr.op = I_MSD;
    instr.size = SZ_S;
    instr.binary = binary;
    instr.src = ep_spad(WorkB);
    instr.exp_len = EL_EBITS;
    return instr;
  endfunction

  // Binary digits of the slot's e with a product on every digit
  function automatic instr_t msd_key();
    instr_t instr;
    instr = msd(1'b1);
    instr.constant = 1'b1;
    instr.src = ep_key(KF_E);
    instr.exp_len = EL_KEY;
    return instr;
  endfunction

  // R0 in p_region, R1 in q_region
  function automatic instr_t ladder(endpoint_t exponent, exp_len_e length, size_e size,
                                    logic [1:0] r0, logic [1:0] r1);
    instr_t instr;
    instr = nop();
    instr.op = I_LADDER;
    instr.src = exponent;
    instr.exp_len = length;
    instr.size = size;
    instr.p_region = r0;
    instr.q_region = r1;
    return instr;
  endfunction

  function automatic instr_t ai(ai_op_e op, logic [2:0] a, logic [2:0] b, logic [2:0] dst);
    instr_t instr;
    instr = nop();
    instr.op = I_AI;
    instr.size = SZ_S;
    instr.ai_op = op;
    instr.ai_a = a;
    instr.ai_b = b;
    instr.ai_dst = dst;
    return instr;
  endfunction

  function automatic instr_t ai_sized(ai_op_e op, logic [2:0] a, logic [2:0] b, logic [2:0] dst,
                                      size_e size);
    instr_t instr;
    instr = ai(op, a, b, dst);
    instr.size = size;
    return instr;
  endfunction

  function automatic instr_t ai_wait();
    instr_t instr;
    instr = nop();
    instr.op = I_AI_WAIT;
    return instr;
  endfunction

  function automatic instr_t ai_wait_zero();
    instr_t instr;
    instr = ai_wait();
    instr.keep_zero = 1'b1;
    return instr;
  endfunction

  function automatic instr_t pair_wait();
    instr_t instr;
    instr = nop();
    instr.op = I_PAIR_WAIT;
    return instr;
  endfunction

  function automatic instr_t branch(cond_e cond, logic [PcW-1:0] target);
    instr_t instr;
    instr = nop();
    instr.cond = cond;
    instr.target = target;
    return instr;
  endfunction

  function automatic instr_t done(status_e status);
    instr_t instr;
    instr = nop();
    instr.op = I_DONE;
    instr.status = status;
    return instr;
  endfunction

endpackage
