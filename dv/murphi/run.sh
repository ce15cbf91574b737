#!/usr/bin/env bash
# Build and run every Murphi model configuration, failing on any error
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=${1:-${MODEL_DIR:-$root/build/model}}
limit=${MODEL_TIMEOUT:-300}
threads=${MODEL_THREADS:-2}

for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL: $tool not found (apt-get install rumur)" >&2
    exit 1
  fi
done
mkdir -p "$out"

# Name, model, constant overrides, expected outcome (pass, or the text a
# failing run must print). The retry model runs in three configurations,
# because credits, late arrivals and width change together do not finish
# in five minutes. The runs with one NAK per error run and with headers
# dropped while discarding keep rules the model was first written with and
# must still find their livelock and deadlock. Only a message that arrives
# after reset is ever being packed, so the runs that queue every message at
# reset leave the hold for a packed message out. Two messages with one
# arriving late, which would join the hold to a starved sender, passed ten
# million states without finishing.
width="WIDTH_CHANGE=true CREDITS=false MSGS=1 MSGS_AT_RESET=1 FILL_HOLD=false"
credit="WIDTH_CHANGE=false CREDITS=true MSGS=2 MSGS_AT_RESET=2 FILL_HOLD=false"
runs=(
  "retry_credit|cd_retry.m|$credit|pass"
  "retry_standby|cd_retry.m|WIDTH_CHANGE=false CREDITS=true MSGS=1 MSGS_AT_RESET=0|pass"
  "retry_width|cd_retry.m|$width|pass"
  "retry_width_one_nak|cd_retry.m|$width NAK_PER_IDLE_RUN=false|delivered and acknowledged\" violated"
  "retry_nak_cross|cd_retry.m|$credit TIMER_AFTER_LOSS=true|pass"
  "retry_nak_cross_dropped|cd_retry.m|$credit TIMER_AFTER_LOSS=true DISCARD_HEADERS=false|deadlock"
  "rtx_pipe|cd_rtx_pipe.m||pass"
)

passed=0
failed=0
for run in "${runs[@]}"; do
  IFS='|' read -r name model overrides expect <<<"$run"
  src="$out/$name.m"
  cp "$here/$model" "$src"
  for setting in $overrides; do
    key=${setting%%=*}
    value=${setting#*=}
    if ! grep -q -E "^  $key: " "$src"; then
      echo "FAIL $name: no constant $key in $model"
      failed=$((failed + 1))
      continue 2
    fi
    sed -i -E "s/^(  $key: )[^;]*;/\1$value;/" "$src"
  done

  # Build
  if ! rumur --threads "$threads" --deadlock-detection stuck --colour off \
      --output "$out/$name.c" "$src" >"$out/$name.build.log" 2>&1 ||
     ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread \
      >>"$out/$name.build.log" 2>&1; then
    echo "FAIL $name: build, see $out/$name.build.log"
    failed=$((failed + 1))
    continue
  fi

  # Run
  start=$(date +%s)
  timeout "$limit" "$out/$name" >"$out/$name.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  states=$(grep -o -E '[0-9]+ states, [0-9]+ rules fired' "$out/$name.log" | tail -1)
  if [ "$status" -eq 124 ]; then
    verdict="time-out after ${limit} s"
  elif [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
      verdict=pass
    else
      verdict="error, see $out/$name.log"
    fi
  elif grep -q -F "$expect" "$out/$name.log"; then
    verdict=pass
  else
    verdict="expected failure not seen: $expect"
  fi

  if [ "$verdict" = pass ] && [ "$expect" != pass ]; then
    echo "PASS $name: expected failure found, $states in ${seconds} s"
    passed=$((passed + 1))
  elif [ "$verdict" = pass ]; then
    echo "PASS $name: $states in ${seconds} s"
    passed=$((passed + 1))
  else
    echo "FAIL $name: $verdict (${seconds} s)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
