#!/bin/sh
set -u

if [ $# -lt 1 ]; then
  echo "usage: syn/synth.sh WORK_DIR [UNIT ...]" >&2
  exit 2
fi

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "synth: FLOW_HOME does not name the OpenROAD flow" >&2
  exit 1
fi

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$1" || exit 1
work=$(cd "$1" && pwd)
shift

parts=$(ls "$root"/rtl/pna_*.f | sed -n 's|.*/pna_\(.*\)\.f$|\1|p')
units=${*:-$parts top}

# The flow's abc hangs with a long TMPDIR, so the system default is used.
unset TMPDIR
orfs() {
  nice -n 10 timeout "${SYN_TIMEOUT:-30m}" make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" NUM_CORES="${SYN_CORES:-2}" PNA_UNIT="$unit" "$@"
}

# SYNTHESIS AND TIMING
# pna_top is joined from its own netlist, with the units as black boxes, and the units' netlists after
# their own fan-out repair, so the units must have been run first in the same folder.
synth_unit() {
  if [ "$unit" != top ]; then
    orfs synth >"$log" 2>&1 || return 1
    orfs run RUN_SCRIPT="$root/syn/report.tcl" >>"$log" 2>&1 || return 2
    return 0
  fi
  glue="$work/results/asap7/pna_top/base/1_2_yosys.v"
  netlists=$glue
  for part in $parts; do
    netlist="$work/results/asap7/pna_$part/base/pna_repaired.v"
    if [ ! -s "$netlist" ]; then
      echo "no repaired netlist of pna_$part" >"$log"
      return 1
    fi
    netlists="$netlists $netlist"
  done
  orfs "$glue" >"$log" 2>&1 || return 1
  orfs PNA_UNIT_NETLISTS="$netlists" synth >>"$log" 2>&1 || return 1
  orfs PNA_UNIT_NETLISTS="$netlists" run RUN_SCRIPT="$root/syn/report.tcl" >>"$log" 2>&1 || return 2
}

failed=""
for unit in $units; do
  for dir in results logs reports objects; do
    rm -rf "$work/$dir/asap7/pna_$unit"
  done
  log="$work/pna_$unit.log"
  echo "synth pna_$unit"
  synth_unit
  case $? in
    0) ;;
    1) failed="$failed pna_$unit"; echo "pna_$unit: synthesis failed, see $log"; tail -20 "$log" ;;
    *) failed="$failed pna_$unit"; echo "pna_$unit: timing report failed, see $log"; tail -20 "$log" ;;
  esac
done

# FIGURES
# The summary reads every unit's reports again and fails on a missing or malformed one.
python3 "$root/syn/summary.py" "$work" $units >"$work/synth_table.md"
status=$?
cat "$work/synth_table.md"
if [ -n "$failed" ] || [ "$status" -ne 0 ]; then
  echo "synth failed:$failed"
  exit 1
fi
