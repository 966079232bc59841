package rpk_tb_pkg;

  // AXI LOG RECORDS
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     size;
    int unsigned     burst;
    int unsigned     prot;
    int unsigned     cache;
    longint unsigned cycle;  // handshake cycle
  } axi_addr_rec_t;

  // Address of byte lane 0 of the beat, so lane i is written at addr + i
  typedef struct {
    longint unsigned addr;
    logic [15:0]     strb;
    logic [127:0]    data;
    longint unsigned cycle;  // W handshake cycle
  } axi_w_rec_t;

  // Q-CHANNEL RESPONSES
  typedef enum int {
    QCH_ACCEPTED,
    QCH_DENIED,
    QCH_NO_RESPONSE
  } qch_resp_e;

  // SEEDED STREAMS
  // Each model keeps its own splitmix64 state, seeded from the test seed and
  // a per-model salt, so adding draws in one model leaves the others alone.
  function automatic longint unsigned splitmix_next(ref longint unsigned state);
    longint unsigned z;
    state = state + 64'h9e37_79b9_7f4a_7c15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  function automatic longint unsigned stream_seed(int unsigned seed, longint unsigned salt);
    /* verilator lint_off UNUSEDSIGNAL */  // passed by reference, which lint does not follow
    longint unsigned state;
    /* verilator lint_on UNUSEDSIGNAL */
    state = {32'h0, seed} ^ salt;
    return splitmix_next(state);
  endfunction

endpackage
