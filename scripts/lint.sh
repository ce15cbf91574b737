#!/usr/bin/env bash
# Lint every shipped build with Verilator -Wall and slang.
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${LINT_DIR:-$root/build/lint}
vlt_waivers=$root/scripts/lint/verilator_waivers.vlt
slang_waivers=$root/scripts/lint/slang_waivers.f
common_f=$root/rtl/common/cd_common.f
mkdir -p "$out"
failed=0

# name, top module, then file list arguments
lint_one() {
  local name=$1 top=$2
  shift 2
  local status=PASS
  if ! verilator --lint-only -Wall "$vlt_waivers" "$@" --top-module "$top" \
    >"$out/$name.verilator.log" 2>&1; then
    status=FAIL
  fi
  if ! slang -f "$slang_waivers" "$@" --top "$top" >"$out/$name.slang.log" 2>&1; then
    status=FAIL
  fi
  echo "$status lint $name ($top)"
  if [ "$status" = FAIL ]; then
    failed=1
    grep -h -m 5 "%Error\|%Warning\|error:\|warning:" "$out/$name.verilator.log" "$out/$name.slang.log" | sed 's/^/    /'
  fi
}

# Wrappers, and the RAM with its macro tiling
for top in cd_sync cd_rst_sync cd_clk_gate cd_fifo cd_async_fifo cd_ram_1r1w; do
  lint_one "common_$top" "$top" -F "$common_f"
done
for shape in "128 512 7" "192 512 8" "32 100 5"; do
  read -r depth width addr <<<"$shape"
  lint_one "common_ram_macro_${depth}x${width}" cd_ram_1r1w -F "$common_f" \
    -F "$root/rtl/common/cd_common_macros.f" \
    -GDEPTH="$depth" -GWIDTH="$width" -GADDR_W="$addr"
done

# Units, each on its own with the wrappers. A unit without a file list fails.
for dir in "$root"/rtl/cd_*/; do
  unit=$(basename "$dir")
  f=$dir$unit.f
  if [ ! -f "$f" ]; then
    echo "FAIL lint $unit (no file list $unit.f)"
    failed=1
    continue
  fi
  if grep -q "cd_common.f" "$f"; then
    lint_one "$unit" "$unit" -F "$f"
  else
    lint_one "$unit" "$unit" -F "$common_f" -F "$f"
  fi
done

# Whole design
if [ -f "$root/rtl/top/cd_top.f" ]; then
  lint_one cd_top cd_top -F "$root/rtl/top/cd_top.f"
else
  echo "FAIL lint cd_top (no file list rtl/top/cd_top.f)"
  failed=1
fi

exit $failed
