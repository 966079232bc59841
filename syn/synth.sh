#!/usr/bin/env bash
set -euo pipefail

filelist=$1
out=$2
export RPK_TOP=${3:-rpk_top}
# rpk_top keeps the plain result names, rpk_ecc_top adds _ecc, as in lint
# and elaboration.
suffix=${RPK_TOP#rpk}
export RPK_RESULT_SUFFIX=${suffix%_top}
syn_dir=$(cd "$(dirname "$0")" && pwd)
if [ -z "${FLOW_HOME:-}" ]; then
  echo "synth: FLOW_HOME must point to the OpenROAD flow folder"
  echo "RESULT FAIL synth_tools$RPK_RESULT_SUFFIX"
  exit 1
fi
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
export TMPDIR=${TMPDIR:-/tmp}
export TERM=${TERM:-dumb}

for tool in yosys sta python3; do
  command -v "$tool" > /dev/null || { echo "synth: $tool not found"; echo "RESULT FAIL synth_tools$RPK_RESULT_SUFFIX"; exit 1; }
done

mkdir -p "$out/lib"
rm -f "$out"/netlist.v "$out"/stat.txt "$out"/memories.txt "$out"/sta_*.rpt "$out"/stages.*

# SLOW CORNER LIBRARIES
# abc and stat want plain liberty files, so the gzipped ones are unpacked.
cell_libs=""
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  src=$lib_dir/asap7sc7p5t_$group.lib
  dst=$out/lib/asap7sc7p5t_$group.lib
  if [ -f "$src.gz" ]; then
    gzip -dc "$src.gz" > "$dst"
  else
    cp "$src" "$dst"
  fi
  cell_libs="$cell_libs $dst"
done
macro_libs="$lib_dir/fakeram_256x64.lib $lib_dir/fakeregfile_64x64.lib"

export RPK_FILELIST=$filelist
export RPK_OUT=$out
export RPK_CELL_LIBS=$cell_libs
export RPK_MACRO_LIBS=$macro_libs
export RPK_SDC=${RPK_SDC:-$syn_dir/rpk.sdc}

# STAGE CONTENTS
# The multiplier stages are checked on the generic netlist, before abc
# merges the pieces into gates.
stages=0
if yosys -q -l "$out/stages.log" -p "read_slang -f $filelist --top $RPK_TOP;
    hierarchy -check -top $RPK_TOP; proc; flatten; opt; write_json $out/stages.json" \
    > "$out/stages.out" 2>&1; then
  python3 "$syn_dir/stages.py" "$out/stages.json" "$RPK_TOP" | tee "$out/stages.txt" || stages=1
else
  grep -i "error" "$out/stages.log" | head -20
  echo "RESULT FAIL stage_read$RPK_RESULT_SUFFIX"
  stages=1
fi

# SYNTHESIS
if ! yosys -q -l "$out/synth.log" -c "$syn_dir/synth.tcl" > "$out/yosys.out" 2>&1; then
  grep -i "error" "$out/synth.log" | head -20
  echo "RESULT FAIL synth_yosys$RPK_RESULT_SUFFIX"
  exit 1
fi

# TIMING
if ! sta -no_splash -exit "$syn_dir/sta.tcl" > "$out/sta.log" 2>&1; then
  tail -30 "$out/sta.log"
  echo "RESULT FAIL synth_sta$RPK_RESULT_SUFFIX"
  exit 1
fi

report=0
python3 "$syn_dir/report.py" "$out" || report=1
exit $((stages | report))
