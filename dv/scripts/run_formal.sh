#!/usr/bin/env bash
# Runs every SymbiYosys proof in dv/formal and prints one line per proof task, and beside the proofs
# runs the same properties as concurrent assertions in Verilator under random stimulus
# (dv/formal/tb_formal.sv). Any result but PASS fails the run: FAIL, UNKNOWN, TIMEOUT, ERROR or a
# missing status. Each task runs under its own limit, the timeout option of its .sby, and a task
# without one fails.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(realpath -m "${BUILD:-$root/build}")/formal
sby=${SBY:-sby}
par=${JOBS:-2}
grace=30  # for sby to stop its solvers once its own timeout fires
sim_limit=1260  # Verilator build and run of tb_formal, each
mkdir -p "$out"

if ! command -v "$sby" >/dev/null 2>&1; then
  echo "FAIL formal: $sby not found"
  exit 1
fi

# Option of a .sby file for one task: a task-prefixed line wins over a plain one
option() {
  local file=$1 task=$2 key=$3 value
  value=$(sed -n "/^\[options\]/,/^\[/p" "$file" | sed -n "s/^$task: *$key  *//p" | head -1)
  [ -n "$value" ] || value=$(sed -n "/^\[options\]/,/^\[/p" "$file" | sed -n "s/^$key  *//p" | head -1)
  echo "$value"
}

# Proof tasks with their limits. Each limit is a fixed multiple of the task's run time, so the
# longest limits start first and the slots finish together.
shopt -s nullglob
tasks=()
while read -r line; do
  tasks+=("$line")
done < <(for file in "$root"/dv/formal/*/*.sby; do
  # A miter against a planted fault needs the mutated copy, so make mutants runs it
  grep -q '_mutant\.sv' "$file" && continue
  name=$(basename "$file" .sby)
  list=$(sed -n '/^\[tasks\]/,/^\[/p' "$file" | grep -v -e '^\[' -e '^\s*$' -e '^#')
  [ -n "$list" ] || list=-
  for task in $list; do
    if [ "$task" = - ]; then id=$name; else id=${name}_$task; fi
    limit=$(option "$file" "$task" timeout)
    echo "${limit:-0} $id $task $file"
  done
done | sort -k1,1nr -k2,2)
if [ ${#tasks[@]} -eq 0 ]; then
  echo "FAIL formal: no proofs found"
  exit 1
fi

# One proof task; its line goes to a file, so that tasks can run side by side
run_task() {
  local file=$1 task=$2 id=$3 limit=$4 name dir mode depth status start end result seconds
  local args=()
  name=$(basename "$file" .sby)
  dir=$(dirname "$file")
  [ "$task" = - ] || args=("$task")
  mode=$(option "$file" "$task" mode)
  depth=$(option "$file" "$task" depth)
  # A pdr proof has no depth; a k-induction proof is unbounded and shows its number of steps
  if [ "$mode" = prove ] && grep -q '^abc pdr' "$file"; then
    depth=unbounded
  elif [ "$mode" = prove ] && grep -q '^smtbmc' "$file"; then
    depth="k=$depth"
  fi
  rm -rf "${out:?}/$id"
  start=$(date +%s.%N)
  if [[ $limit =~ ^[1-9][0-9]*$ ]]; then
    # sby stops the task at its own timeout and reports TIMEOUT. The outer limit only catches a
    # task that does not stop, and counts as a time-out too.
    # Each task gets a folder of its own, because tasks of one .sby under a common prefix share a
    # status database that the next task's -f deletes.
    (cd "$dir" && timeout -k 10 $((limit + grace)) "$sby" -f -d "$out/$id" "$name.sby" \
      "${args[@]}") >"$out/$id.log" 2>&1
    status=$?
    result=$(awk 'NR == 1 {print $1}' "$out/$id/status" 2>/dev/null)
    [ $status -ne 124 ] && [ $status -ne 137 ] || result=TIMEOUT
    [ "$result" != PASS ] || [ $status -eq 0 ] || result=ERROR
    [ -n "$result" ] || result=ERROR
  else
    echo "ERROR: no timeout option for $id in $file" >"$out/$id.log"
    limit=-
    result=ERROR
  fi
  end=$(date +%s.%N)
  seconds=$(awk -v s="$start" -v e="$end" 'BEGIN {printf "%.1f", e - s}')
  printf '%-40s %-6s %-10s %-8s %-8s %s\n' "$id" "${mode:-?}" "${depth:--}" "$result" "$seconds" \
    "$limit" >"$out/$id.line"
}

# Same properties in Verilator, one job of the pool
run_sim() {
  local sim=$out/sim start end status result=FAIL seconds
  rm -rf "$sim"
  mkdir -p "$sim"
  start=$(date +%s.%N)
  if (cd "$root" && timeout -k 10 "$sim_limit" verilator --binary --timing --assert -j "$par" \
      --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style rtl/verilator.vlt \
      -f dv/formal/tb.f --top-module tb_formal -Mdir "$sim/obj" -o ../sim \
      -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0") >"$sim/build.log" 2>&1; then
    # A fixed seed keeps the run the same from one CI run to the next
    timeout -k 10 "$sim_limit" "$sim/sim" +verilator+rand+reset+2 \
      +verilator+seed+"${FORMAL_SEED:-1}" >"$sim/run.log" 2>&1
    status=$?
    if [ $status -eq 124 ] || [ $status -eq 137 ]; then
      result=TIMEOUT
    elif [ $status -eq 0 ] && grep -q '^PASS' "$sim/run.log"; then
      result=PASS
    fi
  else
    result=ERROR
  fi
  end=$(date +%s.%N)
  seconds=$(awk -v s="$start" -v e="$end" 'BEGIN {printf "%.1f", e - s}')
  printf '%-40s %-6s %-10s %-8s %-8s %s\n' tb_formal sim "seed ${FORMAL_SEED:-1}" "$result" \
    "$seconds" "$sim_limit" >"$out/tb_formal.line"
}

# The Verilator run and the proof tasks, at most JOBS at a time. The Verilator run starts first,
# as it is among the longest.
rm -f "$out/tb_formal.line"
run_sim &
ids=()
for line in "${tasks[@]}"; do
  read -r limit id task file <<<"$line"
  ids+=("$id")
  rm -f "$out/$id.line"
  while [ "$(jobs -rp | wc -l)" -ge "$par" ]; do
    wait -n
  done
  run_task "$file" "$task" "$id" "$limit" &
done
wait

printf '%-40s %-6s %-10s %-8s %-8s %s\n' proof mode depth result seconds limit
failed=0
count=0
for id in $(printf '%s\n' "${ids[@]}" | sort); do
  count=$((count + 1))
  if [ ! -f "$out/$id.line" ]; then
    printf '%-40s %-6s %-10s %-8s %-8s %s\n' "$id" ? - ERROR - -
    failed=$((failed + 1))
    continue
  fi
  cat "$out/$id.line"
  if [ "$(awk '{print $4}' "$out/$id.line")" != PASS ]; then
    failed=$((failed + 1))
    grep -E 'failed assertion|counterexample trace|ERROR|TIMEOUT' "$out/$id.log" | sed 's/^/  /' | head -10
  fi
done

if [ ! -f "$out/tb_formal.line" ]; then
  printf '%-40s %-6s %-10s %-8s %-8s %s\n' tb_formal sim - ERROR - -
  result=ERROR
else
  cat "$out/tb_formal.line"
  result=$(awk '{print $5}' "$out/tb_formal.line")
fi
count=$((count + 1))
if [ "$result" != PASS ]; then
  failed=$((failed + 1))
  grep -h -E '%Error|FAIL' "$out/sim/build.log" "$out/sim/run.log" 2>/dev/null | sed 's/^/  /' |
    head -10
else
  sed -n 's/^activity: /  /p' "$out/sim/run.log"
fi

if [ $failed -ne 0 ]; then
  echo "FAIL formal: $failed of $count runs did not pass"
  exit 1
fi
echo "PASS formal: $((count - 1)) proofs and the Verilator run"
