#!/usr/bin/env bash
# Run every SymbiYosys task in dv/formal, then the harnesses in Verilator.
# usage: run.sh [output dir]
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
out=$(mkdir -p "${1:-$here/../../build/formal}" && cd "${1:-$here/../../build/formal}" && pwd)
limit=${FORMAL_TIMEOUT:-300}
jobs=${FORMAL_JOBS:-$(nproc)}
seed=${FORMAL_SEED:-1}
cycles=${FORMAL_CYCLES:-200000}

passed=0
failed=0

# A missing tool is a failure, never a skip
for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 verilator timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL formal (missing tool: $tool)"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# One task: PASS only when sby reports PASS. FAIL, UNKNOWN, ERROR and a
# timeout all count as failures.
run_task() {
  local file=$1 task=$2
  local name
  name=$(basename "$file" .sby)
  local dir="$out/${name}_${task}"
  local start=$SECONDS
  (cd "$here" && timeout "$limit" sby -f -d "$dir" "$file" "$task") \
    >"$out/${name}_${task}.log" 2>&1
  local code=$?
  local status=ERROR
  [ -f "$dir/status" ] && status=$(awk '{print $1; exit}' "$dir/status")
  [ $code -eq 124 ] && status=TIMEOUT
  echo "$status $name.$task $((SECONDS - start))" >"$out/${name}_${task}.result"
}

rm -f "$out"/*.result
running=0
for file in "$here"/*.sby; do
  for task in $(cd "$here" && sby --dumptasks "$(basename "$file")"); do
    run_task "$(basename "$file")" "$task" &
    running=$((running + 1))
    if [ $running -ge "$jobs" ]; then
      wait -n
      running=$((running - 1))
    fi
  done
done
wait

# A task listed in known_fail.txt fails as its known issue says and does not
# fail the run. It must still fail, by a found violation: a timeout, an error
# or a pass of such a task fails the run, so the list is kept current.
known=$(grep -v '^#' "$here/known_fail.txt" 2>/dev/null | awk 'NF {print $1}')
known_failed=0

for result in "$out"/*.result; do
  read -r status name time <"$result"
  if echo "$known" | grep -qxF "$name"; then
    if [ "$status" = FAIL ]; then
      echo "KNOWN-FAIL formal $name (${time} s, see $out/${name/./_}.log)"
      known_failed=$((known_failed + 1))
    else
      echo "FAIL formal $name ($status, ${time} s, listed known-fail but did not end in a found violation)"
      failed=$((failed + 1))
    fi
  elif [ "$status" = PASS ]; then
    echo "PASS formal $name (${time} s)"
    passed=$((passed + 1))
  else
    echo "FAIL formal $name ($status, ${time} s, see $out/${name/./_}.log)"
    failed=$((failed + 1))
  fi
done

# A listed task that no longer runs would otherwise never be checked again
for name in $known; do
  if [ ! -f "$out/${name/./_}.result" ]; then
    echo "FAIL formal $name (listed known-fail, but no such task ran)"
    failed=$((failed + 1))
  fi
done

# The same properties as concurrent assertions in Verilator
sim="$out/sim"
mkdir -p "$sim"
start=$SECONDS
if ! (cd "$here" && verilator --binary --timing --assert -Wno-fatal -O2 --x-assign unique \
  --x-initial unique -j 2 --timescale 1ns/1ps --top-module cd_fv_tb -F cd_fv_tb.f \
  -Mdir "$sim/obj") >"$sim/build.log" 2>&1; then
  echo "FAIL formal sim (build, see $sim/build.log)"
  failed=$((failed + 1))
else
  timeout "$limit" "$sim/obj/Vcd_fv_tb" +SEED="$seed" +CYCLES="$cycles" +verilator+rand+reset+2 \
    >"$sim/run.log" 2>&1
  if grep -q "^TEST PASSED" "$sim/run.log" && ! grep -qE "%Error|%Fatal|ERROR" "$sim/run.log"; then
    echo "PASS formal sim ($((SECONDS - start)) s, $cycles cycles, seed $seed)"
    passed=$((passed + 1))
  else
    echo "FAIL formal sim (see $sim/run.log)"
    failed=$((failed + 1))
  fi
fi

echo "$passed passed, $failed failed, $known_failed known-fail"
[ $failed -eq 0 ]
