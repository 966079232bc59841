#!/usr/bin/env bash
# Runs every row of the mutant table, or the ids given, each on its own copy.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/table.tsv}
out=${MUTANT_OUT:-$root/build/mutants}
jobs=${MUTANT_JOBS:-6}
limit=${MUTANT_TIMEOUT:-1800}
mkdir -p "$out"
out=$(cd "$out" && pwd)

# UNIT BENCHES
# Each bench is run through its own Makefile in a fresh copy. The mont
# prerequisite list is cleared because nothing there is stale, and the
# addinv and spad Makefiles need their build folder made first.
bench_command() {
  case $1 in
    mont) echo "make -C dv/unit/mont SOURCES= test" ;;
    addinv | spad | expseq | host | dma | pwr) echo "make -C dv/unit/$1 test" ;;
  esac
}

bench_binary() {
  case $1 in
    mont) echo build/unit_mont/Vrpk_mont_pair_tb ;;
    addinv) echo build/addinv/obj/Vrpk_addinv_tb ;;
    dma) echo build/unit_dma/unit/dma/obj/Vrpk_dma_tb ;;
    spad) echo build/spad/obj/Vrpk_spad_tb ;;
    host) echo build/host/unit/Vrpk_host_tb ;;
    expseq) echo build/expseq/obj/Vrpk_expseq_tb ;;
    pwr) echo build/pwr/obj/Vrpk_pwr_tb ;;
    top) echo build/tb/Vrpk_tb ;;
  esac
}

# The bench must also have printed its own pass line.
bench_passed() {
  local unit=$1 log=$2
  case $unit in
    mont) grep -q 'PRODUCT_CYCLES' "$log" ;;
    addinv) grep -q '^TEST addinv PASS' "$log" ;;
    dma) [ "$(grep -c '^RESULT PASS dma_unit seed' "$log")" -ge 1 ] ;;
    spad) grep -q '^RESULT PASS spad_vault_write' "$log" ;;
    host) grep -q '^PASS rpk_host_tb' "$log" ;;
    expseq) ! grep -q 'FAILED\|no summary' "$log" && grep -q 'expseq_random stall=60' "$log" ;;
    pwr) grep -q '^PASS rpk_pwr_tb' "$log" ;;
  esac
}

# EQUIVALENCE
# A mutant that no bench can catch is compared with the unchanged unit by
# eqy. The SRAM macros stay black boxes, so the proof covers the logic
# around them as it is built for ASAP7.
eqy_files() {
  case $1 in
    spad) echo rtl/pkg/rpk_pkg.sv rtl/if/rpk_spad_if.sv rtl/if/rpk_sweep_if.sv \
      rtl/wrap/rpk_ram_sp.sv rtl/spad/rpk_spad.sv dv/mutants/rpk_spad_flat.sv \
      dv/mutants/fakeram_256x64.sv ;;
  esac
}

eqy_top() {
  case $1 in
    spad) echo rpk_spad_flat ;;
  esac
}

run_eqy() {
  local dir=$1 unit=$2 log=$3
  local top side tree
  top=$(eqy_top "$unit")
  {
    for side in gold gate; do
      tree=$root
      [ $side = gate ] && tree=$dir
      echo "[$side]"
      echo "read_slang -DRPK_ASAP7 $(eqy_files "$unit" | tr ' ' '\n' | sed "s|^|$tree/|" | tr '\n' ' ') --top $top"
      echo "prep -top $top"
      echo "opt -full"
      echo "opt_clean -purge"
      echo
    done
    echo "[strategy sat]"
    echo "use sat"
    echo "depth 5"
  } > "$dir/equiv.eqy"
  rm -rf "$dir/equiv"
  (cd "$dir" && timeout "$limit" eqy -f equiv.eqy) > "$log" 2>&1 && grep -q 'DONE (PASS' "$log"
}

# ONE COPY
prepare() {
  local dir=$1
  rm -rf "$dir"
  mkdir -p "$dir/build/addinv" "$dir/build/spad" "$dir/build/expseq" "$dir/build/host/unit"
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$dir/"
}

run_test() {
  local dir=$1 test=$2 log=$3
  local unit name seed bits
  if [ "${test%%:*}" = unit ]; then
    unit=${test#unit:}
    (cd "$dir" && timeout "$limit" $(bench_command "$unit")) > "$log" 2>&1
    return $?
  fi
  IFS=: read -r _ name seed bits <<< "$test"
  (cd "$dir" && timeout "$limit" make --no-print-directory JOBS=2 build/tb/Vrpk_tb \
    && timeout "$limit" build/tb/Vrpk_tb +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +T="$name" +SEED="$seed" +BITS="${bits:-0}") > "$log" 2>&1
}

test_passed() {
  local test=$1 log=$2
  local name seed
  if [ "${test%%:*}" = unit ]; then
    bench_passed "${test#unit:}" "$log"
    return
  fi
  IFS=: read -r _ name seed _ <<< "$test"
  grep -q "^TEST $name SEED=$seed PASS" "$log"
}

test_binary() {
  if [ "${1%%:*}" = unit ]; then bench_binary "${1#unit:}"; else bench_binary top; fi
}

# Reference run of a test on the unchanged tree, so that a bench that
# already fails is never read as a kill.
reference() {
  local test=$1
  local dir=$out/ref_${test//:/_}
  prepare "$dir"
  run_test "$dir" "$test" "$dir/test.log"
  local rc=$?
  if [ $rc = 0 ] && test_passed "$test" "$dir/test.log"; then
    echo "RESULT PASS reference_${test//:/_}"
  else
    echo "RESULT FAIL reference_${test//:/_} (rc $rc, see $dir/test.log)"
  fi
}

mutant() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7 waiver=$8
  local dir=$out/$id rc
  prepare "$dir"

  if ! python3 "$root/dv/mutants/apply.py" "$dir/$file" "$line" "$old" "$new" 2> "$dir/apply.log"; then
    echo "RESULT FAIL mutant_$id line_gone"
    return
  fi

  if [ "${test%%:*}" = eqy ]; then
    if run_eqy "$dir" "${test#eqy:}" "$dir/equiv.log"; then
      echo "RESULT PASS mutant_$id equivalent"
    else
      echo "RESULT FAIL mutant_$id not_proved"
    fi
    return
  fi

  run_test "$dir" "$test" "$dir/test.log"
  rc=$?
  if [ $rc = 124 ]; then
    echo "RESULT FAIL mutant_$id timeout"
  elif [ ! -x "$dir/$(test_binary "$test")" ]; then
    echo "RESULT FAIL mutant_$id build_error"
  elif [ $rc != 0 ] || ! test_passed "$test" "$dir/test.log"; then
    echo "RESULT PASS mutant_$id killed"
  elif [ -n "$waiver" ]; then
    echo "RESULT PASS mutant_$id waived: $waiver"
  else
    echo "RESULT FAIL mutant_$id survived"
  fi
}

export root out limit
export -f eqy_files eqy_top run_eqy bench_command bench_binary bench_passed prepare run_test test_passed test_binary \
  reference mutant

# TABLE
rows=$(grep -v -e '^#' -e '^id	' "$table")
if [ $# -gt 0 ]; then
  rows=$(printf '%s\n' "$rows" | awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")')
fi
tests=$(printf '%s\n' "$rows" | cut -f8 | grep -v '^eqy:' | sort -u)

start=$(date +%s)
{
  printf '%s\n' "$tests" | sed 's/^/ref\t/'
  printf '%s\n' "$rows" | sed 's/^/mut\t/'
} | xargs -d '\n' -P "$jobs" -I{} bash -c '
  IFS=$'"'"'\t'"'"' read -r kind a b c d e f g h i <<< "$1"
  if [ "$kind" = ref ]; then reference "$a"; else mutant "$a" "$b" "$c" "$d" "$f" "$g" "$h" "$i"; fi
' _ {} | tee "$out/progress.txt" >&2

# RESULTS
# A mutant whose test already fails on the unchanged tree has no verdict.
{
  grep 'reference_' "$out/progress.txt"
  printf '%s\n' "$rows" | while IFS=$'\t' read -r id _ _ _ _ _ _ test _; do
    if grep -q "^RESULT FAIL reference_${test//:/_} " "$out/progress.txt"; then
      echo "RESULT FAIL mutant_$id no_reference ($test fails unchanged)"
    else
      grep -m1 " mutant_$id " "$out/progress.txt" || echo "RESULT FAIL mutant_$id no_result"
    fi
  done
} > "$out/results.txt"
cat "$out/results.txt"

echo "mutants: $(grep -c 'PASS mutant_.* killed' "$out/results.txt") killed," \
  "$(grep -c 'PASS mutant_.* equivalent' "$out/results.txt") equivalent," \
  "$(grep -c 'PASS mutant_.* waived' "$out/results.txt") waived," \
  "$(grep -c 'FAIL mutant_' "$out/results.txt") failed, $(( $(date +%s) - start )) s"
! grep -q '^RESULT FAIL' "$out/results.txt"
