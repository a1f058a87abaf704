#!/usr/bin/env bash
# Runs every SymbiYosys proof in dv/formal and prints one line per proof task, then runs the same
# properties as concurrent assertions in Verilator under random stimulus (dv/formal/tb_formal.sv).
# Any result but PASS fails the run: FAIL, UNKNOWN, TIMEOUT, ERROR or a missing status.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(realpath -m "${BUILD:-$root/build}")/formal
sby=${SBY:-sby}
limit=${FORMAL_TIMEOUT:-600}
par=${JOBS:-2}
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

# Proofs with the longest time-out start first, so that the two slots finish together
shopt -s nullglob
files=()
while read -r _ file; do
  files+=("$file")
done < <(for file in "$root"/dv/formal/*/*.sby; do
  # A miter against a planted fault needs the mutated copy, so make mutants runs it
  grep -q '_mutant\.sv' "$file" && continue
  echo "$(option "$file" - timeout) $file"
done | sort -k1,1nr -k2,2)
if [ ${#files[@]} -eq 0 ]; then
  echo "FAIL formal: no proofs found"
  exit 1
fi

# One proof task; its line goes to a file, so that tasks can run side by side
run_task() {
  local file=$1 task=$2 id=$3 name dir mode depth status start end result seconds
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
  (cd "$dir" && timeout "$limit" "$sby" -f --prefix "$out/$name" "$name.sby" "${args[@]}") \
    >"$out/$id.log" 2>&1
  status=$?
  end=$(date +%s.%N)
  result=$(awk 'NR == 1 {print $1}' "$out/$id/status" 2>/dev/null)
  [ $status -ne 124 ] || result=TIMEOUT
  [ -n "$result" ] || result=ERROR
  seconds=$(awk -v s="$start" -v e="$end" 'BEGIN {printf "%.1f", e - s}')
  printf '%-40s %-6s %-10s %-8s %s\n' "$id" "${mode:-?}" "${depth:--}" "$result" "$seconds" \
    >"$out/$id.line"
}

# Proof tasks, at most JOBS at a time
ids=()
for file in "${files[@]}"; do
  name=$(basename "$file" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$file" | grep -v -e '^\[' -e '^\s*$')
  [ -n "$tasks" ] || tasks=-
  for task in $tasks; do
    if [ "$task" = - ]; then id=$name; else id=${name}_$task; fi
    ids+=("$id")
    rm -f "$out/$id.line"
    while [ "$(jobs -rp | wc -l)" -ge "$par" ]; do
      wait -n
    done
    run_task "$file" "$task" "$id" &
  done
done
wait

printf '%-40s %-6s %-10s %-8s %s\n' proof mode depth result seconds
failed=0
count=0
for id in $(printf '%s\n' "${ids[@]}" | sort); do
  count=$((count + 1))
  if [ ! -f "$out/$id.line" ]; then
    printf '%-40s %-6s %-10s %-8s %s\n' "$id" ? - ERROR -
    failed=$((failed + 1))
    continue
  fi
  cat "$out/$id.line"
  if [ "$(awk '{print $4}' "$out/$id.line")" != PASS ]; then
    failed=$((failed + 1))
    grep -E 'failed assertion|counterexample trace|ERROR' "$out/$id.log" | sed 's/^/  /' | head -10
  fi
done

# Same properties in Verilator
sim=$out/sim
mkdir -p "$sim"
start=$(date +%s.%N)
result=FAIL
if (cd "$root" && verilator --binary --timing --assert -j "${JOBS:-2}" --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style rtl/verilator.vlt -f dv/formal/tb.f --top-module tb_formal \
    -Mdir "$sim/obj" -o ../sim -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0") \
    >"$sim/build.log" 2>&1; then
  # A fixed seed keeps the run the same from one CI run to the next
  if timeout "$limit" "$sim/sim" +verilator+rand+reset+2 +verilator+seed+"${FORMAL_SEED:-1}" >"$sim/run.log" 2>&1 &&
    grep -q '^PASS' "$sim/run.log"; then
    result=PASS
  fi
else
  result=ERROR
fi
end=$(date +%s.%N)
seconds=$(awk -v s="$start" -v e="$end" 'BEGIN {printf "%.1f", e - s}')
printf '%-40s %-6s %-10s %-8s %s\n' tb_formal sim "seed ${FORMAL_SEED:-1}" "$result" "$seconds"
count=$((count + 1))
if [ "$result" != PASS ]; then
  failed=$((failed + 1))
  grep -h -E '%Error|FAIL' "$sim/build.log" "$sim/run.log" 2>/dev/null | sed 's/^/  /' | head -10
else
  sed -n 's/^activity: /  /p' "$sim/run.log"
fi

if [ $failed -ne 0 ]; then
  echo "FAIL formal: $failed of $count runs did not pass"
  exit 1
fi
echo "PASS formal: $((count - 1)) proofs and the Verilator run"
