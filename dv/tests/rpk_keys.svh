// KEYS FROM THE KEY FILES
// For an EXP key, n holds the modulus and e the secret exponent.
class rpk_key;
  string                  name;
  bit                     rsa;
  int                     bits;
  bit                     prime;
  rpk_model_pkg::byte_q_t n, e, d, p, q, dp, dq, qinv;

  function new();
    name  = "";
    rsa   = 0;
    bits  = 0;
    prime = 0;
  endfunction

  function int words();
    return (bits + 63) / 64;
  endfunction

  function int half();
    return (words() + 1) / 2;
  endfunction

  function rpk_key copy();
    rpk_key key = new();
    key.name = name;
    key.rsa = rsa;
    key.bits = bits;
    key.prime = prime;
    key.n = n;
    key.e = e;
    key.d = d;
    key.p = p;
    key.q = q;
    key.dp = dp;
    key.dq = dq;
    key.qinv = qinv;
    return key;
  endfunction
endclass

// One line of a key file. A bad line returns 0 and a reason.
function automatic bit keys_parse_line(string line, output rpk_key key, output string reason);
  string fields[$];
  int pos = 0;
  int length = line.len();
  key = new();
  reason = "";

  // split on blanks
  while (pos < length) begin
    int start;
    while (pos < length && rpk_model_pkg::is_blank(line[pos])) pos++;
    if (pos >= length) break;
    start = pos;
    while (pos < length && !rpk_model_pkg::is_blank(line[pos])) pos++;
    fields.push_back(line.substr(start, pos - 1));
  end
  if (fields.size() < 3) begin
    reason = "too few fields";
    return 0;
  end

  if (fields[0] == "rsa") key.rsa = 1;
  else if (fields[0] != "exp") begin
    reason = {"unknown key type ", fields[0]};
    return 0;
  end
  key.name = fields[1];

  for (int i = 2; i < fields.size(); i++) begin
    string field = fields[i];
    string name, value;
    int equal = -1;
    bit ok = 1;
    for (int k = 0; k < field.len(); k++)
    if (field[k] == "=") begin
      equal = k;
      break;
    end
    if (equal < 1 || equal == field.len() - 1) begin
      reason = {"bad field ", field};
      return 0;
    end
    name  = field.substr(0, equal - 1);
    value = field.substr(equal + 1, field.len() - 1);
    case (name)
      "bits": key.bits = value.atoi();
      "prime": begin
        ok = value == "0" || value == "1";
        key.prime = value == "1";
      end
      "n", "mod": ok = rpk_model_pkg::hex_string_bytes(value, key.n);
      "e", "exp": ok = rpk_model_pkg::hex_string_bytes(value, key.e);
      "d": ok = rpk_model_pkg::hex_string_bytes(value, key.d);
      "p": ok = rpk_model_pkg::hex_string_bytes(value, key.p);
      "q": ok = rpk_model_pkg::hex_string_bytes(value, key.q);
      "dp": ok = rpk_model_pkg::hex_string_bytes(value, key.dp);
      "dq": ok = rpk_model_pkg::hex_string_bytes(value, key.dq);
      "qinv": ok = rpk_model_pkg::hex_string_bytes(value, key.qinv);
      default: begin
        reason = {"unknown field ", name};
        return 0;
      end
    endcase
    if (!ok) begin
      reason = {"bad value for ", name};
      return 0;
    end
  end

  if (key.bits < 1 || key.bits > 4096) begin
    reason = "bits missing or outside 1 to 4096";
    return 0;
  end
  if (key.n.size() == 0 || key.e.size() == 0) begin
    reason = key.rsa ? "n or e missing" : "mod or exp missing";
    return 0;
  end
  if (key.rsa && (key.d.size() == 0 || key.p.size() == 0 || key.q.size() == 0 ||
                  key.dp.size() == 0 || key.dq.size() == 0 || key.qinv.size() == 0)) begin
    reason = "RSA field missing";
    return 0;
  end
  return 1;
endfunction

// Reads a key file from the case directory, or from the path as given when
// it holds a slash. A missing file, a bad line or an empty file fails the
// test.
function automatic void keys_read(string file, output rpk_key keys[$]);
  int fd;
  int line_number = 0;
  string path;
  string line;
  string reason;
  string dir;
  rpk_key key;
  bit has_slash = 0;

  keys = {};
  for (int i = 0; i < file.len(); i++) if (file[i] == "/") has_slash = 1;
  if (has_slash) path = file;
  else begin
    if (!$value$plusargs("CASES=%s", dir)) dir = "dv/tests/cases";
    path = {dir, "/", file};
  end

  fd = $fopen(path, "r");
  if (fd == 0) begin
    tb_error($sformatf("key file %s cannot be opened", path));
    return;
  end
  while ($fgets(
      line, fd
  ) > 0) begin
    line_number++;
    if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
    if (!keys_parse_line(line, key, reason)) begin
      tb_error($sformatf("%s line %0d: %s", file, line_number, reason));
      continue;
    end
    keys.push_back(key);
  end
  $fclose(fd);
  if (keys.size() == 0) tb_error($sformatf("key file %s holds no key", path));
endfunction

// Finds a key by name. A missing key fails the test and returns null.
function automatic rpk_key keys_find(rpk_key keys[$], string name);
  foreach (keys[i]) if (keys[i].name == name) return keys[i];
  tb_error($sformatf("no key named %s", name));
  return null;
endfunction
