`include "rpk_keys.svh"

localparam longint unsigned KeysLoadTimeout = 100_000;
localparam longint unsigned KeysJobTimeout = TestJobTimeout;
localparam int KeysAbortDrop = 4;  // cycles for km_req to fall after an abort write

class rpk_tests_keys extends rpk_tests;

  // SLOT SHADOW
  // The key each slot holds by the interface note, null when empty
  rpk_key key_slot[rpk_pkg::NumSlots];

  // KEY STREAMS
  // Little-endian 64-bit words of a big-endian value. Returns 0 when a
  // nonzero byte lies above `count` words.
  function bit key_words_of(rpk_model_pkg::byte_q_t value, int count, output bit [63:0] words[$]);
    int size = value.size();
    words = {};
    for (int w = 0; w < count; w++) words.push_back('0);
    for (int i = 0; i < size; i++) begin
      int position = size - 1 - i;  // byte position from the least significant
      if (position >= 8 * count) begin
        if (value[i] != 0) return 0;
        continue;
      end
      words[position/8][8*(position%8)+:8] = value[i];
    end
    return 1;
  endfunction

  // The slot's fields in layout order, least significant word first
  function void key_stream(rpk_key key, output bit [63:0] stream[$]);
    bit [63:0] words[$];
    bit fits = 1;
    int s = key.words();
    int h = key.half();
    stream = {};
    if (key.rsa) begin
      fits &= key_words_of(key.n, s, words);
      stream = {stream, words};
      fits &= key_words_of(key.e, 1, words);
      stream = {stream, words};
      fits &= key_words_of(key.p, h, words);
      stream = {stream, words};
      fits &= key_words_of(key.q, h, words);
      stream = {stream, words};
      fits &= key_words_of(key.dp, h, words);
      stream = {stream, words};
      fits &= key_words_of(key.dq, h, words);
      stream = {stream, words};
      fits &= key_words_of(key.qinv, h, words);
      stream = {stream, words};
    end else begin
      fits &= key_words_of(key.n, s, words);
      stream = {stream, words};
      fits &= key_words_of(key.e, s, words);
      stream = {stream, words};
    end
    if (!fits) fw_fail($sformatf("key %s: a field does not fit its slot words", key.name));
  endfunction

  function int key_stream_length(rpk_key key);
    return key.rsa ? key.words() + 1 + 5 * key.half() : 2 * key.words();
  endfunction

  // Odd with a nonzero top word
  function bit key_field_good(rpk_model_pkg::byte_q_t value, int count);
    bit [63:0] words[$];
    if (!key_words_of(value, count, words)) return 0;
    return words[0][0] && words[count-1] != 0;
  endfunction

  // The load checks of the interface note, on the key's own fields
  function bit key_format_good(rpk_key key);
    if (!key_field_good(key.n, key.words())) return 0;
    if (key.rsa && !key_field_good(key.p, key.half())) return 0;
    if (key.rsa && !key_field_good(key.q, key.half())) return 0;
    return 1;
  endfunction

  // DECODE BY THE INTERFACE NOTE
  function logic [7:0] key_decode(rpk_model_pkg::rpk_desc d, bit secure);
    logic [7:0] op = d.opcode;
    bit blind = d.flags[rpk_pkg::FlagBlind];
    bit slot_exp = d.flags[rpk_pkg::FlagSlotExp];
    bit is_sec = op == 8'(rpk_pkg::OP_MODEXP_SEC);
    bit is_rsa = op == 8'(rpk_pkg::OP_RSA_CRT_PRIV);
    bit uses_slot = is_rsa || (is_sec && slot_exp);
    bit memory_exp = op == 8'(rpk_pkg::OP_MODEXP_PUB) || (is_sec && !slot_exp);
    bit uses_b = op == 8'(rpk_pkg::OP_MODMUL) || memory_exp;
    bit uses_n = op inside {8'(rpk_pkg::OP_MODMUL), 8'(rpk_pkg::OP_MODEXP_PUB), 8'(rpk_pkg::OP_MODINV)} ||
        (is_sec && !slot_exp);
    rpk_key key = key_slot[d.slot];
    int unsigned s = (int'(d.bits) + 63) / 64;
    int unsigned max_len = 8 * s;

    if (!(op inside {[8'h01 : 8'h07]})) return 8'(rpk_pkg::ST_BAD_OPCODE);
    if (d.flags[7:6] != 0) return 8'(rpk_pkg::ST_BAD_FLAGS);
    if (is_sec && blind && !slot_exp) return 8'(rpk_pkg::ST_BAD_FLAGS);
    if (!secure && (op == 8'(rpk_pkg::OP_KEY_LOAD) || op == 8'(rpk_pkg::OP_ZEROIZE) || uses_slot))
      return 8'(rpk_pkg::ST_PRIVILEGE);
    if (uses_slot && key == null) return 8'(rpk_pkg::ST_SLOT_EMPTY);
    if (uses_slot && (key.rsa != is_rsa || key.words() != int'(s) || (is_sec && blind && !key.prime)))
      return 8'(rpk_pkg::ST_SLOT_MISMATCH);

    // sizes
    if (op == 8'(rpk_pkg::OP_ZEROIZE)) return 8'(rpk_pkg::ST_OK);
    if (op == 8'(rpk_pkg::OP_KEY_LOAD)) begin
      if (d.bits > 4096 || d.bits < (d.flags[rpk_pkg::FlagKeyExp] ? 2 : 128))
        return 8'(rpk_pkg::ST_BAD_SIZE);
      return 8'(rpk_pkg::ST_OK);
    end
    if (d.bits < 2 || d.bits > 4096) return 8'(rpk_pkg::ST_BAD_SIZE);
    if (memory_exp && (d.ebits < 1 || d.ebits > 4096)) return 8'(rpk_pkg::ST_BAD_SIZE);
    if (is_sec && slot_exp && d.ebits != 0) return 8'(rpk_pkg::ST_BAD_SIZE);
    if (d.len_a > max_len) return 8'(rpk_pkg::ST_BAD_SIZE);
    if (op == 8'(rpk_pkg::OP_MODMUL) && d.len_b > max_len) return 8'(rpk_pkg::ST_BAD_SIZE);
    if (memory_exp && d.len_b > 8 * ((d.ebits + 63) / 64)) return 8'(rpk_pkg::ST_BAD_SIZE);
    if (uses_n && (d.len_n < 1 || d.len_n > max_len)) return 8'(rpk_pkg::ST_BAD_SIZE);
    if (d.len_out < (d.bits + 7) / 8 || d.len_out > max_len) return 8'(rpk_pkg::ST_BAD_SIZE);
    if (uses_slot && d.len_out != max_len) return 8'(rpk_pkg::ST_BAD_SIZE);

    // addresses
    if (rpk_model_pkg::rpk_model::address_bad(d.addr_a, d.len_a))
      return 8'(rpk_pkg::ST_BAD_ADDRESS);
    if (uses_b && rpk_model_pkg::rpk_model::address_bad(d.addr_b, d.len_b))
      return 8'(rpk_pkg::ST_BAD_ADDRESS);
    if (uses_n && rpk_model_pkg::rpk_model::address_bad(d.addr_n, d.len_n))
      return 8'(rpk_pkg::ST_BAD_ADDRESS);
    if (rpk_model_pkg::rpk_model::address_bad(d.addr_out, d.len_out))
      return 8'(rpk_pkg::ST_BAD_ADDRESS);
    return 8'(rpk_pkg::ST_OK);
  endfunction

  // PREDICTION
  // Decode, operand checks and result of a job against the slot shadow.
  // KEY_LOAD and ZEROIZE get their decode status here and their final
  // status from the caller. Product counts of an OK secret job are left
  // unpredicted. An RSA result is m^d mod n, so a key whose CRT fields
  // disagree with d (keys_bad.txt) is not predicted here.
  function rpk_model_pkg::rpk_prediction key_predict(rpk_model_pkg::rpk_job job);
    rpk_model_pkg::rpk_prediction x;
    rpk_model_pkg::rpk_desc d = job.desc;
    logic [7:0] op = d.opcode;
    bit slot_exp = d.flags[rpk_pkg::FlagSlotExp];
    string a_hex, b_hex, n_hex, e_hex;
    rpk_key key;

    x = new();
    x.status = key_decode(d, job.secure);
    x.products_known = 1;
    x.products1_known = 1;
    if (x.status != 8'(rpk_pkg::ST_OK) || op inside {8'(rpk_pkg::OP_KEY_LOAD), 8'(rpk_pkg::OP_ZEROIZE)})
      return x;

    fw_mem_read(d.addr_a, d.len_a, job.a);
    if (op == 8'(rpk_pkg::OP_MODMUL) || op == 8'(rpk_pkg::OP_MODEXP_PUB) ||
        op == 8'(rpk_pkg::OP_MODINV)) begin
      if (op != 8'(rpk_pkg::OP_MODINV)) fw_mem_read(d.addr_b, d.len_b, job.b);
      else job.b = {};
      fw_mem_read(d.addr_n, d.len_n, job.n);
      return rpk_model_pkg::rpk_model::predict(d, job.secure, job.a, job.b, job.n);
    end

    x.reads_operands = 1;
    a_hex = rpk_model_pkg::bytes_to_hex(job.a);
    if (op == 8'(rpk_pkg::OP_MODEXP_SEC) && !slot_exp) begin
      fw_mem_read(d.addr_b, d.len_b, job.b);
      fw_mem_read(d.addr_n, d.len_n, job.n);
      b_hex = rpk_model_pkg::bytes_to_hex(job.b);
      n_hex = rpk_model_pkg::bytes_to_hex(job.n);
      e_hex = rpk_model_pkg::rpk_bn_mask_bits(b_hex, int'(d.ebits));
      if (!rpk_model_pkg::rpk_bn_is_odd(n_hex)) x.status = 8'(rpk_pkg::ST_EVEN_MODULUS);
      else if (rpk_model_pkg::rpk_bn_num_bits(n_hex) != int'(d.bits))
        x.status = 8'(rpk_pkg::ST_MODULUS_LENGTH);
      else if (rpk_model_pkg::rpk_bn_cmp(a_hex, n_hex) >= 0)
        x.status = 8'(rpk_pkg::ST_OPERAND_RANGE);
    end else begin
      key = key_slot[d.slot];
      n_hex = rpk_model_pkg::bytes_to_hex(key.n);
      e_hex = rpk_model_pkg::bytes_to_hex(key.rsa ? key.d : key.e);
      if (rpk_model_pkg::rpk_bn_cmp(a_hex, n_hex) >= 0) x.status = 8'(rpk_pkg::ST_OPERAND_RANGE);
    end
    if (x.status != 8'(rpk_pkg::ST_OK)) return x;

    x.result_hex = rpk_model_pkg::rpk_bn_mod_exp(a_hex, e_hex, n_hex);
    x.products_known = 0;
    x.products1_known = 0;
    if (!rpk_model_pkg::hex_to_bytes(x.result_hex, int'(d.len_out), x.out))
      fw_fail($sformatf("model result %s does not fit %0d bytes", x.result_hex, d.len_out));
    return x;
  endfunction

  // POSTING
  // Like fw_post, with the prediction from the slot shadow. The output area
  // is filled whenever its address is valid, so any write to it shows.
  function void key_post_predicted(int ring, rpk_model_pkg::rpk_job job,
                                   rpk_model_pkg::rpk_prediction x);
    rpk_model_pkg::byte_q_t bytes;
    job.ring = ring;
    job.secure = fw_secure[ring];
    job.index = fw_prod[ring];
    job.phase = fw_prod_phase[ring];
    job.predicted = x;

    job.desc.to_bytes(bytes);
    fw_mem_write(fw_desc_base[ring] + 64'(64 * job.index), bytes);
    fw_allow_write(fw_cpl_base[ring] + 64'(16 * job.index), 16);

    if (job.desc.len_out != 0 &&
        !rpk_model_pkg::rpk_model::address_bad(job.desc.addr_out, job.desc.len_out)) begin
      u_mem.fill(job.desc.addr_out, job.desc.len_out, FwOutFill);
      if (x.status == 8'(rpk_pkg::ST_OK) && x.reads_operands || job.may_abort)
        fw_allow_write(job.desc.addr_out, job.desc.len_out);
    end

    fw_pending[ring].push_back(job);
    fw_prod[ring] = (fw_prod[ring] + 1) % fw_ring_entries(ring);
    if (fw_prod[ring] == 0) fw_prod_phase[ring] = !fw_prod_phase[ring];
  endfunction

  // Posts a job that may name a slot (MODEXP_SEC with SLOT_EXP,
  // RSA_CRT_PRIV) or any other opcode, predicted from the slot shadow
  function void key_post(int ring, rpk_model_pkg::rpk_job job);
    job.secure = fw_secure[ring];
    key_post_predicted(ring, job, key_predict(job));
  endfunction

  // JOB BUILDING
  function rpk_model_pkg::rpk_desc key_load_desc(int slot, rpk_key key);
    rpk_model_pkg::rpk_desc d = new();
    d.opcode = 8'(rpk_pkg::OP_KEY_LOAD);
    d.slot = 3'(slot);
    d.bits = 13'(key.bits);
    d.flags[rpk_pkg::FlagKeyExp] = !key.rsa;
    d.flags[rpk_pkg::FlagPrime] = !key.rsa && key.prime;
    return d;
  endfunction

  // A job on a slot with operand A and an output of len_out bytes
  function rpk_model_pkg::rpk_job key_job(logic [7:0] opcode, int slot, int bits,
                                          logic [7:0] flags, rpk_model_pkg::byte_q_t a,
                                          int len_out, int offset = 0);
    rpk_model_pkg::rpk_job job = fw_job(opcode, bits, 0);
    rpk_model_pkg::byte_q_t none;
    none = {};
    job.desc.flags = flags;
    job.desc.slot = 3'(slot);
    job.name = $sformatf("%s_slot%0d", rpk_model_pkg::opcode_name(opcode), slot);
    fw_place(job, a, none, none, len_out, offset, 0, 0, offset);
    return job;
  endfunction

  // RSA_CRT_PRIV or MODEXP_SEC with SLOT_EXP on a random base below the
  // key's modulus, with the whole 8s-byte output a slot job must write
  function rpk_model_pkg::rpk_job key_random_job(int slot, rpk_key key, logic [7:0] flags);
    rpk_model_pkg::byte_q_t a;
    logic [7:0] opcode = key.rsa ? 8'(rpk_pkg::OP_RSA_CRT_PRIV) : 8'(rpk_pkg::OP_MODEXP_SEC);
    int len = (key.bits + 7) / 8;
    if (!key.rsa) flags[rpk_pkg::FlagSlotExp] = 1;
    fw_random_below(key.n, len, a);
    return key_job(opcode, slot, key.bits, flags, a, 8 * key.words(), $urandom_range(0, 15));
  endfunction

  // RUNNING
  function rpk_pkg::record_t key_record(rpk_model_pkg::rpk_job job);
    rpk_model_pkg::byte_q_t bytes;
    fw_mem_read(fw_cpl_base[job.ring] + 64'(16 * job.index), 16, bytes);
    return rpk_model_pkg::record_from_bytes(bytes);
  endfunction

  // Runs one posted job to its record and returns its status
  task key_run_one(int ring, rpk_model_pkg::rpk_job job, longint unsigned timeout,
                   output logic [7:0] status);
    rpk_pkg::record_t record;
    fw_run(ring, timeout);
    record = key_record(job);
    status = record.status;
  endtask

  // Loads a slot from an arbitrary stream with km_last on word last_at
  // (-1 for none). The expected status follows from decode, the stream
  // shape and the key's load checks. The words the engine takes are
  // checked against the stream.
  task key_load_stream(int ring, int slot, rpk_key key, bit [63:0] words[$], int last_at,
                       output logic [7:0] status);
    rpk_model_pkg::rpk_job job = new();
    rpk_model_pkg::rpk_prediction x;
    int expected_words = key_stream_length(key);
    int taken_expected;
    int taken_least;
    bit decoded;
    bit [63:0] none[$];

    job.name = $sformatf("key_load_%s_slot%0d", key.name, slot);
    job.desc = key_load_desc(slot, key);
    job.secure = fw_secure[ring];
    x = key_predict(job);
    decoded = x.status == 8'(rpk_pkg::ST_OK);

    // Load checks: km_last must sit on the last expected word, and the
    // engine stops taking words at a misplaced km_last or after the last
    // expected word. A bad value may stop it as soon as the word arrives.
    taken_expected = 0;
    taken_least = 0;
    if (decoded) begin
      if (last_at >= 0 && last_at < expected_words - 1 && last_at < words.size()) begin
        x.status = 8'(rpk_pkg::ST_KEY_FORMAT);
        taken_expected = last_at + 1;
      end else if (words.size() < expected_words) begin
        fw_fail($sformatf("%s: a short stream without km_last would never end", job.name));
        x.status = 8'(rpk_pkg::ST_KEY_FORMAT);
        taken_expected = words.size();
      end else begin
        taken_expected = expected_words;
        if (last_at != expected_words - 1 || !key_format_good(key))
          x.status = 8'(rpk_pkg::ST_KEY_FORMAT);
      end
      taken_least = taken_expected;
      if (key_first_bad_word(key) >= 0 && key_first_bad_word(key) < taken_expected)
        taken_least = key_first_bad_word(key) + 1;
    end

    u_km.clear_log();
    u_km.load_stream(words, last_at);
    key_taken_now = 0;
    key_take_limit = taken_expected;
    key_load_open = decoded;
    key_post_predicted(ring, job, x);
    key_run_one(ring, job, KeysLoadTimeout, status);
    key_load_open = 0;

    // Slot state by the interface note
    if (decoded) key_slot[slot] = x.status == 8'(rpk_pkg::ST_OK) ? key.copy() : null;
    if (decoded && x.status == 8'(rpk_pkg::ST_OK)) key_watch_exponents(key);

    key_check_taken(job.name, words, taken_least, taken_expected);
    u_km.load_stream(none, -1);
  endtask

  // WORKING-HALF WATCH
  // The secret exponents (an EXP exponent, dp and dq) must never be written
  // into the working half. Words that the key scoreboard passes over as
  // ordinary data are watched only when `every_word` asks for all nonzero
  // words.
  function void key_watch_field(rpk_model_pkg::byte_q_t value, int count, string what,
                                bit every_word);
`ifndef RPK_GLS
    bit [63:0] words[$];
    void'(key_words_of(value, count, words));
    foreach (words[i]) begin
      if (every_word || u_key_sb.meaningful(words[i], 64))
        u_work.watch(words[i], $sformatf("word %0d of %s", i, what));
    end
`endif
  endfunction

  function void key_watch_exponents(rpk_key key, bit every_word = 0);
    if (key.rsa) begin
      key_watch_field(key.dp, key.half(), {"dp of ", key.name}, every_word);
      key_watch_field(key.dq, key.half(), {"dq of ", key.name}, every_word);
    end else begin
      key_watch_field(key.e, key.words(), {"the exponent of ", key.name}, every_word);
    end
  endfunction

  // Index in the stream of the first word that fails a load check, or -1
  function int key_first_bad_word(rpk_key key);
    bit [63:0] words[$];
    int s = key.words();
    int h = key.half();
    key_stream(key, words);
    if (!words[0][0]) return 0;
    if (words[s-1] == 0) return s - 1;
    if (!key.rsa) return -1;
    if (!words[s+1][0]) return s + 1;
    if (words[s+h] == 0) return s + h;
    if (!words[s+1+h][0]) return s + 1 + h;
    if (words[s+2*h] == 0) return s + 2 * h;
    return -1;
  endfunction

  // The engine took a prefix of the stream of least to most words
  function void key_check_taken(string what, bit [63:0] words[$], int least, int most);
    int taken = u_km.words_taken.size();
    int mismatch = -1;
    for (int i = 0; i < taken && i < words.size(); i++)
    if (u_km.words_taken[i] != words[i]) begin
      mismatch = i;
      break;
    end
    fw_check(taken >= least && taken <= most && mismatch < 0, $sformatf(
             "%s: key manager words taken %0d expected %0d to %0d, first mismatch at %0d",
             what,
             taken,
             least,
             most,
             mismatch
             ));
  endfunction

  task key_load(int ring, int slot, rpk_key key, output logic [7:0] status);
    bit [63:0] words[$];
    key_stream(key, words);
    key_load_stream(ring, slot, key, words, words.size() - 1, status);
  endtask

  task zeroize(int ring, int slot, bit all, output logic [7:0] status);
    rpk_model_pkg::rpk_job job = fw_job(8'(rpk_pkg::OP_ZEROIZE), 0, 0);
    rpk_model_pkg::rpk_prediction x;
    job.name = all ? "zeroize_all" : $sformatf("zeroize_slot%0d", slot);
    job.desc.slot = 3'(slot);
    job.desc.flags[rpk_pkg::FlagAll] = all;
    job.secure = fw_secure[ring];
    x = key_predict(job);
    key_post_predicted(ring, job, x);
    key_run_one(ring, job, KeysLoadTimeout, status);
    if (x.status == 8'(rpk_pkg::ST_OK))
      for (int k = 0; k < rpk_pkg::NumSlots; k++) if (all || k == slot) key_slot[k] = null;
  endtask

  // VAULT READ-BACK
  // Slot k's word i is vault word 256k + i, in bank 2 + (i & 1) at row
  // (256k + i) >> 1. The banks are read by hierarchical name, with no
  // port cycle.
  function logic [63:0] key_vault_word(int slot, int i);
    int vault = rpk_pkg::SlotWords * slot + i;
    int row = vault >> 1;
`ifdef RPK_GLS
    // At gate level each bank is four macro models of 256 rows.
    logic [7:0] line = row[7:0];
    case ({vault[0], row[9:8]})
      3'b000: return dut.\u_spad.g_bank[2].u_ram.g_macro[0].u_macro .mem[line];
      3'b001: return dut.\u_spad.g_bank[2].u_ram.g_macro[1].u_macro .mem[line];
      3'b010: return dut.\u_spad.g_bank[2].u_ram.g_macro[2].u_macro .mem[line];
      3'b011: return dut.\u_spad.g_bank[2].u_ram.g_macro[3].u_macro .mem[line];
      3'b100: return dut.\u_spad.g_bank[3].u_ram.g_macro[0].u_macro .mem[line];
      3'b101: return dut.\u_spad.g_bank[3].u_ram.g_macro[1].u_macro .mem[line];
      3'b110: return dut.\u_spad.g_bank[3].u_ram.g_macro[2].u_macro .mem[line];
      default: return dut.\u_spad.g_bank[3].u_ram.g_macro[3].u_macro .mem[line];
    endcase
`else
    if (vault[0]) return dut.u_spad.g_bank[3].u_ram.mem[row];
    return dut.u_spad.g_bank[2].u_ram.mem[row];
`endif
  endfunction

  // Counts the nonzero words of a slot
  function int key_vault_nonzero(int slot);
    int count = 0;
    for (int i = 0; i < rpk_pkg::SlotWords; i++) if (key_vault_word(slot, i) != 0) count++;
    return count;
  endfunction

  // A result such as n - 1 repeats every word of the public modulus but the
  // lowest. A test that expects one exempts the modulus words first, so the
  // key scoreboard does not report them as a leak.
  function void key_exempt_modulus(rpk_key key, string why);
    bit [63:0] words[$];
    void'(key_words_of(key.n, key.words(), words));
    foreach (words[i]) u_key_sb.exempt(words[i], {key.name, " modulus, ", why});
  endfunction

  // Every slot is empty after reset
  function void key_forget_slots();
    foreach (key_slot[k]) key_slot[k] = null;
  endfunction

  // Header word of a full slot
  function logic [63:0] key_header(rpk_key key);
    rpk_pkg::slot_header_t header = '0;
    bit [63:0] e[$];
    header.kind = key.rsa ? rpk_pkg::KEY_RSA : rpk_pkg::KEY_EXP;
    header.prime = !key.rsa && key.prime;
    header.words = 7'(key.words());
    if (key.rsa) begin
      void'(key_words_of(key.e, 1, e));
      for (int b = 63; b >= 0; b--)
      if (e[0][b]) begin
        header.ebits = 7'(b + 1);
        break;
      end
    end
    return 64'(header);
  endfunction

  // The slot holds the header and the stream in layout order
  function void key_check_vault(int slot, rpk_key key, string where);
    bit [63:0] words[$];
    int bad = 0;
    int first = -1;
    key_stream(key, words);
    if (key_vault_word(slot, 0) != key_header(key)) begin
      bad++;
      first = 0;
    end
    foreach (words[i])
    if (key_vault_word(slot, i + 1) != words[i]) begin
      if (first < 0) first = i + 1;
      bad++;
    end
    fw_check(bad == 0, $sformatf(
             "%s: slot %0d differs from the layout of key %s in %0d words, first word %0d (%016h, expected %016h)",
             where,
             slot,
             key.name,
             bad,
             first,
             first < 0 ? 64'h0 : key_vault_word(slot, first),
             first <= 0 ? key_header(key) : words[first-1]
             ));
  endfunction

  function void key_check_swept(int slot, string where);
    int count = key_vault_nonzero(slot);
    fw_check(count == 0, $sformatf("%s: slot %0d holds %0d nonzero words", where, slot, count));
  endfunction

  // KEY MANAGER WATCH
  // Sampled DriveSkew after every edge, so each sample is the value the
  // signal holds for that whole cycle.
  bit key_load_open = 0;
  int key_take_limit = -1;
  int key_taken_now = 0;
  bit key_watching = 0;

  task key_watch_km();
    bit limit_reached = 0;
    key_watching = 1;
    forever begin
      @(posedge clk);
      drive_slot();
      if (km_ready && !km_req) fw_fail("km_ready high with km_req low");
      if (rst_n && km_req && !key_load_open) fw_fail("km_req high with no KEY_LOAD running");
      if (rst_n && km_req && limit_reached)
        fw_fail($sformatf("km_req high after the last of %0d words was taken", key_take_limit));
      if (rst_n && km_valid && km_ready) key_taken_now++;
      limit_reached = key_load_open && key_take_limit >= 0 && key_taken_now >= key_take_limit;
    end
  endtask

  task key_watch_start();
    if (key_watching) return;
    fork
      key_watch_km();
    join_none
    wait_cycles(1);
  endtask

  // Waits until the engine has taken at least `count` key words
  task key_wait_taken(int count, longint unsigned timeout, output bit reached);
    longint unsigned start = cycle_now();
    reached = 0;
    while (u_km.words_taken.size() < count) begin
      if (cycle_now() - start > timeout) begin
        fw_fail($sformatf("only %0d of %0d key words taken within %0d cycles",
                          u_km.words_taken.size(), count, timeout));
        return;
      end
      wait_cycles(1);
    end
    reached = 1;
  endtask

  // ABORT OF A KEY_LOAD
  // Sends the key slowly, aborts once `after` words are taken, and checks
  // that km_req falls within KeysAbortDrop cycles of the abort's access phase. The slot must be
  // empty and swept.
  task key_load_abort(int ring, int slot, rpk_key key, int after);
    rpk_model_pkg::rpk_job job = new();
    rpk_model_pkg::rpk_prediction x;
    bit [63:0] words[$];
    bit reached, done;
    logic [7:0] status;
    bit [63:0] none[$];

    key_stream(key, words);
    job.name = $sformatf("key_load_abort_%s_slot%0d", key.name, slot);
    job.desc = key_load_desc(slot, key);
    job.secure = fw_secure[ring];
    job.may_abort = 1;
    x = key_predict(job);
    fw_check(x.status == 8'(rpk_pkg::ST_OK), {job.name, ": the load must pass decode"});

    u_km.clear_log();
    u_km.set_rate(5);
    u_km.load_stream(words, words.size() - 1);
    key_taken_now = 0;
    key_take_limit = words.size();
    key_load_open = 1;
    key_post_predicted(ring, job, x);
    fw_doorbell(ring);
    key_wait_taken(after, KeysLoadTimeout, reached);
    fw_write(fw_ring_reg(ring, FwAbort), 32'h1);
    for (int wait_count = 0; km_req && wait_count < KeysAbortDrop; wait_count++) wait_cycles(1);
    fw_check(!km_req || u_km.words_taken.size() >= words.size(), $sformatf(
             "%s: km_req still high %0d cycles after the abort write, %0d words taken",
             job.name, KeysAbortDrop, u_km.words_taken.size()));
    key_load_open = 0;

    fw_wait_ring(ring, KeysLoadTimeout, done);
    if (done) fw_check_ring(ring);
    status = key_record(job).status;
    u_km.set_rate(100);
    u_km.load_stream(none, -1);

    if (status == 8'(rpk_pkg::ST_OK)) begin
      key_slot[slot] = key.copy();
      key_watch_exponents(key);
      $display("NOTE: %s completed before the abort landed", job.name);
    end else begin
      key_slot[slot] = null;
      fw_check(status == 8'(rpk_pkg::ST_ABORTED), $sformatf("%s: status %s", job.name,
               rpk_model_pkg::status_name(status)));
      key_check_swept(slot, job.name);
    end
    fw_ring_enable(ring, 1);
  endtask

  // A slot job that must pass, run alone
  task key_use(int ring, int slot, logic [7:0] flags = 8'h00);
    rpk_model_pkg::rpk_job job;
    if (key_slot[slot] == null) begin
      fw_fail($sformatf("key_use: slot %0d is empty in the shadow", slot));
      return;
    end
    job = key_random_job(slot, key_slot[slot], flags);
    key_post(ring, job);
    fw_run(ring, KeysJobTimeout);
  endtask

  // A job on an empty slot, expecting SLOT_EMPTY
  task key_use_empty(int ring, int slot, int bits);
    rpk_model_pkg::rpk_job job;
    rpk_model_pkg::byte_q_t a;
    a = {8'h05};
    job = key_job(8'(rpk_pkg::OP_RSA_CRT_PRIV), slot, bits, 8'h00, a, (bits + 7) / 8);
    key_post(ring, job);
    fw_check(job.predicted.status == 8'(rpk_pkg::ST_SLOT_EMPTY), $sformatf(
             "slot %0d is not empty in the shadow", slot));
    fw_run(ring, KeysJobTimeout);
  endtask

  // TEST SETUP
  // Ring 0 secure, ring 1 non-secure
  task key_setup();
    test_start();
    fw_ring_setup(0, 4, 1);
    fw_ring_setup(1, 4, 0);
    key_forget_slots();
    key_watch_start();
  endtask

  // Loads a good key that must pass, then uses it
  task key_load_good(int ring, int slot, rpk_key key, bit use_it);
    logic [7:0] status;
    key_load(ring, slot, key, status);
    if (status == 8'(rpk_pkg::ST_OK)) key_check_vault(slot, key, "after KEY_LOAD");
    if (use_it && status == 8'(rpk_pkg::ST_OK)) key_use(ring, slot);
  endtask

  // KEY_LOAD TEST
  // Error cases of the load, each followed by a good load into the same
  // slot and a job on it
  task test_key_load_errors();
    rpk_key rsa_keys[$], exp_keys[$], bad_keys[$];
    rpk_key rsa, exp_key, bad;
    bit [63:0] words[$], longer[$];
    logic [7:0] status;
    int slot = 0;
    int len;

    keys_read("keys_rsa.txt", rsa_keys);
    keys_read("keys_exp.txt", exp_keys);
    keys_read("keys_bad.txt", bad_keys);
    rsa = keys_find(rsa_keys, "rsa576_0");
    exp_key = keys_find(exp_keys, "exp128_0");
    if (rsa == null || exp_key == null) return;
    key_setup();
    key_stream(rsa, words);
    len = words.size();

    // short stream, km_last on its own last word
    u_km.set_rate($urandom_range(20, 100));
    slot = $urandom_range(0, 7);
    key_expect_load(0, slot, rsa, words[0:len-5], len - 5, "short stream");
    key_load_good(0, slot, rsa, 1);

    // long stream
    longer = words;
    longer.push_back(64'h0123_4567_89ab_cdef);
    longer.push_back(64'hfedc_ba98_7654_3210);
    key_expect_load(0, slot, rsa, longer, len + 1, "long stream");
    key_load_good(0, slot, exp_key, 1);

    // km_last missing, then km_last early
    key_expect_load(0, slot, rsa, words, -1, "km_last missing");
    key_load_good(0, slot, rsa, 1);
    key_expect_load(0, slot, rsa, words, len / 2, "km_last early");
    key_load_good(0, slot, rsa, 1);
    key_expect_load(0, slot, rsa, words, 0, "km_last on the first word");
    key_load_good(0, slot, rsa, 1);

    // bad values
    foreach (bad_keys[i]) begin
      bad = bad_keys[i];
      if (key_format_good(bad)) continue;
      key_stream(bad, words);
      u_km.set_rate($urandom_range(20, 100));
      key_expect_load(0, slot, bad, words, words.size() - 1, bad.name);
      key_load_good(0, slot, bad.rsa ? rsa : exp_key, 1);
      slot = (slot + 1) % rpk_pkg::NumSlots;
    end

    // even EXP modulus made from a good key
    bad = exp_key.copy();
    bad.name = "exp128_even";
    bad.n[bad.n.size()-1][0] = 0;
    key_stream(bad, words);
    key_expect_load(0, slot, bad, words, words.size() - 1, bad.name);
    key_load_good(0, slot, exp_key, 1);

    // abort in mid-stream
    for (int i = 0; i < 3; i++) begin
      slot = $urandom_range(0, 7);
      key_load_abort(0, slot, rsa, $urandom_range(1, len - 2));
      if (key_slot[slot] == null) key_use_empty(0, slot, rsa.bits);
      key_load_good(0, slot, rsa, 1);
    end

    // reset in mid-stream
    key_load_reset(rsa, len / 3);
    key_load_good(0, 5, rsa, 1);
    key_load_good(0, 6, exp_key, 1);

    fw_finish("key_load");
  endtask

  // A load that must end in KEY_FORMAT. km_req must fall after the last
  // word the engine may take.
  task key_expect_load(int ring, int slot, rpk_key key, bit [63:0] words[$], int last_at,
                       string what);
    logic [7:0] status;
    key_load_stream(ring, slot, key, words, last_at, status);
    fw_check(status == 8'(rpk_pkg::ST_KEY_FORMAT), $sformatf(
             "%s: KEY_LOAD status %s, expected KEY_FORMAT", what, rpk_model_pkg::status_name(status)));
    if (status != 8'(rpk_pkg::ST_OK)) key_check_swept(slot, what);
    key_use_empty(ring, slot, key.bits);
  endtask

  // Resets the block once `after` words of a slow load are taken. Every
  // slot is empty after reset, km_req stays low through the reset sweep
  // while the key manager offers words, and the vault is clear after it.
  task key_load_reset(rpk_key key, int after);
    rpk_model_pkg::rpk_job job = new();
    rpk_model_pkg::rpk_prediction x;
    bit [63:0] words[$];
    bit reached;
    logic [31:0] value;
    longint unsigned start;
    bit [63:0] none[$];

    key_stream(key, words);
    job.name = "key_load_reset";
    job.desc = key_load_desc(2, key);
    job.secure = 1;
    x = key_predict(job);
    u_km.clear_log();
    u_km.set_rate(5);
    u_km.load_stream(words, words.size() - 1);
    key_taken_now = 0;
    key_take_limit = words.size();
    key_load_open = 1;
    key_post_predicted(0, job, x);
    fw_doorbell(0);
    key_wait_taken(after, KeysLoadTimeout, reached);
    dut_reset(16, 1);
    key_load_open = 0;
    fw_pending[0].delete();
    fw_pending[1].delete();
    u_mem.clear_logs();
    key_forget_slots();

    // The key manager offers a fresh stream through the reset sweep
    u_km.clear_log();
    u_km.set_rate(100);
    u_km.load_stream(words, words.size() - 1);
    start = cycle_now();
    forever begin
      fw_read(FwRegStatus, value);
      if (!value[0] || cycle_now() - start > TestSweepTimeout) break;
    end
    fw_check(!value[0], "reset sweep did not end");
    fw_check(u_km.words_taken.size() == 0, $sformatf(
             "%0d key words taken after reset with no KEY_LOAD", u_km.words_taken.size()));
    for (int k = 0; k < rpk_pkg::NumSlots; k++) key_check_swept(k, "after the reset sweep");
    u_km.load_stream(none, -1);
    fw_ring_setup(0, 4, 1);
    fw_ring_setup(1, 4, 0);
    key_use_empty(0, 2, key.bits);
  endtask

  // Good loads of every key of one size (BITS), or of every key at BITS=0
  // up to 1,024 bits. A job follows where it is short.
  task test_key_load_sizes(int bits);
    rpk_key keys[$], more[$];
    int slot = 0;
    int loaded = 0;
    keys_read("keys_rsa.txt", keys);
    keys_read("keys_exp.txt", more);
    keys = {keys, more};
    key_setup();
    foreach (keys[i]) begin
      rpk_key key = keys[i];
      bit short_job = key.rsa ? key.bits <= 2048 : key.bits <= 1000;
      if (bits == 0 ? key.bits > 1024 : key.bits != bits) continue;
      u_km.set_rate($urandom_range(10, 100));
      key_load_good(0, slot, key, short_job);
      slot = (slot + 1) % rpk_pkg::NumSlots;
      loaded++;
    end
    fw_check(loaded > 0, $sformatf("no key of %0d bits in the key files", bits));
    fw_finish("key_load");
  endtask

  // SLOT REJECT TEST
  // Slot 0 empty, 1 RSA, 2 EXP, 3 prime EXP. Every opcode with every flag
  // combination of BLIND, VERIFY and SLOT_EXP against every slot, at the
  // slot's size, at a wrong one and at a smaller one of the same s, from
  // both rings. The output length is ceil(bits/8), so a slot job at the
  // smaller size fails on len_out.
  function rpk_model_pkg::rpk_job key_reject_job(logic [7:0] opcode, int slot, int bits,
                                                 logic [7:0] flags);
    rpk_model_pkg::rpk_job job;
    rpk_model_pkg::byte_q_t n, a, b;
    int len = (bits + 7) / 8;
    bit slot_exp = flags[rpk_pkg::FlagSlotExp];
    bit memory_exp = opcode == 8'(rpk_pkg::OP_MODEXP_PUB) ||
        (opcode == 8'(rpk_pkg::OP_MODEXP_SEC) && !slot_exp);
    job = fw_job(opcode, bits, memory_exp ? 64 : 0);
    job.desc.flags = flags;
    job.desc.slot = 3'(slot);
    job.name = $sformatf("reject_%s_slot%0d_bits%0d_flags%02h", rpk_model_pkg::opcode_name(opcode),
                         slot, bits, flags);
    if (key_slot[slot] != null && key_slot[slot].bits == bits) n = key_slot[slot].n;
    else fw_random_modulus(bits, n);
    fw_random_below(n, len, a);
    if (opcode == 8'(rpk_pkg::OP_MODMUL)) fw_random_below(n, len, b);
    else if (memory_exp) b = {8'h01, 8'h00, 8'h01};
    else b = {};
    if (opcode == 8'(rpk_pkg::OP_KEY_LOAD)) job.desc.flags[rpk_pkg::FlagKeyExp] = 1;
    fw_place(job, a, b, n, len, $urandom_range(0, 15), 0, 0, $urandom_range(0, 15));
    return job;
  endfunction

  task test_slot_reject();
    rpk_key rsa_keys[$], exp_keys[$];
    rpk_model_pkg::rpk_job jobs[$];
    rpk_model_pkg::rpk_job batch[$];
    logic [7:0] opcodes[$];
    logic [7:0] status;
    int counts[string];
    int bits_of_slot[4];
    int short_of_slot[4];
    int load_sizes[$] = '{0, 1, 64, 127, 4097, 8191, 'h10000, 'h10001, 'h11001, 'h11fff};

    keys_read("keys_rsa.txt", rsa_keys);
    keys_read("keys_exp.txt", exp_keys);
    key_setup();
    zeroize(0, 0, 1, status);
    fw_check(status == 8'(rpk_pkg::ST_OK), "ZEROIZE ALL before the matrix");
    key_load_good(0, 1, keys_find(rsa_keys, "rsa576_0"), 0);
    key_load_good(0, 2, keys_find(exp_keys, "exp128_0"), 0);
    key_load_good(0, 3, keys_find(exp_keys, "prime128"), 0);
    bits_of_slot = '{128, 576, 128, 128};
    short_of_slot = '{100, 520, 100, 100};

    opcodes = {8'h00, 8'h08, 8'hff, 8'(rpk_pkg::OP_MODMUL), 8'(rpk_pkg::OP_MODEXP_PUB),
               8'(rpk_pkg::OP_MODEXP_SEC), 8'(rpk_pkg::OP_RSA_CRT_PRIV), 8'(rpk_pkg::OP_MODINV),
               8'(rpk_pkg::OP_KEY_LOAD), 8'(rpk_pkg::OP_ZEROIZE)};

    for (int ring = 0; ring < 2; ring++) begin
      foreach (opcodes[o]) begin
        for (int slot = 0; slot < 4; slot++) begin
          for (int combo = 0; combo < 9; combo++) begin
            for (int size = 0; size < 3; size++) begin
              logic [7:0] flags = combo == 8 ? 8'h40 : 8'(combo[2:0]);
              int bits = size == 0 ? bits_of_slot[slot] : size == 1 ? 200 : short_of_slot[slot];
              rpk_model_pkg::rpk_job job = key_reject_job(opcodes[o], slot, bits, flags);
              logic [7:0] expected;
              job.secure = fw_secure[ring];
              expected = key_decode(job.desc, job.secure);

              // A KEY_LOAD or ZEROIZE that passes decode would change the
              // slots, and the key_load and zeroize tests run those
              if (expected == 8'(rpk_pkg::ST_OK) &&
                  opcodes[o] inside {8'(rpk_pkg::OP_KEY_LOAD), 8'(rpk_pkg::OP_ZEROIZE)})
                continue;

              // Accepted jobs compute, so one in four is kept to bound the
              // run time. Every rejected job is kept.
              if (expected == 8'(rpk_pkg::ST_OK) && $urandom_range(0, 3) != 0) continue;
              job.ring = ring;
              jobs.push_back(job);
              counts[rpk_model_pkg::status_name(expected)]++;
            end
          end
        end
      end
    end

    // KEY_LOAD sizes: RSA from 128 bits, EXP from 2, both up to 4,096
    foreach (load_sizes[i]) begin
      rpk_model_pkg::rpk_job job = fw_job(8'(rpk_pkg::OP_KEY_LOAD), load_sizes[i][12:0], 0);
      job.desc.flags[rpk_pkg::FlagKeyExp] = load_sizes[i][16];
      job.desc.slot = 3'($urandom_range(0, 7));
      job.name = $sformatf("reject_KEY_LOAD_%s_bits%0d", load_sizes[i][16] ? "exp" : "rsa",
                           load_sizes[i][12:0]);
      job.secure = 1;
      job.ring = 0;
      counts[rpk_model_pkg::status_name(key_decode(job.desc, 1))]++;
      fw_check(key_decode(job.desc, 1) == 8'(rpk_pkg::ST_BAD_SIZE), {job.name, " must be BAD_SIZE"});
      jobs.push_back(job);
    end
    foreach (counts[name]) $display("SLOT_REJECT expected %s: %0d jobs", name, counts[name]);

    // Ring batches of up to 15 jobs, then every rejected job's output area
    while (jobs.size() != 0) begin
      batch = {};
      for (int i = 0; i < 15 && jobs.size() != 0; i++) begin
        rpk_model_pkg::rpk_job job = jobs.pop_front();
        if (batch.size() != 0 && job.ring != batch[0].ring) begin
          jobs.push_front(job);
          break;
        end
        key_post(job.ring, job);
        batch.push_back(job);
      end
      fw_run(batch[0].ring, KeysJobTimeout);
      foreach (batch[i]) key_check_untouched(batch[i]);
    end
    fw_finish("slot_reject");
  endtask

  function void key_check_untouched(rpk_model_pkg::rpk_job job);
    rpk_model_pkg::byte_q_t out;
    int written = 0;
    if (job.predicted.status == 8'(rpk_pkg::ST_OK) || job.desc.len_out == 0) return;
    fw_mem_read(job.desc.addr_out, job.desc.len_out, out);
    foreach (out[i]) if (out[i] !== 8'(FwOutFill)) written++;
    fw_check(written == 0, $sformatf("%s: %0d output bytes written on a rejected job", job.name,
                                     written));
  endfunction

  // ZEROIZE TEST
  task test_zeroize();
    rpk_key rsa_keys[$], exp_keys[$];
    rpk_key loaded[rpk_pkg::NumSlots];
    logic [7:0] status;
    string names[rpk_pkg::NumSlots];
    int slot;

    keys_read("keys_rsa.txt", rsa_keys);
    keys_read("keys_exp.txt", exp_keys);
    key_setup();
    names = '{"rsa576_0", "exp128_0", "prime128", "rsa192_0", "exp1000_0", "rsa1024_0", "exp61_0",
              "prime256"};

    // one slot
    key_fill_slots(rsa_keys, exp_keys, names, loaded);
    slot = $urandom_range(0, 7);
    zeroize(0, slot, 0, status);
    fw_check(status == 8'(rpk_pkg::ST_OK), $sformatf("ZEROIZE of slot %0d: %s", slot,
             rpk_model_pkg::status_name(status)));
    key_check_swept(slot, "ZEROIZE of one slot");
    for (int k = 0; k < rpk_pkg::NumSlots; k++)
      if (k != slot && loaded[k] != null) key_check_vault(k, loaded[k], "beside a ZEROIZE");
    key_use_empty(0, slot, loaded[slot].bits);
    key_use(0, (slot + 1) % rpk_pkg::NumSlots);

    // from the non-secure ring
    zeroize(1, (slot + 1) % rpk_pkg::NumSlots, 0, status);
    fw_check(status == 8'(rpk_pkg::ST_PRIVILEGE), "non-secure ZEROIZE must give PRIVILEGE");
    key_check_vault((slot + 1) % rpk_pkg::NumSlots, loaded[(slot+1)%rpk_pkg::NumSlots],
                    "after a refused ZEROIZE");

    // every slot
    zeroize(0, $urandom_range(0, 7), 1, status);
    fw_check(status == 8'(rpk_pkg::ST_OK), "ZEROIZE ALL");
    for (int k = 0; k < rpk_pkg::NumSlots; k++) begin
      key_check_swept(k, "ZEROIZE ALL");
      key_use_empty(0, k, loaded[k].bits);
    end

    // aborts of ZEROIZE
    for (int i = 0; i < 4; i++) begin
      key_fill_slots(rsa_keys, exp_keys, names, loaded);
      key_zeroize_abort(0, $urandom_range(0, 7), i % 2 == 0, $urandom_range(20, 600), loaded);
    end

    // aborts of KEY_LOAD into a full slot
    key_fill_slots(rsa_keys, exp_keys, names, loaded);
    for (int i = 0; i < 2; i++) begin
      slot = $urandom_range(0, 7);
      key_load_abort(0, slot, keys_find(rsa_keys, "rsa1024_1"), $urandom_range(2, 30));
      if (key_slot[slot] == null) key_use_empty(0, slot, 1024);
    end
    fw_finish("zeroize");
  endtask

  task key_fill_slots(rpk_key rsa_keys[$], rpk_key exp_keys[$], string names[rpk_pkg::NumSlots],
                      output rpk_key loaded[rpk_pkg::NumSlots]);
    for (int k = 0; k < rpk_pkg::NumSlots; k++) begin
      rpk_key key = null;
      foreach (rsa_keys[i]) if (rsa_keys[i].name == names[k]) key = rsa_keys[i];
      foreach (exp_keys[i]) if (exp_keys[i].name == names[k]) key = exp_keys[i];
      loaded[k] = key;
      if (key == null) begin
        fw_fail({"no key named ", names[k]});
        continue;
      end
      key_load_good(0, k, key, 0);
    end
  endtask

  // Aborts a ZEROIZE `delay` cycles after its doorbell. Each slot it names
  // must end either swept and empty or untouched and full, and a job on it
  // must agree.
  task key_zeroize_abort(int ring, int slot, bit all, int delay, rpk_key loaded[rpk_pkg::NumSlots]);
    rpk_model_pkg::rpk_job job = fw_job(8'(rpk_pkg::OP_ZEROIZE), 0, 0);
    rpk_model_pkg::rpk_prediction x;
    bit done;
    logic [7:0] status;

    job.name = $sformatf("zeroize_abort_%s_delay%0d", all ? "all" : "one", delay);
    job.desc.slot = 3'(slot);
    job.desc.flags[rpk_pkg::FlagAll] = all;
    job.secure = fw_secure[ring];
    job.may_abort = 1;
    x = key_predict(job);
    key_post_predicted(ring, job, x);
    fw_doorbell(ring);
    wait_cycles(delay);
    fw_write(fw_ring_reg(ring, FwAbort), 32'h1);
    fw_wait_ring(ring, KeysLoadTimeout, done);
    if (done) fw_check_ring(ring);
    status = key_record(job).status;
    fw_ring_enable(ring, 1);

    for (int k = 0; k < rpk_pkg::NumSlots; k++) begin
      int nonzero;
      if (!(all || k == slot)) continue;
      nonzero = key_vault_nonzero(k);
      if (nonzero == 0) key_slot[k] = null;
      else begin
        key_check_vault(k, loaded[k], {job.name, ": a slot not swept must be untouched"});
        fw_check(status == 8'(rpk_pkg::ST_ABORTED), {job.name,
                 ": a completed ZEROIZE left a slot unswept"});
      end
      if (key_slot[k] == null) key_use_empty(ring, k, loaded[k].bits);
    end
    $display("NOTE: %s ended %s", job.name, rpk_model_pkg::status_name(status));
  endtask

  // KEY SCOREBOARD SELF-TEST
  // Planted words: a word the engine writes as part of a MODMUL result, in
  // either byte order, inside a beat and across two beats, and a register
  // value on PRDATA. Each must be reported, and a low-entropy word must not.
  function logic [63:0] key_random_word();
    logic [63:0] w;
    do w = {$urandom, $urandom}; while ($countones(w) < 20 || $countones(w) > 44);
    return w;
  endfunction

  task key_plant_output(int position, bit little, logic [63:0] w, int expected_reports);
    rpk_model_pkg::rpk_job job;
    rpk_model_pkg::byte_q_t n, a, b;
    int reports;
    fw_random_modulus(512, n);
    fw_random_below(n, 64, a);
    a[0] = 8'h00;
    for (int k = 0; k < 8; k++) a[position+k] = little ? w[8*k+:8] : w[8*(7-k)+:8];
    b = {8'h01};
    job = fw_job(8'(rpk_pkg::OP_MODMUL), 512, 0);
    job.name = $sformatf("plant_%s_byte%0d", little ? "le" : "be", position);
    fw_place(job, a, b, n, 64);
    u_key_sb.add_word(w);
    fw_post(0, job);
    fw_run(0, KeysJobTimeout);
    reports = u_key_sb.claim_reports();
    fw_check(expected_reports == 0 ? reports == 0 : reports >= expected_reports, $sformatf(
             "%s: word %016h gave %0d scoreboard reports, expected %s%0d",
             job.name, w, reports, expected_reports == 0 ? "" : "at least ", expected_reports));
  endtask

  // A MODMUL whose result holds a watched word at word 3, either only in
  // the result (a = T/2, b = 2) or also in operand a (a = T, b = 1)
  task key_plant_work(logic [63:0] w, bit in_memory);
`ifdef RPK_GLS
    fw_fail("the work monitor is not built at gate level");
`else
    rpk_model_pkg::rpk_job job;
    rpk_model_pkg::byte_q_t n, t, a, b;
    int leaks;
    int excused_before;
    bit carry;
    fw_random_modulus(512, n);
    fw_random_below(n, 64, t);
    t[0] = 8'h00;
    for (int k = 0; k < 8; k++) t[32+k] = w[8*(7-k)+:8];
    t[63] = t[63] & 8'hfe;
    if (in_memory) begin
      a = t;
      b = {8'h01};
    end else begin
      a = t;
      carry = 0;
      foreach (a[i]) begin
        bit low = a[i][0];
        a[i] = {carry, a[i][7:1]};
        carry = low;
      end
      b = {8'h02};
    end
    job = fw_job(8'(rpk_pkg::OP_MODMUL), 512, 0);
    job.name = $sformatf("plant_work_%s", in_memory ? "operand" : "result");
    fw_place(job, a, b, n, 64);
    u_work.watch(w, "a planted word");
    excused_before = u_work.excused;
    fw_check(in_memory == u_mem.holds_word(w), $sformatf(
             "%s: word %016h in memory %0d before the job", job.name, w, u_mem.holds_word(w)));
    fw_post(0, job);
    fw_run(0, KeysJobTimeout);
    leaks = u_work.claim_leaks();
    if (in_memory)
      fw_check(leaks == 0 && u_work.excused > excused_before, $sformatf(
               "%s: word %016h gave %0d leaks and %0d excused writes, expected 0 and some",
               job.name, w, leaks, u_work.excused - excused_before));
    else
      fw_check(leaks >= 1, $sformatf("%s: word %016h gave %0d leaks, expected at least 1",
                                     job.name, w, leaks));
`endif
  endtask

  task test_key_scoreboard();
    logic [63:0] w;
    logic [31:0] value;
    int reports;
    test_start();
    fw_ring_setup(0, 4, 1);
    $display("NOTE: the key scoreboard reports below are planted and counted by the test");

    // W beats, the output starting at a 256-byte boundary
    key_plant_output(3, 0, key_random_word(), 1);
    key_plant_output(3, 1, key_random_word(), 1);
    key_plant_output(12, 0, key_random_word(), 1);
    key_plant_output(29, 1, key_random_word(), 1);
    key_plant_output(40, 0, 64'h0000_0100_0001_0001, 0);

    // PRDATA, both halves
    for (int half = 0; half < 2; half++) begin
      w = key_random_word();
      value = half ? w[63:32] : w[31:0];
      value[5:0] = 6'h00;
      while ($countones(value) < 10) value |= 32'(1) << $urandom_range(6, 31);
      if (half) w[63:32] = value;
      else w[31:0] = value;
      fw_write(fw_ring_reg(2, FwDescBaseLo), value);
      u_key_sb.add_word(w);
      fw_read(fw_ring_reg(2, FwDescBaseLo), value);
      reports = u_key_sb.claim_reports();
      fw_check(reports == 1, $sformatf("PRDATA %08h of key word %016h gave %0d reports, expected 1",
                                       value, w, reports));
    end

    // Working-half writes, reported only when the word is not in memory
    $display("NOTE: the work monitor reports below are planted and counted by the test");
    key_plant_work(key_random_word(), 0);
    key_plant_work(key_random_word(), 1);
    fw_finish("key_scoreboard");
  endtask

  // VAULT READ DATA AT THE RECORD
  // Read data of banks 2 and 3 in the first cycle of the record's AWVALID
  logic [63:0] key_record_rdata[2];
  bit key_record_seen;
  int key_rdata_busy;  // cycles before the record with vault read data nonzero

  task key_watch_record_rdata(longint unsigned record_addr);
    longint unsigned start = cycle_now();
    key_record_seen = 0;
    key_rdata_busy = 0;
    while (cycle_now() - start < KeysLoadTimeout) begin
      @(posedge clk);
      #(2 * DriveSkew);
      // The netlist keeps no bank names, so the check fails at gate level
`ifdef RPK_GLS
      key_record_rdata[0] = '1;
      key_record_rdata[1] = '1;
`else
      key_record_rdata[0] = dut.u_spad.g_bank[2].u_ram.rdata;
      key_record_rdata[1] = dut.u_spad.g_bank[3].u_ram.rdata;
`endif
      if (m_axi_awvalid && 64'(m_axi_awaddr) == record_addr) begin
        key_record_seen = 1;
        return;
      end
      if (key_record_rdata[0] != '0 || key_record_rdata[1] != '0) key_rdata_busy++;
    end
  endtask

  function void key_check_record_rdata(string what);
    fw_check(key_record_seen && key_record_rdata[0] == '0 && key_record_rdata[1] == '0, $sformatf(
             "%s: vault read data %016h %016h at the record AW (record seen %0d)",
             what,
             key_record_rdata[0],
             key_record_rdata[1],
             key_record_seen
             ));
  endfunction

  task test_vault_read_data();
    rpk_key rsa_keys[$], exp_keys[$];
    rpk_key rsa, exp_key, replacement;
    bit [63:0] words[$];
    logic [7:0] status;
    string steps[$] = '{"load_rsa", "load_exp", "load_short", "reload_full", "zeroize_one",
                        "zeroize_all"};

    keys_read("keys_rsa.txt", rsa_keys);
    keys_read("keys_exp.txt", exp_keys);
    key_setup();
    rsa = keys_find(rsa_keys, "rsa576_0");
    exp_key = keys_find(exp_keys, "exp128_0");
    replacement = keys_find(exp_keys, "exp190_0");
    foreach (steps[i]) begin
      longint unsigned record = fw_cpl_base[0] + 64'(16 * fw_prod[0]);
      fork
        key_watch_record_rdata(record);
        case (steps[i])
          "load_rsa": key_load(0, 1, rsa, status);
          "load_exp": key_load(0, 2, exp_key, status);
          "load_short": begin
            key_stream(exp_key, words);
            key_load_stream(0, 3, exp_key, words, 1, status);
          end
          "reload_full": key_load(0, 1, replacement, status);
          "zeroize_one": zeroize(0, 1, 0, status);
          default: zeroize(0, 0, 1, status);
        endcase
      join
      fw_check(status == ((steps[i] == "load_short") ? 8'(rpk_pkg::ST_KEY_FORMAT) :
                          8'(rpk_pkg::ST_OK)), $sformatf(
               "vault_read_data %s: status %s", steps[i], rpk_model_pkg::status_name(status)));
      key_check_record_rdata(steps[i]);
      $display("NOTE vault_read_data %s: vault read data nonzero in %0d cycles before the record",
               steps[i], key_rdata_busy);

      // Writes over a full slot put its old words on the read data, so this
      // step shows that the check can see a key word
      if (steps[i] == "reload_full") begin
        fw_check(key_rdata_busy > 0, "vault_read_data reload_full: vault read data never nonzero");
        if (status == 8'(rpk_pkg::ST_OK)) begin
          key_check_vault(1, replacement, "after a KEY_LOAD over a full slot");
          key_use(0, 1);
        end
      end
    end
    fw_finish("vault_read_data");
  endtask

  // ONE SLOT, TWO RINGS
  // Posts a KEY_LOAD with its stream on the key port and no doorbell. With
  // km_last before the last word the load ends in KEY_FORMAT.
  function rpk_model_pkg::rpk_job meet_post_load(int ring, int slot, rpk_key key, int last_at,
                                                 bit may_abort);
    rpk_model_pkg::rpk_job job = new();
    rpk_model_pkg::rpk_prediction x;
    bit [63:0] words[$];
    bit early;

    key_stream(key, words);
    early = last_at >= 0 && last_at < words.size() - 1;
    job.name = $sformatf("meet_load_%s_slot%0d", key.name, slot);
    if (early) job.name = {job.name, "_short"};
    job.desc = key_load_desc(slot, key);
    job.secure = fw_secure[ring];
    job.may_abort = may_abort;
    x = key_predict(job);
    if (x.status == 8'(rpk_pkg::ST_OK) && (early || !key_format_good(key)))
      x.status = 8'(rpk_pkg::ST_KEY_FORMAT);

    u_km.clear_log();
    u_km.set_rate(100);
    u_km.load_stream(words, last_at);
    key_taken_now = 0;
    key_take_limit = early ? last_at + 1 : words.size();
    key_load_open = 1;
    key_post_predicted(ring, job, x);
    return job;
  endfunction

  function rpk_model_pkg::rpk_job meet_post_zeroize(int ring, int slot, bit all);
    rpk_model_pkg::rpk_job job = fw_job(8'(rpk_pkg::OP_ZEROIZE), 0, 0);
    job.name = all ? "meet_zeroize_all" : $sformatf("meet_zeroize_slot%0d", slot);
    job.desc.slot = 3'(slot);
    job.desc.flags[rpk_pkg::FlagAll] = all;
    key_post(ring, job);
    return job;
  endfunction

  // Cycle of the first AR or AW at `addr` in the memory log, 0 when none
  function longint unsigned meet_logged(bit write, longint unsigned addr);
    if (write) begin
      foreach (u_mem.aw_log[i]) if (u_mem.aw_log[i].addr == addr) return u_mem.aw_log[i].cycle;
    end else begin
      foreach (u_mem.ar_log[i]) if (u_mem.ar_log[i].addr == addr) return u_mem.ar_log[i].cycle;
    end
    return 0;
  endfunction

  // The doorbell of `second`, on another ring, follows the fetch of `first`,
  // so `second` waits and is decoded on the slots that `first` left.
  // `effect` applies the first job's outcome to the shadow before a slot job
  // in `second` is posted and predicted.
  task meet_pair(rpk_model_pkg::rpk_job first, rpk_model_pkg::rpk_job second, int second_ring,
                 bit second_posted, string effect, int slot, rpk_key key);
    longint unsigned start = cycle_now();
    longint unsigned first_record, second_fetch;
    bit done;

    fw_doorbell(first.ring);
    while (meet_logged(0, fw_desc_base[first.ring] + 64'(64 * first.index)) == 0 &&
           cycle_now() - start < TestSweepTimeout)
      wait_cycles(1);
    case (effect)
      "zeroize_one": key_slot[slot] = null;
      "zeroize_all": foreach (key_slot[k]) key_slot[k] = null;
      "load": key_slot[slot] = key.copy();
      "load_failed": key_slot[slot] = null;
      default: ;
    endcase
    if (!second_posted) key_post(second_ring, second);
    fw_doorbell(second.ring);

    fw_wait_ring(first.ring, KeysJobTimeout, done);
    if (done) fw_check_ring(first.ring);
    fw_wait_ring(second.ring, KeysJobTimeout, done);
    if (done) fw_check_ring(second.ring);
    key_load_open = 0;

    first_record = meet_logged(1, fw_cpl_base[first.ring] + 64'(16 * first.index));
    second_fetch = meet_logged(0, fw_desc_base[second.ring] + 64'(64 * second.index));
    fw_check(first_record != 0 && second_fetch > first_record, $sformatf(
             "slot_meet %s then %s: second descriptor read in cycle %0d, first record in cycle %0d",
             first.name, second.name, second_fetch, first_record));
    $display("NOTE slot_meet: %s on ring %0d, then %s on ring %0d fetched %0d cycles after the first record",
             first.name, first.ring, second.name, second.ring, second_fetch - first_record);
  endtask

  // ABORT AGAINST THE END OF A KEY_LOAD
  // Aimed at `aim` cycles after the doorbell. Returns the first cycle of the
  // record's AWVALID, the words the key port had taken when the abort
  // write returned and the record status.
  task meet_load_abort(int ring, int slot, rpk_key key, bit abort_write, longint unsigned aim,
                       output longint unsigned doorbell, output longint unsigned aw_first,
                       output longint unsigned abort_access, output int taken,
                       output logic [7:0] status);
    rpk_model_pkg::rpk_job job;
    longint unsigned desc_addr = fw_desc_base[ring] + 64'(64 * fw_prod[ring]);
    longint unsigned record_addr = fw_cpl_base[ring] + 64'(16 * fw_prod[ring]);
    longint unsigned ar_first;
    bit [63:0] none[$];
    bit done;

    test_wait_idle(KeysJobTimeout);
    race_clear_logs("slot_meet");
    job = meet_post_load(ring, slot, key, key_stream_length(key) - 1, abort_write);
    job.doorbell_cycle = cycle_now();
    abort_access = 0;
    taken = 0;
    fork
      cycles_watch(desc_addr, record_addr, ar_first, aw_first);
      begin
        race_write_now(fw_ring_reg(ring, FwProd), 32'(fw_prod[ring]), doorbell);
        if (abort_write) begin
          race_write_at(doorbell + aim, fw_ring_reg(ring, FwAbort), 32'h1, abort_access);
          taken = u_km.words_taken.size();
        end
      end
    join
    fw_wait_ring(ring, KeysLoadTimeout, done);
    key_load_open = 0;
    if (done) fw_check_ring(ring);
    else fw_pending[ring].delete();
    status = key_record(job).status;
    u_km.load_stream(none, -1);
    if (status == 8'(rpk_pkg::ST_OK)) begin
      key_slot[slot] = key.copy();
      key_check_vault(slot, key, job.name);
    end else begin
      key_slot[slot] = null;
      key_check_swept(slot, job.name);
    end
    if (abort_write) fw_ring_enable(ring, 1);
  endtask

  task test_slot_meet();
    rpk_key rsa_keys[$], exp_keys[$];
    rpk_key rsa, exp_key, other;
    rpk_model_pkg::rpk_job first, second;
    logic [7:0] status;
    logic [7:0] flags;
    longint unsigned doorbell, aw_first, abort_access, commit;
    int taken, stream_words;
    int outcomes[2] = '{0, 0};
    int late_aborts = 0;
    int offsets[$] = '{-260, -240, -220, -200, -150, -120, -90, -60, -30, -20, -14, -12, -10, -8,
                       -7, -6, -5, -4, -3, -2, -1, 0, 1, 2};
    int slot = 3;

    keys_read("keys_rsa.txt", rsa_keys);
    keys_read("keys_exp.txt", exp_keys);
    rsa = keys_find(rsa_keys, "rsa576_0");
    exp_key = keys_find(exp_keys, "exp128_0");
    other = keys_find(exp_keys, "prime128");
    key_setup();
    fw_ring_setup(2, 4, 1);
    u_mem.set_fixed_latency(4);
    flags = '0;
    flags[rpk_pkg::FlagBlind] = 1;
    flags[rpk_pkg::FlagVerify] = 1;

    // ZEROIZE, then a job on the slot from another ring
    key_load(0, slot, rsa, status);
    first = meet_post_zeroize(0, slot, 0);
    meet_pair(first, key_random_job(slot, rsa, flags), 2, 0, "zeroize_one", slot, rsa);
    key_check_swept(slot, "slot_meet ZEROIZE then RSA_CRT_PRIV");

    // A job on the slot, then ZEROIZE from another ring
    key_load(0, slot, rsa, status);
    first = key_random_job(slot, rsa, flags);
    key_post(2, first);
    second = meet_post_zeroize(0, slot, 0);
    meet_pair(first, second, 0, 1, "none", slot, rsa);
    key_slot[slot] = null;
    key_check_swept(slot, "slot_meet RSA_CRT_PRIV then ZEROIZE");

    // KEY_LOAD into the empty slot, then a job on it
    first = meet_post_load(0, slot, rsa, key_stream_length(rsa) - 1, 0);
    meet_pair(first, key_random_job(slot, rsa, flags), 2, 0, "load", slot, rsa);
    key_check_vault(slot, rsa, "slot_meet KEY_LOAD then RSA_CRT_PRIV");

    // KEY_LOAD of an EXP key over the RSA key, then an RSA job on it
    first = meet_post_load(0, slot, exp_key, key_stream_length(exp_key) - 1, 0);
    meet_pair(first, key_random_job(slot, rsa, 8'h00), 2, 0, "load", slot, exp_key);
    key_check_vault(slot, exp_key, "slot_meet KEY_LOAD of an EXP key then RSA_CRT_PRIV");

    // A job on the EXP slot, then a KEY_LOAD over it from another ring
    first = key_random_job(slot, exp_key, 8'h00);
    key_post(2, first);
    second = meet_post_load(0, slot, rsa, key_stream_length(rsa) - 1, 0);
    meet_pair(first, second, 0, 1, "none", slot, rsa);
    key_slot[slot] = rsa.copy();
    key_check_vault(slot, rsa, "slot_meet MODEXP_SEC then KEY_LOAD");

    // A failed KEY_LOAD over the full slot, then a job on it
    first = meet_post_load(0, slot, exp_key, 1, 0);
    meet_pair(first, key_random_job(slot, rsa, 8'h00), 2, 0, "load_failed", slot, exp_key);
    key_check_swept(slot, "slot_meet failed KEY_LOAD then RSA_CRT_PRIV");

    // ZEROIZE with ALL, then a job on another slot
    key_load(0, 5, other, status);
    first = meet_post_zeroize(2, 0, 1);
    meet_pair(first, key_random_job(5, other, 8'h00), 0, 0, "zeroize_all", 5, other);
    key_check_swept(5, "slot_meet ZEROIZE ALL then MODEXP_SEC");

    // Abort swept across the end of a KEY_LOAD: before the commit point the
    // slot must end empty and swept even when every word has been taken
    race_monitor_start();
    stream_words = key_stream_length(rsa);
    meet_load_abort(0, slot, rsa, 0, 0, doorbell, aw_first, abort_access, taken, status);
    commit = aw_first - doorbell;
    fw_check(status == 8'(rpk_pkg::ST_OK), $sformatf(
             "slot_meet KEY_LOAD reference: status %s", rpk_model_pkg::status_name(status)));
    $display("NOTE slot_meet: KEY_LOAD record AWVALID %0d cycles after the doorbell", commit);
    foreach (offsets[i]) begin
      longint relative;
      string where;
      meet_load_abort(0, slot, rsa, 1, commit + 64'(offsets[i]), doorbell, aw_first,
                      abort_access, taken, status);
      relative = longint'(abort_access) - longint'(doorbell + commit);
      where = $sformatf("slot_meet: abort %0d cycles from the KEY_LOAD commit point", relative);
      $display("NOTE %s: %s, %0d of %0d words taken at the abort", where,
               rpk_model_pkg::status_name(status), taken, stream_words);
      fw_check(relative == offsets[i], {where, ": abort not placed where aimed"});
      if (relative <= -2)
        fw_check(status == 8'(rpk_pkg::ST_ABORTED), {where, ": record is not ABORTED"});
      else if (relative >= 0) fw_check(status == 8'(rpk_pkg::ST_OK), {where, ": record is not OK"});
      if (status == 8'(rpk_pkg::ST_ABORTED)) outcomes[0]++;
      if (status == 8'(rpk_pkg::ST_OK)) outcomes[1]++;
      if (status == 8'(rpk_pkg::ST_ABORTED) && taken == stream_words) late_aborts++;
    end
    race_monitor_on = 0;
    fw_check(outcomes[0] > 0 && outcomes[1] > 0 && late_aborts > 0, $sformatf(
             "slot_meet: %0d ABORTED (%0d after the last word) and %0d OK loads, the sweep must see each",
             outcomes[0], late_aborts, outcomes[1]));
    if (key_slot[slot] == null) key_use_empty(0, slot, rsa.bits);
    else key_use(0, slot);
    u_mem.set_latency(1, 16);
    fw_finish("slot_meet");
  endtask

endclass

// DISPATCH
task automatic run_test_keys(input string name, output bit found);
  rpk_tests_keys tests = new();
  found = 1;
  case (name)
    "key_load": begin
      if (tb_bits == 0) tests.test_key_load_errors();
      else tests.test_key_load_sizes(tb_bits);
    end
    "key_load_small": tests.test_key_load_sizes(0);
    "slot_reject": tests.test_slot_reject();
    "zeroize": tests.test_zeroize();
    "key_scoreboard": tests.test_key_scoreboard();
    "vault_read_data": tests.test_vault_read_data();
    "slot_meet": tests.test_slot_meet();
    default: found = 0;
  endcase
endtask
