#!/usr/bin/env bash
# Check the Murphi models in dv/murphi with rumur.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
models=${MODEL_SRC:-$root/dv/murphi}
out=${MODEL_DIR:-$root/build/model}
limit=${MODEL_TIMEOUT:-300}
threads=${MODEL_THREADS:-2}

command -v rumur >/dev/null || { echo "FAIL model (rumur not found)"; exit 1; }
command -v cc >/dev/null || { echo "FAIL model (no C compiler)"; exit 1; }
mkdir -p "$out"

# A folder with its own Makefile or run script drives itself.
if [ -f "$models/Makefile" ]; then
  exec make -C "$models" OUT="$out"
fi
if [ -x "$models/run.sh" ]; then
  exec "$models/run.sh" "$out"
fi

shopt -s nullglob
files=("$models"/*.m)
[ ${#files[@]} -gt 0 ] || { echo "FAIL model (no .m files in dv/murphi)"; exit 1; }

# A model that runs past the time limit fails, because it must be cut down.
failed=0
for model in "${files[@]}"; do
  name=$(basename "$model" .m)
  result=ok
  if ! rumur --threads "$threads" "$model" --output "$out/$name.c" >"$out/$name.rumur.log" 2>&1; then
    result="rumur failed"
  elif ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >"$out/$name.cc.log" 2>&1; then
    result="C compile failed"
  else
    code=0
    timeout "$limit" "$out/$name" >"$out/$name.log" 2>&1 || code=$?
    if [ $code -eq 124 ]; then
      result="over $limit s"
    elif [ $code -ne 0 ]; then
      result="verifier exit code $code"
    fi
  fi
  if [ "$result" = ok ]; then
    echo "PASS model $name ($(grep -m1 -o '[0-9]* states' "$out/$name.log" | tail -1))"
  else
    echo "FAIL model $name ($result, see $out/$name.log)"
    failed=1
  fi
done
exit $failed
