#!/usr/bin/env bash
# Verilator -Wall and slang on the shipped file list.
set -u
filelist=$1
out=$2
mkdir -p "$out"
fail=0

if verilator --lint-only -Wall --top-module rpk_top rtl/rpk.vlt -f "$filelist" > "$out/verilator.log" 2>&1; then
  echo "RESULT PASS lint_verilator"
else
  head -60 "$out/verilator.log"
  echo "RESULT FAIL lint_verilator"
  fail=1
fi

if slang --top rpk_top -f "$filelist" > "$out/slang.log" 2>&1 \
   && grep -q 'Build succeeded: 0 errors, 0 warnings' "$out/slang.log"; then
  echo "RESULT PASS lint_slang"
else
  head -60 "$out/slang.log"
  echo "RESULT FAIL lint_slang"
  fail=1
fi
exit $fail
