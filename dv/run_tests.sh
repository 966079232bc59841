#!/usr/bin/env bash
# Runs every line of a test list on the top-level testbench, in parallel.
# A line is "T=<name> BITS=<n> SEED=<n>", optionally followed by
# "known=<reason>" for a listed known issue, whose failure does not fail
# the run. Lines run longest first by the CPU seconds in
# dv/tests/test_times.txt, and lines not found there run before all others. With COVERAGE set, each
# test writes its own coverage file next to its log.
set -u
bin=$1
list=$2
out=$3
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"

run_one() {
  local bin=$1 out=$2 line=$3
  local t bits seed known name rc verdict coverage=()
  t=$(sed -n 's/.*T=\([^ ]*\).*/\1/p' <<< "$line")
  bits=$(sed -n 's/.*BITS=\([^ ]*\).*/\1/p' <<< "$line")
  seed=$(sed -n 's/.*SEED=\([^ ]*\).*/\1/p' <<< "$line")
  known=$(sed -n 's/.*known=\(.*\)$/\1/p' <<< "$line")
  name="${t}_b${bits:-0}_s${seed:-1}"
  [ -n "${COVERAGE:-}" ] && coverage=(+verilator+coverage+file+"$out/$name.dat")
  timeout "${TEST_TIMEOUT:-1800}" "$bin" +verilator+rand+reset+2 +verilator+seed+"${seed:-1}" +T="$t" +BITS="${bits:-0}" +SEED="${seed:-1}" \
    "${coverage[@]}" > "$out/$name.log" 2>&1
  rc=$?
  if [ $rc = 0 ] && grep -q "^TEST $t SEED=${seed:-1} PASS" "$out/$name.log"; then
    verdict=PASS
  else
    verdict=FAIL
  fi
  if [ -n "$known" ]; then
    [ $verdict = PASS ] && echo "RESULT PASS $name (listed as a known issue, now passes)" \
                        || echo "RESULT KNOWN $name ($known)"
  else
    echo "RESULT $verdict $name"
    [ $verdict = PASS ] || grep -m5 -E 'ERROR|FAIL|Assertion|%Error' "$out/$name.log" | sed 's/^/    /'
  fi
}
export -f run_one

awk -v times="$(dirname "$0")/tests/test_times.txt" '
  BEGIN { while ((getline entry < times) > 0) { split(entry, f, " "); seconds[f[1]] = f[2] } }
  /^[[:space:]]*(#|$)/ { next }
  { t = ""; bits = 0; seed = 1
    for (i = 1; i <= NF; i++) {
      if ($i ~ /^T=/) t = substr($i, 3)
      if ($i ~ /^BITS=/) bits = substr($i, 6)
      if ($i ~ /^SEED=/) seed = substr($i, 6)
    }
    name = t "_b" bits "_s" seed
    print ((name in seconds) ? seconds[name] : 1e9) "\t" $0 }' "$list" \
  | sort -s -t $'\t' -k1,1gr | cut -f2- \
  | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_one "$@"' _ "$bin" "$out" {} \
  | tee "$out/results.txt"

# CONSTANT TIME ACROSS SHARDS
# Every constant_time line of the list must have left one CONSTANT_TIME line
# in its log, and the shards of one size must agree on every figure.
grep -v -E '^\s*(#|$)' "$list" | grep -E '(^|\s)T=constant_time(\s|$)' | while read -r line; do
  bits=$(sed -n 's/.*BITS=\([^ ]*\).*/\1/p' <<< "$line")
  seed=$(sed -n 's/.*SEED=\([^ ]*\).*/\1/p' <<< "$line")
  counts=$(grep -s '^CONSTANT_TIME ' "$out/constant_time_b${bits:-0}_s${seed:-1}.log" | paste -sd '|')
  echo "${bits:-0} ${seed:-1} ${counts:-missing}"
done | awk -f "$(dirname "$0")/ct_shards.awk" | tee -a "$out/results.txt"

! grep -q '^RESULT FAIL' "$out/results.txt"
