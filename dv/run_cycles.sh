#!/usr/bin/env bash
# Prints product times, job cycles and product counts next to the targets.
set -u
bin=$1
out=$2/cycles
mkdir -p "$out"
fail=0

# PRODUCT TIME
# The unit bench runs from its own directory, so its build folder must be absolute
make --no-print-directory -C dv/unit/mont test BUILD="$(cd "$2" && pwd)/unit_mont" \
  > "$out/mont.log" 2>&1 || fail=1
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

echo
echo "RSA-2048 CRT, BLIND and VERIFY, 100-cycle read latency (target <= 750,000 cycles from doorbell to record)"
"$bin" +T=rsa2048_cycles +BITS=2048 +SEED=241 > "$out/rsa2048_cycles.log" 2>&1
line=$(grep '^RSA2048_CYCLES' "$out/rsa2048_cycles.log")
if [ -z "$line" ] || ! grep -q '^TEST rsa2048_cycles SEED=241 PASS' "$out/rsa2048_cycles.log"; then
  echo "  test failed${line:+: $line}"; fail=1
else
  echo "$line" | sed -E 's/.*doorbell_to_record=([0-9]+) record=([0-9]+) target=([0-9]+) (.*)/\1 \2 \3 \4/' \
    | { read -r doorbell record target verdict
        printf '  doorbell to record AW %10s   record count %10s   target %10s   %s\n' \
          "$doorbell" "$record" "$target" "$verdict"; }
fi

# CONSTANT TIME
# Each shard checks its own jobs, and ct_shards.awk compares the shards, as
# in make test.
echo
echo "Constant time, fixed memory latency, TRNG never starves: one figure per shard"
printf '  %-13s %5s %6s %5s %10s %8s %8s %10s\n' op bits shard jobs cycles p0 p1 doorbell
ct_runs=""
for seed in 248 249 250 251 252 253 254 255; do ct_runs="$ct_runs 1024:$seed"; done
for seed in 256 257 258 259; do ct_runs="$ct_runs 512:$seed"; done
printf '%s\n' $ct_runs | xargs -P "${JOBS:-$(nproc)}" -I{} bash -c '
  bits=${1%%:*}; seed=${1##*:}
  "$2" +T=constant_time +BITS=$bits +SEED=$seed > "$3/constant_time_${bits}_$seed.log" 2>&1' _ {} "$bin" "$out"
for bits in 1024 512; do
  for log in "$out"/constant_time_${bits}_*.log; do
    seed=${log##*_}; seed=${seed%.log}
    grep -q "^TEST constant_time SEED=$seed PASS" "$log" || { echo "  shard seed $seed at $bits bits failed"; fail=1; }
  done
  grep -h '^CONSTANT_TIME' "$out"/constant_time_${bits}_*.log \
    | sed -E 's/CONSTANT_TIME op=([^ ]+) bits=([0-9]+) shard=([0-9]+) jobs=([0-9]+) cycles=([0-9]+) p0=([0-9]+) p1=([0-9]+) doorbell=([0-9]+).*/\1 \2 \3 \4 \5 \6 \7 \8/' \
    | sort -k3n | awk '{ printf "  %-13s %5s %6s %5s %10s %8s %8s %10s\n", $1, $2, $3, $4, $5, $6, $7, $8 }'
done
printf '%s\n' $ct_runs | while IFS=: read -r bits seed; do
  counts=$(grep -s '^CONSTANT_TIME ' "$out/constant_time_${bits}_$seed.log" | paste -sd '|')
  echo "$bits $seed ${counts:-missing}"
done | awk -f "$(dirname "$0")/ct_shards.awk" | sed 's/^/  /' | tee "$out/constant_time.txt"
grep -q 'RESULT FAIL' "$out/constant_time.txt" && fail=1

exit $fail
