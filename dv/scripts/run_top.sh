#!/usr/bin/env bash
# Builds the top-level testbench in each build named by dv/top/tests.txt and runs the tests.
# Usage: run_top.sh [test-name-pattern]
# RUN_STEP=build stops after the builds, and RUN_STEP=run runs the lines on the builds that are there.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${BUILD:-$root/build}/top
jobs=${JOBS:-2}
python=${PYTHON:-python3}
pattern=${1:-.}
# extra Verilator options, for example the coverage build's
vflags_extra=${VFLAGS_EXTRA:-}
step=${RUN_STEP:-all}
# The model's fast files build at -O1, which is quicker than Verilator's -Os and, with coverage on, runs
# about six times faster than -O0. The constructors stay at -O0: they take minutes to optimize and run once.
opt="-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1"
cd "$root" || exit 1
mkdir -p "$out"

tests=$(grep -v '^\s*#' dv/top/tests.txt | grep -v '^\s*$' | grep -E -- "^[^ ]*($pattern)")
if [ -z "$tests" ]; then
  echo "FAIL no test line matches '$pattern'"
  exit 1
fi
builds=$(echo "$tests" | awk '{print $2}' | sort -u)
[ "$step" != run ] || builds=

for build in $builds; do
  mkdir -p "$out/$build/obj"
  define=PNA_BUILD_$(echo "$build" | tr a-z A-Z)
  built=$(date +%s)
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -j "$jobs" --x-assign unique --x-initial unique \
      -Wno-fatal -Wno-lint -Wno-style $opt rtl/verilator.vlt -f rtl/pna.f -f dv/top/tb.f $vflags_extra --top-module tb_top \
      +define+"$define" -Mdir "$out/$build/obj" -o ../sim >"$out/$build.build.log" 2>&1; then
    tail -30 "$out/$build.build.log"
    echo "FAIL build $build"
    exit 1
  fi
  echo "build $build ($(( $(date +%s) - built ))s)"
done
[ "$step" != build ] || exit 0

# Tests listed in dv/top/known_failures.txt (name build reason) are reported but do not fail the run.
known=dv/top/known_failures.txt
is_known() {
  [ -f "$known" ] && grep -q -E "^$1 $2( |$)" "$known"
}

failed=0
passed=0
known_failed=0
while read -r name build args; do
  seed=$(echo "$args" | tr ' ' '\n' | sed -n 's/^+seed=//p')
  # one test can run in one build with several seeds
  log=$out/${name}_${build}_s${seed:-1}.log
  pcap=$out/${name}_${build}_s${seed:-1}.pcap
  start=$(date +%s)
  # shellcheck disable=SC2086
  "$out/$build/sim" +verilator+rand+reset+2 +verilator+seed+"${seed:-1}" +test="$name" +pcap_out="$pcap" \
    +verilator+coverage+file+"${log%.log}.dat" $args \
    >"$log" 2>&1
  rc=$?
  status=FAIL
  if [ $rc -eq 0 ] && grep -q "^PASS $name" "$log"; then
    status=PASS
    stim=$(echo "$args" | tr ' ' '\n' | sed -n 's/^+pcap_in=//p')
    if [ -n "$stim" ]; then
      if ! "$python" dv/scripts/check_pcap.py --stimulus "$stim" --out "$pcap" >>"$log" 2>&1; then
        status=FAIL
      fi
    fi
  fi
  secs=$(( $(date +%s) - start ))
  measure=$(grep -E '^(LATENCY|INTAKE|HITLESS|HITLESS_LOAD|HITLESS_DETAIL|ROOT|GROUP_COMMIT|LOCAL_COMMIT|STAGED_DROPS|REFILL|ACL|ACL_SHAPES|INPUT_STALL|HITLESS_BATCH|HITLESS_BASE|HITLESS_BATCH_SHARE|STALL_OUT|STALL_HOLD|CORNER|PRIORITY|DROPPED|HOLD_BELOW|ACL_ADD|COMMIT_COPIES|STAT_GLOBAL|CMD_STORM|AGG_RATE) ' "$log" | tr '\n' ' ')
  if [ $status = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $name $build (${secs}s) $measure"
    if is_known "$name" "$build"; then
      echo "NOTE $name $build passes but is listed in $known"
    fi
  else
    reason=$(grep -m1 -E '^FAIL|%Error|ERROR' "$log")
    if is_known "$name" "$build"; then
      known_failed=$((known_failed + 1))
      echo "KNOWN-FAIL $name $build (${secs}s) $measure ${reason:-exit $rc}"
    else
      failed=$((failed + 1))
      echo "FAIL $name $build (${secs}s) $measure ${reason:-exit $rc}"
    fi
  fi
done <<<"$tests"

echo "top-level tests: $passed passed, $failed failed, $known_failed known failures"
[ $failed -eq 0 ]
