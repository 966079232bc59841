#!/usr/bin/env bash
set -euo pipefail

work=$1
unit=${2:-}
pnr_dir=$(cd "$(dirname "$0")" && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow folder}"
export TMPDIR=${TMPDIR:-/tmp}
export TERM=${TERM:-dumb}

# Largest first, each block ahead of the unit that places it as a macro.
engine_units="rpk_mont_mul64 rpk_mont rpk_mont_pair rpk_addinv rpk_dma rpk_host rpk_expseq rpk_spad rpk_pwr"

# Elliptic-curve engine, UNIT=ecc. rpk_ecc_mul places the rpk_mont block of
# the engine's list, which must have run first in the same work folder. Its
# host and power control are the engine's modules with other parameters,
# laid out as the flow variant ecc (name:variant).
ecc_units="rpk_ecc_mul rpk_ecc_rf_bank rpk_ecc_rf rpk_ecc_seq rpk_ecc_alu rpk_host:ecc rpk_pwr:ecc"

case $unit in
  "") unit="$engine_units $ecc_units" ;;
  ecc) unit=$ecc_units ;;
esac

mkdir -p "$work"
work=$(cd "$work" && pwd)
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$pnr_dir/config.mk" WORK_HOME="$work"
  NUM_CORES="${NUM_CORES:-6}")

# HIERARCHICAL COUNTS
# rpk_top is taken only through synthesis, with its hierarchy kept.
if [ "$unit" = rpk_top ]; then
  "${flow[@]}" RPK_UNIT=rpk_top SYNTH_HIERARCHICAL=1 NUM_CORES=4 synth
  python3 "$pnr_dir/counts.py" "$work/reports/asap7/rpk_top/base/synth_stat.txt"
  exit
fi

status=0
for entry in $unit; do
  name=${entry%%:*}
  variant=base
  label=$name
  if [ "$entry" != "$name" ]; then
    variant=${entry#*:}
    label=${name}_$variant
  fi
  log=$work/$label.log
  start=$(date +%s)
  rc=0
  /usr/bin/time -v -o "$work/$label.time" "${flow[@]}" RPK_UNIT="$name" FLOW_VARIANT="$variant" \
    finish generate_abstract > "$log" 2>&1 || rc=$?
  echo "pnr $label: flow exit $rc after $(( $(date +%s) - start )) s, log $log"
  python3 "$pnr_dir/report.py" "$work" "$name" "$variant" || status=1
  [ "$rc" -eq 0 ] || status=1
done
exit $status
