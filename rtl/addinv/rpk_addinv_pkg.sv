// Internal types of the add, subtract and inverse unit.
package rpk_addinv_pkg;
  import rpk_pkg::*;

  localparam int unsigned NumBufs = 6;
  localparam int unsigned BufSelW = 3;
  localparam logic [BufSelW-1:0] SelZero = AiSelZero;
  localparam int unsigned IterW = 14;  // up to 2 * 64 * 64 iterations

  // Cycles from the last beat of a pass to its last buffer write
  localparam int unsigned PassDrain = 5;

  // PASS KINDS
  typedef enum logic [2:0] {
    PASS_SCAN,
    PASS_WRITE,
    PASS_R2_INIT,
    PASS_INV_INIT,
    PASS_INV_ITER,
    PASS_INV_FINAL,
    PASS_CLEAR
  } ai_pass_e;

  // DATAPATH CONFIGURATION
  // Held for a whole pass, including its drain.
  typedef struct packed {
    logic [BufSelW-1:0] main_p;
    logic               main_p_unit;  // main_p is 1 at word unit_idx, else 0
    logic [LenW-1:0]    unit_idx;
    logic [BufSelW-1:0] main_q;
    logic               main_sub;
    logic               n_add;        // second stage adds or subtracts N
    logic               n_sub;
    logic               n_parity;     // third stage adds N to an odd value
    logic [BufSelW-1:0] aux_p;
    logic [BufSelW-1:0] aux_q;
    logic [BufSelW-1:0] keep_v;
    logic [BufSelW-1:0] keep_c;
    logic               shift;        // halve the main and aux results
  } ai_dp_cfg_t;

  // Carries and comparisons left by the last pass
  typedef struct packed {
    logic main_carry;
    logic n_carry;
    logic u_below_v;
    logic a_below_c;
    logic c_below_a;
    logic v_is_one;
    logic u_odd;
  } ai_chain_t;

endpackage
