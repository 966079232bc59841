`include "rpk_keys.svh"

localparam longint unsigned KeysLoadTimeout = 100_000;
localparam longint unsigned KeysJobTimeout = TestJobTimeout;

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
  // key's modulus
  function rpk_model_pkg::rpk_job key_random_job(int slot, rpk_key key, logic [7:0] flags);
    rpk_model_pkg::byte_q_t a;
    logic [7:0] opcode = key.rsa ? 8'(rpk_pkg::OP_RSA_CRT_PRIV) : 8'(rpk_pkg::OP_MODEXP_SEC);
    int len = (key.bits + 7) / 8;
    if (!key.rsa) flags[rpk_pkg::FlagSlotExp] = 1;
    fw_random_below(key.n, len, a);
    return key_job(opcode, slot, key.bits, flags, a, len, $urandom_range(0, 15));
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
    bit decoded;
    bit [63:0] none[$];

    job.name = $sformatf("key_load_%s_slot%0d", key.name, slot);
    job.desc = key_load_desc(slot, key);
    job.secure = fw_secure[ring];
    x = key_predict(job);
    decoded = x.status == 8'(rpk_pkg::ST_OK);

    // Load checks: km_last must sit on the last expected word, and the
    // engine stops taking words at a misplaced km_last or after the last
    // expected word
    taken_expected = 0;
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
    end

    u_km.clear_log();
    u_km.load_stream(words, last_at);
    key_post_predicted(ring, job, x);
    key_run_one(ring, job, KeysLoadTimeout, status);

    // Slot state by the interface note
    if (decoded) key_slot[slot] = x.status == 8'(rpk_pkg::ST_OK) ? key.copy() : null;

    key_check_taken(job.name, words, taken_expected);
    u_km.load_stream(none, -1);
  endtask

  function void key_check_taken(string what, bit [63:0] words[$], int count);
    int mismatch = -1;
    if (u_km.words_taken.size() == count)
      for (int i = 0; i < count; i++)
      if (u_km.words_taken[i] != words[i]) begin
        mismatch = i;
        break;
      end
    fw_check(u_km.words_taken.size() == count && mismatch < 0, $sformatf(
             "%s: key manager words taken %0d expected %0d, first mismatch at %0d",
             what,
             u_km.words_taken.size(),
             count,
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

  // Every slot is empty after reset
  function void key_forget_slots();
    foreach (key_slot[k]) key_slot[k] = null;
  endfunction

endclass

// DISPATCH
task automatic run_test_keys(input string name, output bit found);
  rpk_tests_keys tests = new();
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
