#!/usr/bin/env bash
# Elaborate the design with Yosys and check for unintended latches,
# combinational loops, undriven and multiply driven nets.
set -u
filelist=$1
out=$2
mkdir -p "$out"
log=$out/elab.log

# The behavioral clock-gate model is the only intended latch.
yosys -l "$log" -q -p "
  read_slang -f $filelist --top rpk_top
  hierarchy -check -top rpk_top
  proc
  opt_clean
  tee -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr %u %u a:src=*rpk_clock_gate.sv* %d
  flatten
  opt_clean
  tee -o $out/check.txt check
" > "$out/yosys.out" 2>&1
status=$?

fail=0
report() {
  if [ "$2" = 0 ]; then echo "RESULT PASS $1"; else echo "RESULT FAIL $1"; fail=1; fi
}

if [ $status -ne 0 ] || [ ! -s "$out/check.txt" ]; then
  tail -30 "$out/yosys.out"
  report elab_read 1
  exit 1
fi
report elab_read 0

latches=$(grep -c '/' "$out/latches.txt" || true)
[ "$latches" = 0 ] || head -20 "$out/latches.txt"
report elab_no_latch "$latches"

for kind in "found logic loop" "multiple conflicting drivers" "is used but has no driver"; do
  hits=$(grep -ci "$kind" "$out/check.txt" || true)
  [ "$hits" = 0 ] || grep -i -A3 "$kind" "$out/check.txt" | head -20
  report "elab_$(echo "$kind" | tr ' ' '_')" "$hits"
done

grep -q "Found and reported 0 problems" "$out/check.txt" || { grep -i warning "$out/check.txt" | head; }
exit $fail
