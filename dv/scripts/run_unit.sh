#!/usr/bin/env bash
# Builds one unit testbench from the unit's file list and runs the lines of dv/unit/<unit>/tests.txt.
# Usage: run_unit.sh <unit> [test-name-pattern]
# RUN_STEP=build stops after the build, and RUN_STEP=run runs the lines on the build that is there.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
unit=${1:?unit name}
pattern=${2:-.*}
out=${BUILD:-$root/build}/unit/$unit
jobs=${JOBS:-2}
step=${RUN_STEP:-all}
# Verilator options from the Makefile, one word each
vflags=${VFLAGS:-}
cd "$root" || exit 1
mkdir -p "$out"

if [ "$step" != run ]; then
  start=$(date +%s)
  # shellcheck disable=SC2086
  if ! verilator -j "$jobs" $vflags -f rtl/common.f -f "rtl/pna_$unit.f" -f "dv/unit/$unit/tb.f" \
      --top-module "tb_$unit" -Mdir "$out/obj" -o ../sim >"$out/build.log" 2>&1; then
    tail -40 "$out/build.log"
    echo "FAIL build unit $unit"
    exit 1
  fi
  echo "build unit $unit ($(( $(date +%s) - start ))s)"
fi
[ "$step" != build ] || exit 0

# Tests listed in dv/unit/known_failures.txt (unit test reason) are reported but do not fail the run.
known=dv/unit/known_failures.txt
while read -r name args; do
  case "$name" in '' | '#'*) continue ;; esac
  [[ $name =~ ^($pattern)$ ]] || continue
  log=$out/$name.log
  listed=0
  grep -q -E "^$unit $name( |$)" "$known" && listed=1
  start=$(date +%s)
  # shellcheck disable=SC2086
  "$out/sim" +verilator+rand+reset+2 +verilator+coverage+file+"$out/$name.dat" $args >"$log" 2>&1
  rc=$?
  secs=$(( $(date +%s) - start ))
  if [ $rc -eq 0 ] && grep -q "^PASS" "$log"; then
    if [ $listed = 1 ]; then
      echo "NOTE unit $unit $name passes but is listed in $known"
    else
      echo "PASS unit $unit $name (${secs}s)"
    fi
  elif [ $listed = 1 ]; then
    echo "KNOWN-FAIL unit $unit $name (${secs}s)"
  else
    echo "FAIL unit $unit $name (${secs}s)"
    tail -30 "$log"
    exit 1
  fi
done <"dv/unit/$unit/tests.txt"
