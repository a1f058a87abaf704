#!/bin/sh
# Gate-level checks of the small build: synthesis of the whole engine in the OpenROAD flow, one top-level
# test on the netlist in Verilator, and the reset from an unknown state in Icarus.
# Usage: dv/gls/gls.sh WORK_DIR
set -u

if [ $# -ne 1 ]; then
  echo "usage: dv/gls/gls.sh WORK_DIR" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$1" || exit 1
work=$(cd "$1" && pwd)
jobs=${JOBS:-2}
test_name=reduce_basic
test_build=small

fail() {
  echo "FAIL gls: $*"
  exit 1
}

# TOOLS
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  fail "FLOW_HOME does not name the OpenROAD flow"
fi
for tool in yosys verilator iverilog vvp /usr/bin/time; do
  command -v "$tool" >/dev/null 2>&1 || fail "$tool not found"
done

# Runs one step with its wall time and peak memory appended to the step table
steps=$work/steps.txt
: >"$steps"
step() {
  name=$1
  log=$2
  shift 2
  echo "gls: $name"
  /usr/bin/time -f "%e %M" -o "$work/$name.time" "$@" >"$log" 2>&1
  status=$?
  if [ -s "$work/$name.time" ]; then
    read -r secs kbytes <<EOF
$(tail -1 "$work/$name.time")
EOF
    printf '%-10s %8.0f s %7.0f MB\n' "$name" "$secs" "$((kbytes / 1024))" >>"$steps"
  fi
  return $status
}

# SYNTHESIS
# The flow's make skips synthesis while the netlist is newer than every source.
# The flow's abc hangs with a long TMPDIR, so the system default is used.
unset TMPDIR
orfs() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work/flow" \
    NUM_CORES="${SYN_CORES:-2}" PNA_UNIT=top PNA_SIZE=small PNA_WHOLE=1 "$@"
}
orfs_var() {
  orfs --no-print-directory "print-$1" 2>/dev/null | sed -n "s/^$1: *//p"
}
results=$(orfs_var RESULTS_DIR)
reports=$(orfs_var REPORTS_DIR)
lib_files=$(orfs_var LIB_FILES)
macro_libs=$(orfs_var ADDITIONAL_LIBS)
[ -n "$results" ] && [ -n "$lib_files" ] || fail "the flow's variables cannot be read"
netlist=$results/1_2_yosys.v

step synthesis "$work/synthesis.log" nice -n 10 timeout "${SYN_TIMEOUT:-4h}" \
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work/flow" \
  NUM_CORES="${SYN_CORES:-2}" PNA_UNIT=top PNA_SIZE=small PNA_WHOLE=1 "$netlist" ||
  { tail -20 "$work/synthesis.log"; fail "synthesis, see $work/synthesis.log"; }
[ -s "$netlist" ] || fail "no netlist $netlist"
[ -s "$reports/synth_stat.txt" ] || fail "no synthesis statistics $reports/synth_stat.txt"

# CELL MODELS
# Standard cells from their Liberty functions, memory macros as black boxes for the models
std_libs=""
for lib in $lib_files; do
  case " $macro_libs " in
    *" $lib "*) ;;
    *) std_libs="$std_libs $lib" ;;
  esac
done
gates=$work/gates.v
GLS_LIBS="$std_libs" GLS_MACROS="$root/syn/asap7/pna_asap7_macros.v" GLS_NETLIST="$netlist" \
  GLS_TOP=pna_top GLS_OUT="$gates" \
  step gates "$work/gates.log" yosys -q -c "$root/dv/gls/gates.tcl" ||
  { tail -20 "$work/gates.log"; fail "netlist conversion, see $work/gates.log"; }

# TOP-LEVEL TEST IN VERILATOR
# The stand-in pna_top puts the netlist under the unchanged testbench. The test runs once from random
# and once from zero initial values of every register and memory. The C++ is compiled in a step of its
# own, so that Verilator's memory is released first, and without optimization, which takes far longer
# on the netlist than the test takes to run.
line=$(grep -E "^$test_name $test_build( |$)" "$root/dv/top/tests.txt" | head -1)
[ -n "$line" ] || fail "no line for $test_name $test_build in dv/top/tests.txt"
args=$(echo "$line" | cut -d' ' -f3-)
seed=$(echo "$args" | tr ' ' '\n' | sed -n 's/^+seed=//p')
obj=$work/verilator
rm -rf "$obj"
cd "$root" || exit 1
step verilate "$work/verilate.log" verilator --cc --exe --main --timing --assert \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  +incdir+rtl/common rtl/pna_pkg.sv dv/gls/pna_gls_macros.v "$gates" dv/gls/pna_top.sv \
  -f dv/top/tb.f --top-module tb_top +define+PNA_BUILD_SMALL -Mdir "$obj" -o ../tb_top_gates ||
  { tail -20 "$work/verilate.log"; fail "Verilator, see $work/verilate.log"; }
step compile "$work/compile.log" make -C "$obj" -f Vtb_top.mk -j "$jobs" \
  OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 ||
  { tail -20 "$work/compile.log"; fail "C++ build of the netlist, see $work/compile.log"; }

for init in 2 0; do
  log=$work/${test_name}_init$init.log
  # shellcheck disable=SC2086
  step "test_init$init" "$log" "$work/tb_top_gates" +verilator+rand+reset+$init +verilator+seed+"${seed:-1}" \
    +test="$test_name" +pcap_out="$work/${test_name}_init$init.pcap" $args
  status=$?
  summary=$(grep '^SUMMARY' "$log")
  aggregates=$(echo "$summary" | sed -n 's/.* aggregates=\([0-9]*\).*/\1/p')
  credits=$(echo "$summary" | sed -n 's/.* credits_out=\([0-9]*\).*/\1/p')
  if [ $status -ne 0 ] || ! grep -q "^PASS $test_name" "$log"; then
    grep -m3 -E '^FAIL|%Error|ERROR' "$log"
    fail "$test_name on the netlist (initial values $init), see $log"
  fi
  if [ "${aggregates:-0}" -eq 0 ] || [ "${credits:-0}" -eq 0 ]; then
    fail "$test_name sent ${aggregates:-no} aggregates and ${credits:-no} credit packets"
  fi
  echo "PASS gls $test_name $test_build initial values $init: $summary"
done

# RESET FROM X IN ICARUS
step icarus_build "$work/icarus_build.log" iverilog -g2012 -o "$work/reset_x.vvp" -s tb_reset_x \
  dv/gls/tb_reset_x.sv dv/gls/pna_gls_macros.v "$gates" ||
  { tail -20 "$work/icarus_build.log"; fail "Icarus build, see $work/icarus_build.log"; }
step reset_x "$work/reset_x.log" vvp -n "$work/reset_x.vvp"
status=$?
if [ $status -ne 0 ] || ! grep -q '^PASS tb_reset_x' "$work/reset_x.log" || grep -q '^FAIL' "$work/reset_x.log"; then
  grep -m20 '^FAIL' "$work/reset_x.log"
  fail "reset from X, see $work/reset_x.log"
fi
echo "PASS gls reset from X: $(grep '^GLS_RESET' "$work/reset_x.log")"

# FIGURES
# Cells as the flow counts them, standard cells and memory macros together
cells=$(sed -n 's/^ *\([0-9][0-9]*\) .* cells$/\1/p' "$reports/synth_stat.txt" | head -1)
macros=$(grep -E ' (fakeram7|fakeregfile)_[0-9x]+$' "$reports/synth_stat.txt" | awk '{sum += $1} END {print sum + 0}')
flops=$(awk '$3 ~ /^(ASYNC_)?DFF|^DHL|^DLL/ {sum += $1} END {print sum + 0}' "$reports/synth_stat.txt")
[ -n "$cells" ] || fail "no cell count in $reports/synth_stat.txt"
echo "gls: netlist of $cells cells ($macros memory macros, $flops flops)"
cat "$steps"
echo "PASS gls"
