// Command port of the add, subtract and inverse unit.
interface rpk_addinv_if;
  import rpk_pkg::*;

  ai_cmd_t cmd;
  logic    cmd_valid;
  logic    cmd_ready;
  logic    done;  // pulse when the command ends
  logic    flag;  // CMP result or not invertible, valid with done
  logic    busy;
  logic    abort;  // pulse, ends the running command without done

  modport seq(output cmd, cmd_valid, abort, input cmd_ready, done, flag, busy);
  modport addinv(input cmd, cmd_valid, abort, output cmd_ready, done, flag, busy);
  modport monitor(input cmd, cmd_valid, cmd_ready, done, flag, busy, abort);
endinterface
