function fail(group, msg) {
  errors[group] = errors[group] "    " msg "\n"
}

{
  group = $1
  seed = $2
  if (!(group in shards)) order[++groups] = group
  shards[group]++
  line = $0
  sub(/^[^ ]+ [^ ]+ /, "", line)

  if (line == "missing") {
    fail(group, "seed " seed ": no CONSTANT_TIME line in the log")
    next
  }
  if (line !~ /^CONSTANT_TIME op=[A-Z_]+ bits=[0-9]+ shard=[0-9]+ jobs=[0-9]+ cycles=[0-9]+ p0=[0-9]+ p1=[0-9]+ doorbell=[0-9]+ result=[a-z]+$/) {
    fail(group, "seed " seed ": CONSTANT_TIME line not understood: " line)
    next
  }

  # f[3] op, f[5] bits, f[7] shard, f[9] jobs, f[11] to f[17] figures, f[19] result
  split(line, f, /[ =]/)
  name = "constant_time_all_" tolower(f[3]) "_" f[5]
  figures = "cycles=" f[11] " p0=" f[13] " p1=" f[15] " doorbell=" f[17]
  if (!(group in names)) {
    names[group] = name
    first[group] = figures
    first_seed[group] = seed
  } else if (name != names[group]) {
    fail(group, "seed " seed ": " name " beside " names[group])
  } else if (figures != first[group]) {
    fail(group, "seed " seed ": " figures ", seed " first_seed[group] ": " first[group])
  }
  if (f[19] != "equal") fail(group, "seed " seed ": result=" f[19] " inside the shard")
  if ((group SUBSEP f[7]) in shard_seed)
    fail(group, "seed " seed ": shard " f[7] " already run by seed " shard_seed[group, f[7]])
  shard_seed[group, f[7]] = seed
  jobs[group] += f[9]
}

END {
  for (i = 1; i <= groups; i++) {
    group = order[i]
    name = (group in names) ? names[group] : "constant_time_all_bits" group
    if (group in errors) {
      printf "RESULT FAIL %s\n%s", name, errors[group]
    } else {
      printf "RESULT PASS %s\n", name
      printf "    %d jobs in %d shards: %s\n", jobs[group], shards[group], first[group]
    }
  }
}
