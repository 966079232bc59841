#!/usr/bin/env bash
set -u
out=${1:-build}/unit/dma
seeds=${DMA_SEEDS-"1 2 3"}
mkdir -p "$out"
coverage_flags=()
[ -n "${COVERAGE:-}" ] && coverage_flags=(--coverage-line --coverage-user)

# Ungrouped C++ lets ccache reuse the unchanged files of a mutant copy, and
# the per-cycle code is left unoptimized because the bench runs for seconds.
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 --output-groups 0 -MAKEFLAGS OPT_FAST=-O0 \
    --x-assign unique --x-initial unique -O2 "${coverage_flags[@]}" --top-module rpk_dma_tb \
    -Mdir "$out/obj" -o Vrpk_dma_tb -f dv/unit/dma/rpk_dma_unit.f > "$out/build.log" 2>&1; then
  tail -40 "$out/build.log"
  echo "RESULT FAIL dma_unit_build"
  exit 1
fi

fail=0
for seed in $seeds; do
  log="$out/seed$seed.log"
  coverage_file=()
  [ -n "${COVERAGE:-}" ] && coverage_file=(+verilator+coverage+file+"$out/seed$seed.dat")
  timeout 600 "$out/obj/Vrpk_dma_tb" +SEED="$seed" "${coverage_file[@]}" > "$log" 2>&1
  if grep -q '^RESULT PASS dma_unit$' "$log"; then
    echo "RESULT PASS dma_unit seed $seed"
  else
    grep -m5 -E 'RESULT FAIL|Error' "$log"
    echo "RESULT FAIL dma_unit seed $seed"
    fail=1
  fi
done
exit $fail
