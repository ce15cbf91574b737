#!/usr/bin/env bash
# Run one block through OpenROAD-flow-scripts on ASAP7 and report its timing.
# usage: flow.sh synth|floorplan|pnr <unit> <output dir> [<sub-block>]
set -euo pipefail

step=$1
unit=$2
out=$(mkdir -p "$3" && cd "$3" && pwd)
block=${4:-$unit}
syn_dir=$(cd "$(dirname "$0")" && pwd)
repo=$(dirname "$syn_dir")
top=$block
params=()
sdc_extra=

# Sub-blocks
# A sub-block is synthesized from its unit's file list with the unit's
# parameters for it, from syn/blocks.txt. Any other module of the unit can be
# named too and keeps its defaults.
if [ "$block" != "$unit" ]; then
  while read -r name owner module rest; do
    if [ "$name" = "$block" ]; then
      [ "$owner" = "$unit" ] || { echo "FAIL $step $block: a sub-block of $owner, not of $unit"; exit 1; }
      top=$module
      for field in $rest; do
        case $field in
          sdc=*) sdc_extra=$syn_dir/${field#sdc=} ;;
          *) params+=("$field") ;;
        esac
      done
    fi
  done < <(sed 's/#.*//' "$syn_dir/blocks.txt")
  if [ -n "$sdc_extra" ] && [ ! -f "$sdc_extra" ]; then
    echo "FAIL $step $block: no SDC addition $sdc_extra"
    exit 1
  fi
  grep -qs "^module $top\b" "$repo/rtl/$unit/"*.v || {
    echo "FAIL $step $block: no module $top in rtl/$unit"
    exit 1
  }
fi

# Tools
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FAIL $step $top: FLOW_HOME does not point at OpenROAD-flow-scripts/flow"
  exit 1
fi
for tool in yosys openroad sta; do
  command -v "$tool" >/dev/null || { echo "FAIL $step $top: missing tool $tool"; exit 1; }
done

# File lists
if [ "$unit" = cd_top ]; then
  lists=("$repo/rtl/top/cd_top.f")
else
  lists=("$repo/rtl/$unit/$unit.f" "$repo/rtl/common/cd_common.f")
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
export CD_SYN_BLOCK=$block
export CD_SYN_PARAMS="${params[*]}"
export CD_SYN_SDC=$sdc_extra

orfs=(make -C "$FLOW_HOME" DESIGN_CONFIG="$syn_dir/config.mk" WORK_HOME="$out")
results=$out/results/asap7/$block/base
logs=$out/logs/asap7/$block/base

# Block name
# A module that stands for several blocks (the reader of cd_upk) is read under
# its own name and renamed to the block after elaboration, so every block
# netlist has a module name of its own. The flow reads the RTL only in its
# first step, so that step runs under the module name and the rest under the
# block name.
if [ "$top" != "$block" ]; then
  canonical=$results/1_1_yosys_canonicalize.rtlil
  if [ -f "$canonical" ] && ! grep -qx "module \\\\$block" "$canonical"; then
    rm -f "$canonical"
  fi
  echo "reading $top as $block"
  "${orfs[@]}" "$canonical" >"$out/$block.read.log" 2>&1 || {
    tail -n 30 "$out/$block.read.log"
    echo "FAIL synth $block: flow stopped reading $top, see $out/$block.read.log"
    exit 1
  }
  top=$block
  export CD_SYN_TOP=$block
fi

# A changed SDC addition must reach the flow's own copy of the constraints.
if [ -n "$sdc_extra" ] && [ -f "$results/1_synth.sdc" ] && [ "$sdc_extra" -nt "$results/1_synth.sdc" ]; then
  rm -f "$results/1_synth.odb" "$results/1_synth.sdc"
fi

# Synthesis
echo "synthesizing $block${params:+ (${params[*]})} (log in $logs)"
"${orfs[@]}" synth >"$out/$block.synth.log" 2>&1 || {
  tail -n 30 "$out/$block.synth.log"
  echo "FAIL synth $block: flow stopped, see $out/$block.synth.log"
  exit 1
}
# The last count and area are the totals of a hierarchical netlist.
awk '/ cells$/ { cells = $1 } /Chip area/ { area = $NF }
  END { printf "cells %d, area %.1f um2\n", cells, area }' \
  "$out/reports/asap7/$block/base/synth_stat.txt" | tee "$out/$block.area.log"

# Timing of the synthesized netlist at the slow corner
CD_STA_TOP=$top \
  CD_STA_NETLIST=$results/1_2_yosys.v \
  CD_STA_SDC=$syn_dir/constraint.sdc \
  CD_STA_LIBS="$("${orfs[@]}" --no-print-directory print-WC_LIB_FILES | sed -n "s/^WC_LIB_FILES: //p")" \
  sta -no_init -no_splash -exit "$syn_dir/synth_sta.tcl" | tee "$out/$block.sta.log"
grep -q "^worst setup slack" "$out/$block.sta.log" || {
  echo "FAIL synth $block: no timing result"
  exit 1
}

[ "$step" = synth ] && exit 0

# Floorplan only
if [ "$step" = floorplan ]; then
  echo "floorplanning $block"
  "${orfs[@]}" clean_floorplan >/dev/null 2>&1 || true
  "${orfs[@]}" floorplan >"$out/$block.floorplan.log" 2>&1 || {
    tail -n 30 "$out/$block.floorplan.log"
    echo "FAIL floorplan $block: flow stopped, see $out/$block.floorplan.log"
    exit 1
  }
  grep -h "IFP-0100" "$logs"/2_1_floorplan.log || true
  grep -h "^Design area" "$logs"/2_*.log | tail -n 1 || true
  echo "PASS floorplan $block"
  exit 0
fi

# Layout
echo "placing and routing $block"
"${orfs[@]}" finish >"$out/$block.pnr.log" 2>&1 || {
  tail -n 30 "$out/$block.pnr.log"
  echo "FAIL pnr $block: flow stopped, see $out/$block.pnr.log"
  exit 1
}
"${orfs[@]}" run RUN_SCRIPT="$syn_dir/signoff.tcl" RUN_LOG_NAME_STEM=signoff \
  >"$out/$block.signoff.log" 2>&1 || true
grep -E "^(routed|unrouted|router|WC|BC|PASS|FAIL)" "$out/$block.signoff.log" || true
grep -q "^PASS pnr $block" "$out/$block.signoff.log" || {
  grep -q "^FAIL pnr" "$out/$block.signoff.log" || echo "FAIL pnr $block: no result, see $out/$block.signoff.log"
  exit 1
}
