#!/usr/bin/env bash
# Run one block through OpenROAD-flow-scripts on ASAP7 and report its timing.
# usage: flow.sh synth|pnr <top> <output dir>
set -euo pipefail

step=$1
top=$2
out=$(mkdir -p "$3" && cd "$3" && pwd)
syn_dir=$(cd "$(dirname "$0")" && pwd)
repo=$(dirname "$syn_dir")

# Tools
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FAIL $step $top: FLOW_HOME does not point at OpenROAD-flow-scripts/flow"
  exit 1
fi
for tool in yosys openroad sta; do
  command -v "$tool" >/dev/null || { echo "FAIL $step $top: missing tool $tool"; exit 1; }
done

# File lists
if [ "$top" = cd_top ]; then
  lists=("$repo/rtl/top/cd_top.f")
else
  lists=("$repo/rtl/$top/$top.f" "$repo/rtl/common/cd_common.f")
fi
lists+=("$repo/rtl/common/cd_common_macros.f")

files=()
incdirs=()
defines=()
declare -A seen

# Expand one .f list. Paths are relative to the list, as with -F.
expand_list() {
  local list=$1
  local dir
  local line
  local path
  [ -f "$list" ] || { echo "FAIL $step $top: no file list $list"; exit 1; }
  dir=$(cd "$(dirname "$list")" && pwd)
  while read -r line || [ -n "$line" ]; do
    read -r line <<<"${line%%//*}" || true
    case $line in
      "") ;;
      +incdir+*)
        path=$(realpath -m "$dir/${line#+incdir+}")
        [ -n "${seen[$path]:-}" ] || { seen[$path]=1; incdirs+=("$path"); }
        ;;
      +define+*) defines+=("${line#+define+}") ;;
      "-F "*) expand_list "$dir/${line#-F }" ;;
      *)
        path=$(realpath -m "$dir/$line")
        [ -n "${seen[$path]:-}" ] || { seen[$path]=1; files+=("$path"); }
        ;;
    esac
  done <"$list"
}

for list in "${lists[@]}"; do
  expand_list "$list"
done

export CD_SYN_TOP=$top
export CD_SYN_FILES="${files[*]}"
export CD_SYN_INCDIRS="${incdirs[*]}"
export CD_SYN_DEFINES="${defines[*]}"

orfs=(make -C "$FLOW_HOME" DESIGN_CONFIG="$syn_dir/config.mk" WORK_HOME="$out")
results=$out/results/asap7/$top/base
logs=$out/logs/asap7/$top/base

# Synthesis
echo "synthesizing $top (log in $logs)"
"${orfs[@]}" synth >"$out/$top.synth.log" 2>&1 || {
  tail -n 30 "$out/$top.synth.log"
  echo "FAIL synth $top: flow stopped, see $out/$top.synth.log"
  exit 1
}
# The last count and area are the totals of a hierarchical netlist.
awk '/ cells$/ { cells = $1 } /Chip area/ { area = $NF }
  END { printf "cells %d, area %.1f um2\n", cells, area }' \
  "$out/reports/asap7/$top/base/synth_stat.txt" | tee "$out/$top.area.log"

# Timing of the synthesized netlist at the slow corner
CD_STA_TOP=$top \
  CD_STA_NETLIST=$results/1_2_yosys.v \
  CD_STA_SDC=$syn_dir/constraint.sdc \
  CD_STA_LIBS="$("${orfs[@]}" --no-print-directory print-WC_LIB_FILES | sed -n "s/^WC_LIB_FILES: //p")" \
  sta -no_init -no_splash -exit "$syn_dir/synth_sta.tcl" | tee "$out/$top.sta.log"
grep -q "^worst setup slack" "$out/$top.sta.log" || {
  echo "FAIL synth $top: no timing result"
  exit 1
}

[ "$step" = synth ] && exit 0

# Layout
echo "placing and routing $top"
"${orfs[@]}" finish >"$out/$top.pnr.log" 2>&1 || {
  tail -n 30 "$out/$top.pnr.log"
  echo "FAIL pnr $top: flow stopped, see $out/$top.pnr.log"
  exit 1
}
"${orfs[@]}" run RUN_SCRIPT="$syn_dir/signoff.tcl" RUN_LOG_NAME_STEM=signoff \
  >"$out/$top.signoff.log" 2>&1 || true
grep -E "^(routed|unrouted|router|WC|BC|PASS|FAIL)" "$out/$top.signoff.log" || true
grep -q "^PASS pnr $top" "$out/$top.signoff.log" || {
  grep -q "^FAIL pnr" "$out/$top.signoff.log" || echo "FAIL pnr $top: no result, see $out/$top.signoff.log"
  exit 1
}
