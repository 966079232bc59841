#!/usr/bin/env bash
# Runs every line of a test list on the top-level testbench, in parallel.
# A line is "T=<name> BITS=<n> SEED=<n>", optionally followed by
# "known=<reason>" for a listed known issue, whose failure does not fail
# the run.
set -u
bin=$1
list=$2
out=$3
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"

run_one() {
  local bin=$1 out=$2 line=$3
  local t bits seed known name rc verdict
  t=$(sed -n 's/.*T=\([^ ]*\).*/\1/p' <<< "$line")
  bits=$(sed -n 's/.*BITS=\([^ ]*\).*/\1/p' <<< "$line")
  seed=$(sed -n 's/.*SEED=\([^ ]*\).*/\1/p' <<< "$line")
  known=$(sed -n 's/.*known=\(.*\)$/\1/p' <<< "$line")
  name="${t}_b${bits:-0}_s${seed:-1}"
  timeout 1800 "$bin" +verilator+rand+reset+2 +verilator+seed+"${seed:-1}" +T="$t" +BITS="${bits:-0}" +SEED="${seed:-1}" > "$out/$name.log" 2>&1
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

grep -v -E '^\s*(#|$)' "$list" \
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
