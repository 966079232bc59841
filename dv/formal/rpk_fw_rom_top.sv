// Routine table read at a free opcode and instruction address, for the vault transfer proof.
module rpk_fw_rom_top
  import rpk_pkg::*;
  import rpk_expseq_pkg::*;
(
    input opcode_e           opcode,
    input logic    [PcW-1:0] pc
);

  logic   [PcW-1:0] entry;
  instr_t           instr;

  rpk_expseq_rom u_rom (
      .opcode(opcode),
      .pc    (pc),
      .entry (entry),
      .instr (instr)
  );

  // A move out of the key vault writes into an arithmetic unit's own
  // buffer, the operand file or the add/inv unit. Only moves, digit loops
  // and ladders may name the vault, and nothing names it as a destination.
  logic vault_source;

  assign vault_source = instr.src.kind == EP_VAULT;

  always_comb begin
    assert (!(instr.op == I_MOVE && vault_source) || instr.dst.kind == EP_PAIR
        || instr.dst.kind == EP_AI);
    assert (!vault_source || instr.op == I_MOVE || instr.op == I_MSD || instr.op == I_LADDER);
    assert (instr.dst.kind != EP_VAULT);
  end

endmodule
