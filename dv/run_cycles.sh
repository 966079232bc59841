#!/usr/bin/env bash
# Prints product times, job cycles and product counts next to the targets.
set -u
bin=$1
out=$2/cycles
mkdir -p "$out"
fail=0

# PRODUCT TIME
make --no-print-directory -C dv/unit/mont test > "$out/mont.log" 2>&1 || fail=1
echo "Modular product, back to back (dv/unit/mont)"
printf '  %-4s %10s %14s\n' s measured "s^2 + 40"
grep '^PRODUCT_CYCLES' "$out/mont.log" \
  | sed -E 's/.*s=([0-9]+) measured=([0-9]+) target=([0-9]+).*/\1 \2 \3/' \
  | while read -r s measured target; do
      printf '  %-4s %10s %14s %s\n' "$s" "$measured" "$target" \
        "$([ "$measured" -le "$target" ] && echo met || echo MISSED)"
    done
grep -q '^PRODUCT_CYCLES' "$out/mont.log" || { echo "  no product times in the log"; fail=1; }

# JOBS PER TYPE AND SIZE
runs=""
for test in modmul modexp_pub modinv; do
  for bits in 64 1024 2048 3072 4096; do runs="$runs $test:$bits"; done
done
for seed in 46 47 48 49; do runs="$runs naf_density_part:$seed"; done
printf '%s\n' $runs | xargs -P "${JOBS:-$(nproc)}" -I{} bash -c '
  test=${1%%:*}; arg=${1##*:}
  if [ "$test" = naf_density_part ]; then
    "$2" +T=$test +BITS=2048 +SEED=$arg > "$3/${test}_$arg.log" 2>&1
  else
    "$2" +T=$test +BITS=$arg +SEED=1 > "$3/${test}_$arg.log" 2>&1
  fi' _ {} "$bin" "$out"

echo
echo "Jobs (top-level testbench, random memory latency, seed 1): cycles, mont0 and mont1 products"
printf '  %-11s %5s %5s %10s %10s %8s %8s\n' op bits jobs "min cyc" "max cyc" "max p0" "max p1"
for test in modmul modexp_pub modinv; do
  for bits in 64 1024 2048 3072 4096; do
    log=$out/${test}_$bits.log
    grep -q "^TEST $test SEED=1 PASS" "$log" || { echo "  $test $bits: test failed"; fail=1; }
    grep '^JOB' "$log" | grep "bits=$bits " | grep 'status=OK' \
      | sed -E 's/.*cycles=([0-9]+) p0=([0-9]+) p1=([0-9]+).*/\1 \2 \3/' \
      | awk -v op="$test" -v bits="$bits" '
          { n++; if (min == "" || $1 < min) min = $1; if ($1 > max) max = $1;
            if ($2 > p0) p0 = $2; if ($3 > p1) p1 = $3 }
          END { if (n) printf "  %-11s %5s %5d %10d %10d %8d %8d\n", op, bits, n, min, max, p0, p1 }'
  done
done

echo
echo "Accumulator products, 500 random 2,048-bit exponents, one-word modulus (target mean <= 0.36m)"
density=$(grep -h '^NAF density' "$out"/naf_density_part_*.log | sed -E 's/.*= ([0-9.]+) over ([0-9]+) jobs.*/\1 \2/')
if [ "$(echo "$density" | grep -c .)" != 4 ]; then
  echo "  missing density lines"; fail=1
else
  echo "$density" | awk '{ s += $1 * $2; n += $2 } END { printf "  mean products1/m = %.4f over %d jobs (%s)\n", s / n, n, (s / n <= 0.36) ? "met" : "MISSED" }'
fi

exit $fail
