package rpk_model_pkg;

  import rpk_pkg::*;

  typedef logic [7:0] byte_q_t[$];

  // OPENSSL BN THROUGH DPI-C
  import "DPI-C" function int rpk_bn_cmp(
    input string a,
    input string b
  );
  import "DPI-C" function int rpk_bn_num_bits(input string a);
  import "DPI-C" function int rpk_bn_is_odd(input string a);
  import "DPI-C" function int rpk_bn_popcount(input string a);
  import "DPI-C" function string rpk_bn_mask_bits(
    input string a,
    input int nbits
  );
  import "DPI-C" function string rpk_bn_mod_mul(
    input string a,
    input string b,
    input string n
  );
  import "DPI-C" function string rpk_bn_mod_exp(
    input string a,
    input string e,
    input string n
  );
  import "DPI-C" function string rpk_bn_gcd(
    input string a,
    input string b
  );
  import "DPI-C" function string rpk_bn_mod_inv(
    input string a,
    input string n
  );
  import "DPI-C" function string rpk_bn_mod(
    input string a,
    input string n
  );
  import "DPI-C" function string rpk_bn_crt(
    input string m,
    input string p,
    input string q,
    input string dp,
    input string dq,
    input string qinv
  );
  import "DPI-C" function int rpk_bn_naf_weight(input string e);
  import "DPI-C" function int rpk_bn_naf_rerun(
    input string base,
    input string e,
    input string n
  );

  // BYTE STRINGS AND HEX
  function automatic string bytes_to_hex(input byte_q_t q);
    string text = "";
    foreach (q[i]) text = {text, $sformatf("%02x", q[i])};
    return (text == "") ? "0" : text;
  endfunction

  function automatic int hex_digit(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    if (c >= "A" && c <= "F") return c - "A" + 10;
    return -1;
  endfunction

  // Big-endian bytes of exactly len bytes, padded with leading zeros.
  // Returns 0 when the value does not fit or the text is not hex.
  function automatic bit hex_to_bytes(string hex, int len, output byte_q_t q);
    int digits = hex.len();
    int pos = digits - 1;
    q.delete();
    for (int i = 0; i < len; i++) q.push_back(8'h00);
    for (int i = len - 1; i >= 0 && pos >= 0; i--) begin
      int low = hex_digit(hex[pos]);
      int high = (pos >= 1) ? hex_digit(hex[pos-1]) : 0;
      if (low < 0 || high < 0) return 0;
      q[i] = 8'(high * 16 + low);
      pos -= 2;
    end
    for (; pos >= 0; pos--) if (hex_digit(hex[pos]) != 0) return 0;
    return 1;
  endfunction

  function automatic bit is_zero_hex(string hex);
    for (int i = 0; i < hex.len(); i++) if (hex[i] != "0") return 0;
    return 1;
  endfunction

  function automatic string opcode_name(logic [7:0] code);
    opcode_e op;
    if (!(code inside {[8'h01 : 8'h07]})) return $sformatf("OP_%02x", code);
    op = opcode_e'(code);
    return op.name().substr(3, op.name().len() - 1);
  endfunction

  function automatic string status_name(logic [7:0] code);
    status_e st;
    st = status_e'(code);
    if (st.name() == "") return $sformatf("ST_%02x", code);
    return st.name().substr(3, st.name().len() - 1);
  endfunction

  // DESCRIPTOR
  class rpk_desc;
    logic [ 7:0] opcode;
    logic [ 7:0] flags;
    logic [ 2:0] slot;
    logic [12:0] bits;
    logic [12:0] ebits;
    logic [15:0] len_a;
    logic [15:0] len_b;
    logic [15:0] len_n;
    logic [15:0] len_out;
    logic [63:0] addr_a;
    logic [63:0] addr_b;
    logic [63:0] addr_n;
    logic [63:0] addr_out;
    logic [63:0] word6;
    logic [63:0] word7;
    logic [63:0] reserved_word0;  // ORed into the reserved bits of word 0

    function new();
      opcode = 8'(OP_MODMUL);
      flags = '0;
      slot = '0;
      bits = '0;
      ebits = '0;
      len_a = '0;
      len_b = '0;
      len_n = '0;
      len_out = '0;
      addr_a = '0;
      addr_b = '0;
      addr_n = '0;
      addr_out = '0;
      word6 = '0;
      word7 = '0;
      reserved_word0 = '0;
    endfunction

    function desc_t pack();
      desc_t d;
      logic [63:0] word0;
      d = '0;
      d.opcode = opcode;
      d.flags = flags;
      d.slot = slot;
      d.bits = bits;
      d.ebits = ebits;
      d.len_a = len_a;
      d.len_b = len_b;
      d.len_n = len_n;
      d.len_out = len_out;
      d.addr_a = addr_a;
      d.addr_b = addr_b;
      d.addr_n = addr_n;
      d.addr_out = addr_out;
      d.reserved6 = word6;
      d.reserved7 = word7;
      word0 = d[63:0];
      word0 |= reserved_word0 & 64'he000_e000_fff8_0000;
      d[63:0] = word0;
      return d;
    endfunction

    function void to_bytes(output byte_q_t q);
      desc_t d = pack();
      q.delete();
      for (int i = 0; i < 64; i++) q.push_back(d[8*i+:8]);
    endfunction
  endclass

  // RECORD
  function automatic record_t record_from_bytes(input byte_q_t q);
    logic [127:0] raw = '0;
    for (int i = 0; i < 16 && i < q.size(); i++) raw[8*i+:8] = q[i];
    return record_t'(raw);
  endfunction

  // PREDICTION
  class rpk_prediction;
    logic        [7:0] status;
    bit                reads_operands;
    byte_q_t           out;
    string             result_hex;
    bit                products_known;  // both counts predicted
    bit                products1_known;
    int unsigned       products0;
    int unsigned       products1;
    int                naf_weight;
    bit                rerun;
    int                trng_words;  // words a BLIND job takes
    int unsigned       ladder_products;  // least products per multiplier, 0 if no ladder

    function new();
      status = 8'(ST_OK);
      reads_operands = 0;
      result_hex = "";
      products_known = 0;
      products1_known = 0;
      products0 = 0;
      products1 = 0;
      naf_weight = 0;
      rerun = 0;
      trng_words = 0;
      ladder_products = 0;
    endfunction
  endclass

  // KEY SLOTS AS LOADED
  // Values are hex text. An EXP slot keeps its modulus in n and its exponent
  // in e.
  class rpk_slot;
    key_type_e kind;
    int        bits;
    int        words;
    bit        prime;
    int        ebits;
    string     n;
    string     e;
    string     p;
    string     q;
    string     dp;
    string     dq;
    string     qinv;

    function new();
      kind = KEY_NONE;
      bits = 0;
      words = 0;
      prime = 0;
      ebits = 0;
      n = "0";
      e = "0";
      p = "0";
      q = "0";
      dp = "0";
      dq = "0";
      qinv = "0";
    endfunction
  endclass

  class rpk_model;

    static function int unsigned ceil_div(int unsigned a, int unsigned b);
      return (a + b - 1) / b;
    endfunction

    // An address check of one used area
    static function bit address_bad(logic [63:0] addr, logic [15:0] len);
      logic [64:0] last;
      if (addr[63:40] != 0) return 1;
      if (len == 0) return 0;
      last = {1'b0, addr} + 65'(len) - 65'd1;
      return last > 65'h0_0000_00ff_ffff_ffff;
    endfunction

    static rpk_slot slots[NumSlots];

    static function void slot_empty(int slot);
      slots[slot] = new();
    endfunction

    static function void slot_empty_all();
      for (int i = 0; i < NumSlots; i++) slots[i] = new();
    endfunction

    static function rpk_slot slot_get(int slot);
      if (slots[slot] == null) slots[slot] = new();
      return slots[slot];
    endfunction

    // Called once a KEY_LOAD record says OK
    static function void slot_fill_rsa(int slot, int bits, string n, string e, string p, string q,
                                       string dp, string dq, string qinv);
      rpk_slot k = new();
      k.kind = KEY_RSA;
      k.bits = bits;
      k.words = int'(ceil_div(bits, 64));
      k.ebits = rpk_bn_num_bits(e);
      k.n = n;
      k.e = e;
      k.p = p;
      k.q = q;
      k.dp = dp;
      k.dq = dq;
      k.qinv = qinv;
      slots[slot] = k;
    endfunction

    static function void slot_fill_exp(int slot, int bits, bit prime, string modulus,
                                       string exponent);
      rpk_slot k = new();
      k.kind = KEY_EXP;
      k.bits = bits;
      k.words = int'(ceil_div(bits, 64));
      k.prime = prime;
      k.n = modulus;
      k.e = exponent;
      slots[slot] = k;
    endfunction

    static function logic [7:0] decode(rpk_desc d, bit secure);
      logic [7:0] op = d.opcode;
      bit slot_exp = d.flags[FlagSlotExp];
      bit blind = d.flags[FlagBlind];
      bit uses_slot;
      bit memory_exp;
      int unsigned s;
      int unsigned max_len;
      rpk_slot k;

      if (!(op inside {[8'h01 : 8'h07]})) return 8'(ST_BAD_OPCODE);
      if (d.flags[7:6] != 0) return 8'(ST_BAD_FLAGS);
      if (op == 8'(OP_MODEXP_SEC) && blind && !slot_exp) return 8'(ST_BAD_FLAGS);

      if (!secure && (op == 8'(OP_KEY_LOAD) || op == 8'(OP_ZEROIZE) ||
                      op == 8'(OP_RSA_CRT_PRIV) || (op == 8'(OP_MODEXP_SEC) && slot_exp)))
        return 8'(ST_PRIVILEGE);

      // Slot state
      s = ceil_div(d.bits, 64);
      uses_slot = op == 8'(OP_RSA_CRT_PRIV) || (op == 8'(OP_MODEXP_SEC) && slot_exp);
      if (uses_slot) begin
        k = slot_get(int'(d.slot));
        if (k.kind == KEY_NONE) return 8'(ST_SLOT_EMPTY);
        if (op == 8'(OP_RSA_CRT_PRIV) && k.kind != KEY_RSA) return 8'(ST_SLOT_MISMATCH);
        if (op == 8'(OP_MODEXP_SEC) && k.kind != KEY_EXP) return 8'(ST_SLOT_MISMATCH);
        if (int'(s) != k.words) return 8'(ST_SLOT_MISMATCH);
        if (op == 8'(OP_MODEXP_SEC) && blind && !k.prime) return 8'(ST_SLOT_MISMATCH);
      end

      if (op == 8'(OP_ZEROIZE)) return 8'(ST_OK);
      if (op == 8'(OP_KEY_LOAD)) begin
        if (!d.flags[FlagKeyExp] && (d.bits < 128 || d.bits > 4096)) return 8'(ST_BAD_SIZE);
        if (d.bits < 2 || d.bits > 4096) return 8'(ST_BAD_SIZE);
        return 8'(ST_OK);
      end

      // Sizes
      memory_exp = op == 8'(OP_MODEXP_PUB) || (op == 8'(OP_MODEXP_SEC) && !slot_exp);
      if (d.bits < 2 || d.bits > 4096) return 8'(ST_BAD_SIZE);
      max_len = 8 * s;
      if (memory_exp && (d.ebits < 1 || d.ebits > 4096)) return 8'(ST_BAD_SIZE);
      if (op == 8'(OP_MODEXP_SEC) && slot_exp && d.ebits != 0) return 8'(ST_BAD_SIZE);
      if (d.len_a > max_len) return 8'(ST_BAD_SIZE);
      if (op == 8'(OP_MODMUL) && d.len_b > max_len) return 8'(ST_BAD_SIZE);
      if (memory_exp && d.len_b > 8 * ceil_div(d.ebits, 64)) return 8'(ST_BAD_SIZE);
      if (!uses_slot && (d.len_n < 1 || d.len_n > max_len)) return 8'(ST_BAD_SIZE);
      if (d.len_out < ceil_div(d.bits, 8) || d.len_out > max_len) return 8'(ST_BAD_SIZE);
      if (uses_slot && d.len_out != max_len) return 8'(ST_BAD_SIZE);

      // Addresses
      if (address_bad(d.addr_a, d.len_a)) return 8'(ST_BAD_ADDRESS);
      if (!uses_slot && op != 8'(OP_MODINV) && address_bad(d.addr_b, d.len_b))
        return 8'(ST_BAD_ADDRESS);
      if (!uses_slot && address_bad(d.addr_n, d.len_n)) return 8'(ST_BAD_ADDRESS);
      if (address_bad(d.addr_out, d.len_out)) return 8'(ST_BAD_ADDRESS);

      return 8'(ST_OK);
    endfunction

    // Status and result of a job that names a slot. Product counts are not
    // predicted, only their lower bound from the ladder length.
    static function void predict_slot(rpk_desc d, string a_hex, rpk_prediction x);
      rpk_slot k = slot_get(int'(d.slot));
      bit blind = d.flags[FlagBlind];
      int h = (k.words + 1) / 2;
      int steps;
      string check_hex;

      if (rpk_bn_cmp(a_hex, k.n) >= 0) begin
        x.status = 8'(ST_OPERAND_RANGE);
        x.products_known  = 1;
        x.products1_known = 1;
        return;
      end

      if (d.opcode == 8'(OP_MODEXP_SEC)) begin
        x.result_hex = rpk_bn_mod_exp(a_hex, k.e, k.n);
        x.trng_words = blind ? 1 : 0;
        x.ladder_products = 64 * (blind ? k.words + 1 : k.words);
        return;
      end

      // Exponent blinding adds a multiple of p - 1 and q - 1, which leaves
      // the result unchanged, and base blinding cancels when the halves are
      // consistent.
      x.result_hex = rpk_bn_crt(a_hex, k.p, k.q, k.dp, k.dq, k.qinv);
      x.trng_words = blind ? k.words + 1 : 0;
      steps = 64 * (blind ? h + 1 : h);
      x.ladder_products = 2 * steps;
      if (d.flags[FlagVerify]) begin
        check_hex = rpk_bn_mod_exp(x.result_hex, k.e, k.n);
        if (rpk_bn_cmp(check_hex, a_hex) != 0) x.status = 8'(ST_VERIFY_FAULT);
      end
    endfunction

    // Operand bytes are the big-endian strings the descriptor points at
    static function rpk_prediction predict(rpk_desc d, bit secure, input byte_q_t a,
                                           input byte_q_t b, input byte_q_t n);
      rpk_prediction x = new();
      string a_hex, b_hex, n_hex, e_hex;

      x.status = decode(d, secure);
      if (x.status != 8'(ST_OK)) begin
        x.products_known  = 1;
        x.products1_known = 1;
        return x;
      end
      if (d.opcode == 8'(OP_KEY_LOAD) || d.opcode == 8'(OP_ZEROIZE)) begin
        x.products_known  = 1;
        x.products1_known = 1;
        return x;
      end
      x.reads_operands = 1;

      a_hex = bytes_to_hex(a);
      b_hex = bytes_to_hex(b);
      n_hex = bytes_to_hex(n);

      if (d.opcode == 8'(OP_RSA_CRT_PRIV) ||
          (d.opcode == 8'(OP_MODEXP_SEC) && d.flags[FlagSlotExp])) begin
        predict_slot(d, a_hex, x);
        if (x.status == 8'(ST_OK) && !hex_to_bytes(x.result_hex, int'(d.len_out), x.out))
          $fatal(1, "model result %s does not fit %0d bytes", x.result_hex, d.len_out);
        return x;
      end

      // Operand checks
      if (!rpk_bn_is_odd(n_hex)) x.status = 8'(ST_EVEN_MODULUS);
      else if (rpk_bn_num_bits(n_hex) != int'(d.bits)) x.status = 8'(ST_MODULUS_LENGTH);
      else if (rpk_bn_cmp(a_hex, n_hex) >= 0) x.status = 8'(ST_OPERAND_RANGE);
      else if (d.opcode == 8'(OP_MODMUL) && rpk_bn_cmp(b_hex, n_hex) >= 0)
        x.status = 8'(ST_OPERAND_RANGE);
      if (x.status != 8'(ST_OK)) begin
        x.products_known  = 1;
        x.products1_known = 1;
        return x;
      end

      case (d.opcode)
        8'(OP_MODMUL): x.result_hex = rpk_bn_mod_mul(a_hex, b_hex, n_hex);
        8'(OP_MODEXP_PUB): begin
          e_hex = rpk_bn_mask_bits(b_hex, int'(d.ebits));
          x.result_hex = rpk_bn_mod_exp(a_hex, e_hex, n_hex);
          x.naf_weight = rpk_bn_naf_weight(e_hex);
          x.rerun = rpk_bn_naf_rerun(a_hex, e_hex, n_hex) != 0;
          x.products1 = x.naf_weight + (x.rerun ? rpk_bn_popcount(e_hex) : 0);
          x.products1_known = 1;
        end
        8'(OP_MODEXP_SEC): begin
          e_hex = rpk_bn_mask_bits(b_hex, int'(d.ebits));
          x.result_hex = rpk_bn_mod_exp(a_hex, e_hex, n_hex);
          x.ladder_products = d.ebits;
        end
        8'(OP_MODINV): begin
          if (rpk_bn_cmp(rpk_bn_gcd(a_hex, n_hex), "1") != 0) begin
            x.status = 8'(ST_NOT_INVERTIBLE);
          end else begin
            x.result_hex = rpk_bn_mod_inv(a_hex, n_hex);
            if (x.result_hex == "") $fatal(1, "model: no inverse of %s with gcd 1", a_hex);
          end
        end
        default: x.status = 8'(ST_UNSUPPORTED);
      endcase

      if (x.status == 8'(ST_OK) && !hex_to_bytes(x.result_hex, int'(d.len_out), x.out))
        $fatal(1, "model result %s does not fit %0d bytes", x.result_hex, d.len_out);
      return x;
    endfunction

  endclass

  // JOB AS POSTED BY THE TESTS
  class rpk_job;
    string                 name;
    int                    ring;
    int                    index;
    bit                    phase;
    bit                    secure;
    rpk_desc               desc;
    byte_q_t               a;
    byte_q_t               b;
    byte_q_t               n;
    rpk_prediction         predicted;
    longint unsigned       doorbell_cycle;

    // Outcome overrides for jobs whose status the model cannot know alone
    bit                    may_abort;  // ABORTED or the model's outcome
    bit                    output_undefined;  // an abort during the store leaves part of it
    bit                    output_unpredicted;  // OK output the test checks on its own
    bit                    bus_error;  // BUS_ERROR with these fields
    bit                    bus_write;
    logic            [1:0] bus_resp;

    // Expected values from a case file
    bit                    has_case;
    logic            [7:0] case_status;
    byte_q_t               case_out;
    int                    case_products1;  // -1 when the case gives none

    function new();
      name = "";
      ring = 0;
      index = 0;
      phase = 1;
      secure = 1;
      desc = new();
      predicted = null;
      doorbell_cycle = 0;
      may_abort = 0;
      output_undefined = 0;
      output_unpredicted = 0;
      bus_error = 0;
      bus_write = 0;
      bus_resp = 2'b00;
      has_case = 0;
      case_status = 8'(ST_OK);
      case_products1 = -1;
    endfunction
  endclass

  // CASE FILES
  class rpk_case;
    string         name;
    logic    [7:0] opcode;
    int            bits;
    int            ebits;
    byte_q_t       a;
    byte_q_t       b;
    byte_q_t       n;
    int            len_out;
    logic    [7:0] status;
    byte_q_t       out;
    int            products1;
  endclass

  function automatic bit status_from_name(string text, output logic [7:0] code);
    status_e st = st.first();
    forever begin
      if (st.name() == {"ST_", text}) begin
        code = 8'(st);
        return 1;
      end
      if (st == st.last()) break;
      st = st.next();
    end
    code = '0;
    return 0;
  endfunction

  function automatic bit opcode_from_name(string text, output logic [7:0] code);
    opcode_e op = op.first();
    forever begin
      if (op.name() == {"OP_", text}) begin
        code = 8'(op);
        return 1;
      end
      if (op == op.last()) break;
      op = op.next();
    end
    code = '0;
    return 0;
  endfunction

  // Hex text of an even digit count as big-endian bytes, "" giving none
  function automatic bit hex_string_bytes(string hex, output byte_q_t q);
    q.delete();
    if (hex.len() % 2 != 0) return 0;
    for (int i = 0; i < hex.len(); i += 2) begin
      int high = hex_digit(hex[i]);
      int low = hex_digit(hex[i+1]);
      if (high < 0 || low < 0) return 0;
      q.push_back(8'(high * 16 + low));
    end
    return 1;
  endfunction

  function automatic bit is_blank(byte c);
    return c == 8'h20 || c == 8'h09 || c == 8'h0a || c == 8'h0d;
  endfunction

  // One line of key=value fields. A bad line returns 0 and a reason.
  function automatic bit parse_case_line(string line, output rpk_case c, output string reason);
    string key, value;
    int pos = 0;
    int length = line.len();
    bit ok = 1;
    c = new();
    c.products1 = -1;
    c.len_out = 0;
    reason = "";
    while (pos < length) begin
      int start, equal;
      while (pos < length && is_blank(line[pos])) pos++;
      if (pos >= length) break;
      start = pos;
      equal = -1;
      while (pos < length && !is_blank(
          line[pos]
      )) begin
        if (equal < 0 && line[pos] == "=") equal = pos;
        pos++;
      end
      if (equal < 0) begin
        reason = $sformatf("field without '=' at column %0d", start);
        return 0;
      end
      key   = line.substr(start, equal - 1);
      value = (equal + 1 <= pos - 1) ? line.substr(equal + 1, pos - 1) : "";
      case (key)
        "name": c.name = value;
        "op": ok = opcode_from_name(value, c.opcode);
        "bits": c.bits = value.atoi();
        "ebits": c.ebits = value.atoi();
        "a": ok = hex_string_bytes(value, c.a);
        "b": ok = hex_string_bytes(value, c.b);
        "n": ok = hex_string_bytes(value, c.n);
        "lo": c.len_out = value.atoi();
        "status": ok = status_from_name(value, c.status);
        "out": if (value != "-") ok = hex_string_bytes(value, c.out);
        "p1": c.products1 = (value == "-") ? -1 : value.atoi();
        default: begin
          reason = {"unknown field ", key};
          return 0;
        end
      endcase
      if (!ok) begin
        reason = {"bad value for ", key};
        return 0;
      end
    end
    if (c.name == "" || c.bits == 0 || c.len_out == 0) begin
      reason = "missing name, bits or lo";
      return 0;
    end
    return 1;
  endfunction

endpackage
