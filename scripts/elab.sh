#!/usr/bin/env bash
# Elaborate one build in Yosys and fail on latches, loops and bad drivers.
# usage: elab.sh <file list> <top> <report dir>
set -euo pipefail

flist=$1
top=$2
out=$3
mkdir -p "$out"

# The clock gate latch is the only one allowed. It models the library ICG cell.
yosys -l "$out/$top.log" -q -p "
  read_slang -F $flist --top $top
  hierarchy -check -top $top
  proc
  flatten
  tee -o $out/$top.latches.txt select -list t:\$*latch* a:src=*rtl/common/cd_clk_gate.v:* %d
  select -assert-none t:\$*latch* a:src=*rtl/common/cd_clk_gate.v:* %d
  opt_clean
  tee -o $out/$top.check.txt check -assert
  tee -o $out/$top.stat.txt stat
" >/dev/null || {
  grep -h -A8 "ERROR\|Warning: " "$out/$top.log" | head -40
  exit 1
}
