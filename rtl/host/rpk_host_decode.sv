// Descriptor decode checks and operand command build of the host interface.
module rpk_host_decode
  import rpk_pkg::*;
  import rpk_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  start,
    /* verilator lint_off UNUSEDSIGNAL */  // reserved descriptor fields are ignored
    input desc_t desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  nonsecure,

    output logic                    valid,
    output status_e                 status,
    output job_t                    job,
    output logic     [NumLoads-1:0] load_used,
    output dma_cmd_t [NumLoads-1:0] load_cmd,
    output dma_cmd_t                store_cmd
);

  // KEY SLOT TABLE
  // Nothing loads a slot in this build, so the table stays empty after reset.
  /* verilator lint_off UNUSEDSIGNAL */  // type, words and prime are read only by the secret path
  slot_entry_t [NumSlots-1:0] slot_table_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_table_q <= '0;
    end
  end

  // OPCODE CLASSES
  logic op_known;
  logic op_modmul;
  logic op_pub;
  logic op_modinv;
  logic op_sec;
  logic op_crt;
  logic op_key_load;
  logic op_zeroize;

  assign op_modmul = desc.opcode == OP_MODMUL;
  assign op_pub = desc.opcode == OP_MODEXP_PUB;
  assign op_sec = desc.opcode == OP_MODEXP_SEC;
  assign op_crt = desc.opcode == OP_RSA_CRT_PRIV;
  assign op_modinv = desc.opcode == OP_MODINV;
  assign op_key_load = desc.opcode == OP_KEY_LOAD;
  assign op_zeroize = desc.opcode == OP_ZEROIZE;
  assign op_known    = op_modmul || op_pub || op_sec || op_crt || op_modinv || op_key_load ||
      op_zeroize;

  // PRIVILEGE AND SLOT
  logic flags_bad;
  logic slot_named;
  logic privilege_bad;
  logic slot_empty;
  logic unsupported;

  assign flags_bad = (desc.flags & ~FlagsKnown) != '0;
  assign slot_named = op_crt || (op_sec && desc.flags[FlagSlotExp]);
  assign privilege_bad = nonsecure && (op_key_load || op_zeroize || slot_named);
  assign slot_empty = slot_named && !slot_table_q[desc.slot].valid;

  // Secret opcodes that pass the slot checks are still absent from this build.
  assign unsupported = op_sec || op_crt || op_key_load || op_zeroize;

  // SIZES
  logic [    LenW-1:0] words;
  logic [    LenW-1:0] ewords;
  logic [ByteLenW-1:0] max_len;
  logic [ByteLenW-1:0] max_exp_len;
  logic [ByteLenW-1:0] min_out_len;
  logic [   BitsW-1:0] bits_rounded;
  logic                bits_bad;
  logic                ebits_bad;
  logic                len_a_bad;
  logic                len_b_bad;
  logic                len_n_bad;
  logic                len_out_bad;
  logic                size_bad;

  assign words = words_of_bits(desc.bits);
  assign ewords = words_of_bits(desc.ebits);
  assign max_len = {6'b0, words, 3'b0};
  assign max_exp_len = {6'b0, ewords, 3'b0};
  assign bits_rounded = desc.bits + BitsW'(7);
  assign min_out_len = ByteLenW'(bits_rounded >> 3);

  assign bits_bad = (desc.bits < BitsW'(2)) || (desc.bits > BitsW'(MaxBits));
  assign ebits_bad = op_pub && ((desc.ebits == '0) || (desc.ebits > BitsW'(MaxBits)));
  assign len_a_bad = desc.len_a > max_len;
  assign len_b_bad    = (op_modmul && (desc.len_b > max_len)) ||
      (op_pub && (desc.len_b > max_exp_len));
  assign len_n_bad = (desc.len_n == '0) || (desc.len_n > max_len);
  assign len_out_bad = (desc.len_out < min_out_len) || (desc.len_out > max_len);
  assign size_bad = bits_bad || ebits_bad || len_a_bad || len_b_bad || len_n_bad || len_out_bad;

  // ADDRESSES
  logic uses_b;
  logic address_bad;

  function automatic logic span_bad(logic [63:0] addr, logic [ByteLenW-1:0] len);
    logic [AxiAw:0] span_end;
    span_end = {1'b0, addr[AxiAw-1:0]} + (AxiAw + 1)'(len);
    return (addr[63:AxiAw] != '0) || (span_end > {1'b1, {AxiAw{1'b0}}});
  endfunction

  assign uses_b = op_modmul || op_pub;
  assign address_bad = span_bad(
      desc.addr_a, desc.len_a
  ) || (uses_b && span_bad(
      desc.addr_b, desc.len_b
  )) || span_bad(
      desc.addr_n, desc.len_n
  ) || span_bad(
      desc.addr_out, desc.len_out
  );

  // CHECK STAGE
  logic check_valid_q;
  logic opcode_bad_q;
  logic flags_bad_q;
  logic privilege_bad_q;
  logic slot_empty_q;
  logic unsupported_q;
  logic size_bad_q;
  logic address_bad_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      opcode_bad_q              <= !op_known;
      flags_bad_q               <= flags_bad;
      privilege_bad_q           <= privilege_bad;
      slot_empty_q              <= slot_empty;
      unsupported_q             <= unsupported;
      size_bad_q                <= size_bad;
      address_bad_q             <= address_bad;

      job.opcode                <= opcode_e'(desc.opcode);
      job.flags                 <= desc.flags;
      job.slot                  <= desc.slot;
      job.bits                  <= desc.bits;
      job.words                 <= words;
      job.ebits                 <= desc.ebits;
      job.ewords                <= ewords;

      load_used                 <= op_modinv ? NumLoads'(3'b101) : NumLoads'(3'b111);

      load_cmd[LoadA]           <= '0;
      load_cmd[LoadA].op        <= DMA_LOAD;
      load_cmd[LoadA].nonsecure <= nonsecure;
      load_cmd[LoadA].addr      <= desc.addr_a[AxiAw-1:0];
      load_cmd[LoadA].len       <= desc.len_a;
      load_cmd[LoadA].base      <= WorkA;
      load_cmd[LoadA].words     <= words;

      load_cmd[LoadB]           <= '0;
      load_cmd[LoadB].op        <= DMA_LOAD;
      load_cmd[LoadB].nonsecure <= nonsecure;
      load_cmd[LoadB].addr      <= desc.addr_b[AxiAw-1:0];
      load_cmd[LoadB].len       <= desc.len_b;
      load_cmd[LoadB].base      <= WorkB;
      load_cmd[LoadB].words     <= op_pub ? ewords : words;

      load_cmd[LoadN]           <= '0;
      load_cmd[LoadN].op        <= DMA_LOAD;
      load_cmd[LoadN].nonsecure <= nonsecure;
      load_cmd[LoadN].addr      <= desc.addr_n[AxiAw-1:0];
      load_cmd[LoadN].len       <= desc.len_n;
      load_cmd[LoadN].base      <= WorkN;
      load_cmd[LoadN].words     <= words;

      store_cmd                 <= '0;
      store_cmd.op              <= DMA_STORE;
      store_cmd.nonsecure       <= nonsecure;
      store_cmd.addr            <= desc.addr_out[AxiAw-1:0];
      store_cmd.len             <= desc.len_out;
      store_cmd.base            <= WorkOut;
      store_cmd.words           <= words;
    end
  end

  // STATUS STAGE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid  <= 1'b0;
      status <= ST_OK;
    end else begin
      valid <= check_valid_q;
      if (check_valid_q) begin
        if (opcode_bad_q) status <= ST_BAD_OPCODE;
        else if (flags_bad_q) status <= ST_BAD_FLAGS;
        else if (privilege_bad_q) status <= ST_PRIVILEGE;
        else if (slot_empty_q) status <= ST_SLOT_EMPTY;
        else if (unsupported_q) status <= ST_UNSUPPORTED;
        else if (size_bad_q) status <= ST_BAD_SIZE;
        else if (address_bad_q) status <= ST_BAD_ADDRESS;
        else status <= ST_OK;
      end
    end
  end

endmodule
