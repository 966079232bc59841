#!/usr/bin/env bash
set -uo pipefail

build=$1
shift
steps=" ${*:-reset netlist tb tests} "
out=$build/gls
gls_dir=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$gls_dir/../.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow folder}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
jobs=${JOBS:-3}
export TMPDIR=${TMPDIR:-/tmp}
export TERM=${TERM:-dumb}
mkdir -p "$out"
status=0

for step in $steps; do
  case $step in
    reset | netlist | tb | tests) ;;
    *)
      echo "gls: unknown step $step, expected reset, netlist, tb or tests"
      echo "RESULT FAIL gls_steps"
      exit 1
      ;;
  esac
done

want() {
  [[ $steps == *" $1 "* ]]
}

# NETLIST
# The flat netlist of make synth, built here when it is missing.
netlist=$build/synth/netlist.v
if [ ! -f "$netlist" ]; then
  (cd "$root" && bash syn/synth.sh rtl/rpk.f "$build/synth") > "$out/synth.log" 2>&1 || true
fi
if [ ! -f "$netlist" ]; then
  echo "gls: no netlist from make synth, see $out/synth.log"
  echo "RESULT FAIL gls_netlist"
  exit 1
fi
macros="$gls_dir/fakeram_256x64.v $gls_dir/fakeregfile_64x64.v"

# RESET IN ICARUS
# Platform cell models, every flop starting from X.
if want reset; then
  rm -f "$out"/reset.vvp "$out"/reset*.log
  rtl_cells=$(ls "$cells"/*RVT*.v)
  if iverilog -g2012 -o "$out/reset.vvp" -s rpk_reset_tb "$gls_dir/rpk_reset_tb.sv" "$netlist" \
      $rtl_cells "$cells/empty.v" $macros > "$out/reset_build.log" 2>&1 \
      && vvp -n "$out/reset.vvp" > "$out/reset.log" 2>&1; then
    grep -E "^(ERROR|RESULT)" "$out/reset.log"
    grep -q "^RESULT PASS gls_reset" "$out/reset.log" || status=1
  else
    tail -20 "$out/reset_build.log" "$out/reset.log" 2> /dev/null
    echo "RESULT FAIL gls_reset"
    status=1
  fi
fi

# NETLIST FOR VERILATOR
# Yosys turns every cell into its Liberty function. The clock gate has only a
# statetable, and the macros no function, so they stay as instances of
# their own models. Only ports and flop outputs keep their names, because the
# long net names of the flat netlist about double the memory of Verilator.
flat=$out/rpk_top_gls.v
if want netlist; then
  rm -f "$flat" "$out"/flatten.*
  read_libs=""
  for lib in "$build"/synth/lib/*.lib; do
    read_libs="$read_libs read_liberty -ignore_miss_func $lib;"
  done
  if ! yosys -q -l "$out/flatten.log" -p "
      read_verilog -lib $gls_dir/ICGx1_ASAP7_75t_R.v $macros;
      $read_libs
      read_verilog $netlist;
      hierarchy -check -top rpk_top;
      flatten;
      opt_clean -purge;
      rename -hide w:* i:* %d o:* %d t:\$_DFF_* %x:+[Q] w:* %i %d;
      write_verilog -noattr $flat" > "$out/flatten.out" 2>&1; then
    tail -20 "$out/flatten.log"
    echo "RESULT FAIL gls_flatten"
    exit 1
  fi
fi

# TOP-LEVEL TESTBENCH ON THE NETLIST
# The testbench leaves out its monitors of internal signals with RPK_GLS,
# and the bound unit checkers are not compiled. The DFG optimizer is off,
# which takes an eighth off the memory of Verilator and does not slow a
# netlist model. Every generated file is compiled alone and at -O0, because
# the few large grouped files of the default build, and -Os, take many
# times longer to compile on a netlist model.
bin=$out/tb/Vrpk_tb
if want tb; then
  if [ ! -f "$flat" ]; then
    echo "gls: no flattened netlist, run the netlist step first"
    echo "RESULT FAIL gls_tb_build"
    exit 1
  fi
  rm -rf "$out/tb"
  mkdir -p "$out/tb"
  if ! (cd "$root" && verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint \
      -Wno-style -j "$jobs" --output-groups 0 --x-assign unique --x-initial unique -O2 -fno-dfg \
      --top-module rpk_tb -Mdir "$out/tb" -o Vrpk_tb --timescale 1ns/1ps -DRPK_GLS \
      -Idv/tb -Idv/tests -Idv/model rtl/pkg/rpk_pkg.sv "$flat" \
      "$gls_dir/ICGx1_ASAP7_75t_R.v" $macros -f dv/dv.f "$root/dv/model/rpk_bn_dpi.c" \
      -LDFLAGS -lcrypto) > "$out/tb_verilate.log" 2>&1; then
    tail -30 "$out/tb_verilate.log"
    echo "RESULT FAIL gls_tb_build"
    exit 1
  fi
  grep "^- Verilator: Walltime" "$out/tb_verilate.log"
  if ! make -C "$out/tb" -f Vrpk_tb.mk -j "$jobs" OPT_FAST=-O0 > "$out/tb_compile.log" 2>&1; then
    tail -30 "$out/tb_compile.log"
    echo "RESULT FAIL gls_tb_build"
    exit 1
  fi
fi

# TESTS
run_test() {
  local name=$1 bits=$2 seed=$3
  local log=$out/${name}_b${bits}_s${seed}.log
  rm -f "$log"
  if [ ! -x "$bin" ]; then
    echo "gls: no testbench binary, run the tb step first"
  elif (cd "$root" && "$bin" +verilator+rand+reset+2 +verilator+seed+"$seed" +T="$name" \
      +BITS="$bits" +SEED="$seed") > "$log" 2>&1 \
      && grep -q "^TEST $name SEED=$seed PASS" "$log"; then
    echo "RESULT PASS gls_${name}"
    return 0
  fi
  grep -m5 -E "ERROR|FAIL|%Error" "$log" 2> /dev/null | sed 's/^/    /'
  echo "RESULT FAIL gls_${name}"
  return 1
}

# The two tests run side by side, because each is slow at gate level.
if want tests; then
  pids=()
  for test in "doc_example 0 1" "rsa_crt_priv 128 201"; do
    set -- $test
    run_test "$@" > "$out/result_$1.txt" 2>&1 &
    pids+=($!)
  done
  for pid in "${pids[@]}"; do
    wait "$pid" || status=1
  done
  cat "$out/result_doc_example.txt" "$out/result_rsa_crt_priv.txt"
fi
exit $status
