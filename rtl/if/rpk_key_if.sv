// Key load command from the host to the scratchpad's key-manager port.
interface rpk_key_if;
  import rpk_pkg::*;

  logic start;  // pulse, only while busy is low
  logic [SlotW-1:0] slot;  // valid with start
  key_type_e kind;
  logic [LenW-1:0] words;  // s of n or of the EXP modulus
  logic prime;
  logic abort;  // level, held until done
  logic busy;
  logic done;  // pulse
  logic ok;  // with done: whole stream taken, every check passed, header written
  logic [KeyEbitsW-1:0] ebits;  // with done and ok: bit length of an RSA e

  modport host(output start, slot, kind, words, prime, abort, input busy, done, ok, ebits);
  modport spad(input start, slot, kind, words, prime, abort, output busy, done, ok, ebits);
  modport monitor(input start, slot, kind, words, prime, abort, busy, done, ok, ebits);
endinterface
