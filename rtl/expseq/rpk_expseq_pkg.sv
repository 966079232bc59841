// Micro-instruction format of the exponent sequencer.
package rpk_expseq_pkg;
  import rpk_pkg::*;

  localparam int unsigned PcW = 7;
  localparam int unsigned NumInstr = 2 ** PcW;
  localparam int unsigned BitIdxW = $clog2(WordW);  // bit index inside a word

  // OPERATIONS
  typedef enum logic [2:0] {
    I_MOVE      = 3'd0,  // mover transfer, waits until the last word is written
    I_STEP      = 3'd1,  // one pair step, or the R^2 squarings
    I_MSD       = 3'd2,  // every digit step of the exponent
    I_AI        = 3'd3,  // start an add/inv command
    I_AI_WAIT   = 3'd4,  // wait for its done, keep the flag
    I_PAIR_WAIT = 3'd5,  // wait until every product is written
    I_BRANCH    = 3'd6,
    I_DONE      = 3'd7
  } iop_e;

  // MOVER ENDPOINTS
  typedef enum logic [1:0] {
    EP_SPAD   = 2'd0,  // working-half word address
    EP_PAIR   = 2'd1,  // operand-file region, N or n0'
    EP_AI     = 2'd2,  // add/inv buffer or n0'
    EP_STREAM = 2'd3   // plain-product stream, source only
  } ep_kind_e;

  typedef struct packed {
    ep_kind_e          kind;
    logic [2:0]        sel;
    logic [HalfAw-1:0] base;
  } endpoint_t;

  typedef enum logic [1:0] {
    CNT_S      = 2'd0,
    CNT_EWORDS = 2'd1,
    CNT_ONE    = 2'd2
  } count_e;

  // BRANCH CONDITIONS
  typedef enum logic [2:0] {
    C_ALWAYS = 3'd0,
    C_EVEN   = 3'd1,  // modulus word 0 is even
    C_LENGTH = 3'd2,  // modulus top word does not match bits
    C_FLAG   = 3'd3,  // add/inv flag of the last command
    C_NO_NEG = 3'd4   // the last MSD pass had no negative digit
  } cond_e;

  // OPERAND-FILE REGIONS
  localparam logic [1:0] RegR2 = 2'd0;  // R^2 mod N
  localparam logic [1:0] RegS = 2'd1;  // base, then the squares
  localparam logic [1:0] RegC = 2'd2;  // positive accumulator
  localparam logic [1:0] RegD = 2'd3;  // negative accumulator

  typedef struct packed {
    iop_e           op;
    endpoint_t      src;
    endpoint_t      dst;
    count_e         count;
    logic           check;      // snoop the modulus for the operand checks
    logic [1:0]     p_region;
    logic [1:0]     q_region;
    mont_cfg_t      mont0;
    mont_cfg_t      mont1;
    logic           repeat_r2;  // issue the step 6 + j times
    logic           binary;     // MSD with plain binary digits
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
    ep = '{kind: EP_SPAD, sel: 3'd0, base: base};
    return ep;
  endfunction

  function automatic endpoint_t ep_pair(logic [2:0] sel);
    endpoint_t ep;
    ep = '{kind: EP_PAIR, sel: sel, base: '0};
    return ep;
  endfunction

  function automatic endpoint_t ep_ai(logic [2:0] sel);
    endpoint_t ep;
    ep = '{kind: EP_AI, sel: sel, base: '0};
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

  function automatic instr_t move(endpoint_t src, endpoint_t dst, count_e count);
    instr_t instr;
    instr = nop();
    instr.op = I_MOVE;
    instr.src = src;
    instr.dst = dst;
    instr.count = count;
    return instr;
  endfunction

  function automatic instr_t move_check(endpoint_t src, endpoint_t dst);
    instr_t instr;
    instr = move(src, dst, CNT_S);
    instr.check = 1'b1;
    return instr;
  endfunction

  // mont0 alone, A from the P stream
  function automatic instr_t mont0(logic [1:0] a, logic [1:0] b, bsrc_e bsrc, logic [1:0] dst);
    instr_t instr;
    instr = nop();
    instr.op = I_STEP;
    instr.p_region = a;
    instr.q_region = b;
    instr.mont0 = '{en: 1'b1, plain: 1'b0, bsrc: bsrc, dst: {1'b0, dst}};
    return instr;
  endfunction

  function automatic instr_t square_r2();
    instr_t instr;
    instr = mont0(RegR2, RegR2, BSRC_P, RegR2);
    instr.repeat_r2 = 1'b1;
    return instr;
  endfunction

  function automatic instr_t msd(logic binary);
    instr_t instr;
    instr = nop();
    instr.op = I_MSD;
    instr.binary = binary;
    return instr;
  endfunction

  function automatic instr_t ai(ai_op_e op, logic [2:0] a, logic [2:0] b, logic [2:0] dst);
    instr_t instr;
    instr = nop();
    instr.op = I_AI;
    instr.ai_op = op;
    instr.ai_a = a;
    instr.ai_b = b;
    instr.ai_dst = dst;
    return instr;
  endfunction

  function automatic instr_t ai_wait();
    instr_t instr;
    instr = nop();
    instr.op = I_AI_WAIT;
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
