#!/bin/sh
set -u

if [ $# -lt 2 ]; then
  echo "usage: syn/pnr.sh WORK_DIR UNIT:SIZE[:BLOCK] ..." >&2
  exit 2
fi

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr: FLOW_HOME does not name the OpenROAD flow" >&2
  exit 1
fi

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$1" || exit 1
work=$(cd "$1" && pwd)
shift

# The flow's abc hangs with a long TMPDIR, so the system default is used.
unset TMPDIR
orfs() {
  timeout "${PNR_TIMEOUT:-4h}" make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$work" NUM_CORES="${PNR_CORES:-4}" PNA_UNIT="$unit" PNA_SIZE="$size" PNA_BLOCK="$block" "$@"
}

# LAYOUT
# Each run goes from synthesis through detailed route and the final extraction, then the report script
# writes the timing at both corners and the routing and area figures.
failed=""
runs=""
for run in "$@"; do
  unit=$(echo "$run" | cut -d: -f1)
  size=$(echo "$run" | cut -s -d: -f2)
  block=$(echo "$run" | cut -s -d: -f3)
  size=${size:-full}
  design=pna_${block:-$unit}
  variant=$([ "$size" = full ] && echo base || echo "$size")
  runs="$runs $design/$variant"
  for dir in results logs reports objects; do
    rm -rf "$work/$dir/asap7/$design/$variant"
  done
  log="$work/${design}_$size.log"
  echo "pnr $design at the $size size"
  if ! orfs finish >"$log" 2>&1; then
    failed="$failed $design/$variant"
    echo "$design: layout failed, see $log"
    tail -20 "$log"
    continue
  fi
  if ! orfs run RUN_SCRIPT="$root/syn/pnr_report.tcl" >>"$log" 2>&1; then
    failed="$failed $design/$variant"
    echo "$design: report failed, see $log"
    tail -20 "$log"
  fi
done

# FIGURES
python3 "$root/syn/pnr_summary.py" "$work" $runs >"$work/pnr_table.md"
status=$?
cat "$work/pnr_table.md"
if [ -n "$failed" ] || [ "$status" -ne 0 ]; then
  echo "pnr failed:$failed"
  exit 1
fi
