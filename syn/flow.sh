#!/usr/bin/env bash
# Run one block through OpenROAD-flow-scripts on ASAP7 and report its timing.
# usage: flow.sh synth|ports|floorplan|pnr <unit> <output dir> [<sub-block>]
#        flow.sh assemble|routed <unit> <output dir>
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

# Assembled unit
# The unit top is synthesized with its blocks as black boxes (the glue), and
# OpenSTA times the whole unit from the glue and the blocks' own netlists. The
# assemble step takes the synthesized blocks from the output folder. The routed
# step takes the final netlist and parasitics of each block from the layout
# folder (CD_PNR_DIR), or with CD_ROUTED_SPEF=0 the synthesized netlists there
# without parasitics.
#
# In the routed step a block may be one of several instances of a module
# (the readers of cd_upk). The glue keeps the module as one black box, and each
# of its instances is given the block whose parameters in syn/blocks.txt match
# its own, so that it links to that block's netlist.
block_netlists=()
block_modules=()
block_spefs=()
black_boxes=()
block_rows=()
if [ "$step" = assemble ] || [ "$step" = routed ]; then
  [ "$block" = "$unit" ] || { echo "FAIL $step $block: name a unit, not a sub-block"; exit 1; }
  pnr_dir=${CD_PNR_DIR:-$repo/build/pnr}
  while read -r name owner module rest; do
    [ "$owner" = "$unit" ] || continue
    [ "$name" = "$module" ] || [ "$step" = routed ] || {
      echo "FAIL $step $unit: block $name is a renamed $module, which the glue cannot tell apart"
      exit 1
    }
    [[ " ${black_boxes[*]} " == *" $module "* ]] || black_boxes+=("$module")
    block_rows+=("$name $module $rest")
    if [ "$step" = assemble ]; then
      netlist=$out/results/asap7/$name/base/1_2_yosys.v
      [ -f "$netlist" ] || { echo "FAIL assemble $unit: no netlist of $name, run make synth UNIT=$unit SUB=$name"; exit 1; }
    elif [ "${CD_ROUTED_SPEF:-1}" = 0 ]; then
      netlist=$pnr_dir/results/asap7/$name/base/1_2_yosys.v
      [ -f "$netlist" ] || { echo "FAIL routed $unit: no netlist of $name in $pnr_dir"; exit 1; }
    else
      netlist=$pnr_dir/results/asap7/$name/base/6_final.v
      spef=$pnr_dir/results/asap7/$name/base/6_final.spef
      [ -f "$netlist" ] && [ -f "$spef" ] || {
        echo "FAIL routed $unit: no routed result of $name in $pnr_dir, run make pnr UNIT=$unit SUB=$name"
        exit 1
      }
      block_spefs+=("$spef")
    fi
    block_modules+=("$name")
    block_netlists+=("$netlist")
  done < <(sed 's/#.*//' "$syn_dir/blocks.txt" | awk 'NF')
  [ ${#block_modules[@]} -gt 0 ] || { echo "FAIL $step $unit: no blocks in syn/blocks.txt"; exit 1; }
  block=${unit}_glue
  export SYNTH_BLACKBOXES="${black_boxes[*]}"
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

# A changed SDC addition, or a file of syn/ that it sources, must reach the
# flow's own copy of the constraints.
if [ -n "$sdc_extra" ] && [ -f "$results/1_synth.sdc" ]; then
  for sdc in "$sdc_extra" $(grep -o '[A-Za-z0-9_]*\.sdc' "$sdc_extra" | sort -u | sed "s|^|$syn_dir/|"); do
    if [ -f "$sdc" ] && [ "$sdc" -nt "$results/1_synth.sdc" ]; then
      rm -f "$results/1_synth.odb" "$results/1_synth.sdc"
    fi
  done
fi

# Synthesis
# The glue stops at the Yosys netlist, because OpenROAD cannot read a netlist
# with black boxes in it.
synth_target=synth
[ -n "${SYNTH_BLACKBOXES:-}" ] && synth_target=$results/1_2_yosys.v
echo "synthesizing $block${params:+ (${params[*]})} (log in $logs)"
"${orfs[@]}" "$synth_target" >"$out/$block.synth.log" 2>&1 || {
  tail -n 30 "$out/$block.synth.log"
  echo "FAIL synth $block: flow stopped, see $out/$block.synth.log"
  exit 1
}
# The last count and area are the totals of a hierarchical netlist.
awk '/ cells$/ { cells = $1 } /Chip area/ { area = $NF }
  END { printf "cells %d, area %.1f um2\n", cells, area }' \
  "$out/reports/asap7/$block/base/synth_stat.txt" | tee "$out/$block.area.log"

# Yosys writes the black boxes with every parameter of the unit, which the
# Verilog reader of OpenSTA does not take, and the blocks need none.
if [ -n "${SYNTH_BLACKBOXES:-}" ] && [ "$step" != routed ]; then
  perl -0pe 's/^(  \S+) #\(\n.*?\n  \) (\S+ \()/$1 $2/gms' "$results/1_2_yosys.v" >"$out/$block.v"
fi

# Block of each instance
# An instance that matches no block, or more than one, stops the run.
if [ "$step" = routed ]; then
  rows=$(printf '%s\n' "${block_rows[@]}")
  CD_GLUE_ROWS=$rows CD_GLUE_UNIT=$unit perl -0pe '
    BEGIN {
      for my $row (split /\n/, $ENV{CD_GLUE_ROWS}) {
        my ($name, $module, @fields) = split " ", $row;
        my %params = map { split /=/, $_, 2 } grep { /=/ && !/^sdc=/ } @fields;
        push @{$blocks{$module}}, [$name, \%params];
      }
    }
    sub number {
      my ($text) = @_;
      $text =~ s/_//g;
      return $text if $text =~ /^-?\d+$/;
      my ($width, $signed, $base, $digits) = $text =~ /^(\d*)\x27(s?)([bodh])([0-9a-f]+)$/i
        or return undef;
      my $value = 0;
      my $radix = {b => 2, o => 8, d => 10, h => 16}->{lc $base};
      $value = $value * $radix + hex($_) for split //, $digits;
      $value -= 2**$width if $signed && $width && $value >= 2**($width - 1);
      return $value;
    }
    sub block_of {
      my ($module, $list, $inst) = @_;
      return $module unless $blocks{$module};
      my %given = $list =~ /\.(\w+)\(([^()]*)\)/g;
      my @found;
      for my $block (@{$blocks{$module}}) {
        my ($name, $params) = @$block;
        my $match = 1;
        for my $key (keys %$params) {
          my $value = exists $given{$key} ? number($given{$key}) : undef;
          $match = 0 unless defined $value && $value == number($params->{$key});
        }
        push @found, $name if $match;
      }
      @found == 1 or die "FAIL routed $ENV{CD_GLUE_UNIT}: instance $inst of $module matches "
        . (@found ? "blocks @found" : "no block") . " in syn/blocks.txt\n";
      return $found[0];
    }
    s/^  (\S+) #\(\n((?:    [^\n]*\n)*)  \) (\S+) +\(/"  " . block_of($1, $2, $3) . " $3 ("/gme;
  ' "$results/1_2_yosys.v" >"$out/$block.v" || exit 1
  if grep -q '^  [^ ]* #($' "$out/$block.v"; then
    echo "FAIL routed $unit: an instance in $out/$block.v still has its parameters"
    exit 1
  fi
fi

# Timing of the unit from its routed blocks, at every corner
if [ "$step" = routed ]; then
  corners=$("${orfs[@]}" --no-print-directory print-CORNERS | sed -n "s/^CORNERS: //p")
  for corner in $corners; do
    export "CD_STA_LIBS_$corner=$("${orfs[@]}" --no-print-directory print-${corner}_LIB_FILES | sed -n "s/^${corner}_LIB_FILES: //p")"
  done
  CD_ASM_BLOCKS="${block_modules[*]}" \
    CD_ASM_NETLISTS="${block_netlists[*]}" \
    CD_ROUTED_SPEFS="${block_spefs[*]}" \
    CD_ROUTED_UNIT=$unit \
    CORNERS=$corners \
    CD_STA_TOP=$block \
    CD_STA_NETLIST=$out/$block.v \
    CD_STA_SDC=$syn_dir/constraint.sdc \
    sta -no_init -no_splash -exit "$syn_dir/routed.tcl" | tee "$out/$unit.routed.log"
  grep -q "^PASS routed $unit" "$out/$unit.routed.log" || {
    grep -q "^FAIL routed" "$out/$unit.routed.log" || echo "FAIL routed $unit: no result, see $out/$unit.routed.log"
    exit 1
  }
  exit 0
fi

# Timing of the assembled unit, and the port budgets of each block in it
if [ "$step" = assemble ]; then
  cat >"$out/$block.assemble.tcl" <<'EOF'
source $::env(CD_STA_SETUP)

# Whole unit
puts [format "worst setup slack %.1f ps" [worst_slack -max]]
foreach clock [all_clocks] {
  set group [get_name $clock]
  set failing [find_timing_paths -path_delay max -path_group [list $group] \
    -group_path_count 1000000 -slack_max 0]
  puts [format "clock %s: worst setup slack %.1f ps, %d failing endpoints" $group \
    [get_property [lindex [find_timing_paths -path_delay max -path_group [list $group]] 0] slack] \
    [llength $failing]]
}
report_checks -path_delay max -group_path_count 1 -format end

# Budgets
# An input of a block gets the latest arrival at its loads inside the block.
# An output gets the period less the earliest required time at its loads
# outside the block, where an output port of the unit counts with its own
# delay. Wires are ideal, so a net has one arrival.
set period 2083.0

proc pin_times {pin} {
  set times {}
  foreach rf {rise fall} {
    set arrival [get_property $pin arrival_max_$rf]
    set slack [get_property $pin slack_max_$rf]
    if {$arrival eq "" || $slack eq "" || abs($slack) > 1.0e10} {
      continue
    }
    lappend times [list $arrival [expr {$arrival + $slack}]]
  }
  return $times
}

foreach cell [get_cells *] {
  set module [get_property $cell ref_name]
  if {[lsearch -exact $::env(CD_ASM_BLOCKS) $module] < 0} {
    continue
  }
  set inst [get_name $cell]
  set budgets [dict create]
  foreach pin [get_pins $inst/*] {
    regsub {\[[0-9]+\]$} [get_name $pin] {} bus
    set direction [get_property $pin direction]
    set figure {}
    set other {}
    set connected [$pin connected_pin_iterator]
    while {[$connected has_next]} {
      set leaf [$connected next]
      set name [get_full_name $leaf]
      if {[$leaf is_top_level_port]} {
        set other "port $name"
        if {$direction eq "output"} {
          foreach time [pin_times $leaf] {
            lassign $time arrival required
            set needed [expr {$period - $required}]
            if {$figure eq {} || $needed > $figure} {
              set figure $needed
            }
          }
        }
        continue
      }
      if {![$leaf is_leaf]} {
        continue
      }
      set inside [string match $inst/* $name]
      if {[get_property $leaf direction] ne "input"} {
        if {!$inside} {
          set other [lindex [split $name /] 0]
        }
        continue
      }
      foreach time [pin_times $leaf] {
        lassign $time arrival required
        if {$direction eq "input" && $inside} {
          if {$figure eq {} || $arrival > $figure} {
            set figure $arrival
          }
        } elseif {$direction eq "output" && !$inside} {
          set needed [expr {$period - $required}]
          if {$figure eq {} || $needed > $figure} {
            set figure $needed
            set other [lindex [split $name /] 0]
          }
        }
      }
    }
    $connected finish
    if {$figure eq {}} {
      continue
    }
    if {![dict exists $budgets $bus] || $figure > [lindex [dict get $budgets $bus] 1]} {
      dict set budgets $bus [list $direction $figure $other]
    }
  }
  dict for {bus budget} $budgets {
    lassign $budget direction figure other
    if {[string match _*_ $other]} {
      set other glue
    }
    puts [format "budget %-16s %-6s %-28s %7.1f  %s" $module $direction $bus $figure $other]
  }
}
EOF
  CD_ASM_BLOCKS="${block_modules[*]}" \
    CD_ASM_NETLISTS="${block_netlists[*]}" \
    CD_STA_SETUP=$syn_dir/sta_setup.tcl \
    CD_STA_TOP=$block \
    CD_STA_NETLIST=$out/$block.v \
    CD_STA_SDC=$syn_dir/constraint.sdc \
    CD_STA_LIBS="$("${orfs[@]}" --no-print-directory print-WC_LIB_FILES | sed -n "s/^WC_LIB_FILES: //p")" \
    sta -no_init -no_splash -exit "$out/$block.assemble.tcl" | tee "$out/$block.assemble.log"
  grep -q "^worst setup slack" "$out/$block.assemble.log" && grep -q "^budget " "$out/$block.assemble.log" || {
    echo "FAIL assemble $unit: no timing or no budgets"
    exit 1
  }
  exit 0
fi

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

# Port timing
# Prints, for each port bus of the block, the latest arrival at an output from
# our own registers, and the delay from an input to our capture flops (setup
# included) or through to an output. These are the figures that the SDC of a
# neighbouring block takes as its port budgets.
if [ "$step" = ports ]; then
  cat >"$out/$block.ports.tcl" <<'EOF'
source $::env(CD_STA_SETUP)

set inputs {}
foreach port [all_inputs -no_clocks] {
  if {![string match *rst_n [get_name $port]]} {
    lappend inputs $port
  }
}
set outputs [all_outputs]

proc set_port_delays {input_delay} {
  global inputs outputs
  set add {}
  foreach clock [all_clocks] {
    set_input_delay $input_delay -clock $clock {*}$add $inputs
    set_output_delay 0 -clock $clock {*}$add $outputs
    set add -add_delay
  }
}

proc buses {ports} {
  set groups [dict create]
  foreach port $ports {
    regsub {\[[0-9]+\]$} [get_name $port] {} name
    dict lappend groups $name $port
  }
  return $groups
}

# Worst path per kind: launched by a register, ending at a register or at a
# port. Instance pins have a slash in their names and ports do not. The time
# of a path is the period of its capturing clock less its slack, so that ports
# on aclk get their own figures.
proc worst_paths {args} {
  set result [dict create]
  foreach path [find_timing_paths -path_delay max {*}$args -group_path_count 100000 \
      -endpoint_path_count 1 -unique_paths_to_endpoint] {
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    set kind [expr {[string first / $end] < 0 ? "port" : "reg"}]
    if {[string first / $start] >= 0} {
      set kind from_reg
    }
    set period [get_property [get_property $path endpoint_clock] period]
    set time [expr {$period - [get_property $path slack]}]
    if {![dict exists $result $kind] || $time > [lindex [dict get $result $kind] 0]} {
      dict set result $kind [list $time $start $end]
    }
  }
  return $result
}

# Outputs, with the inputs pushed far back so that only our registers count
set_port_delays -100000
dict for {name ports} [buses $outputs] {
  set worst [worst_paths -to $ports]
  if {[dict exists $worst from_reg]} {
    lassign [dict get $worst from_reg] time start
    puts [format "out %-28s arrival %7.1f from %s" $name $time $start]
  } else {
    puts [format "out %-28s arrival    none" $name]
  }
}

# Inputs, and outputs reached straight from an input
set_port_delays 0
dict for {name ports} [buses $outputs] {
  set worst [worst_paths -from $inputs -to $ports]
  if {[dict exists $worst port]} {
    lassign [dict get $worst port] time start
    puts [format "out %-28s through %7.1f from %s" $name $time $start]
  }
}
dict for {name ports} [buses $inputs] {
  set worst [worst_paths -from $ports]
  set line [format "in  %-28s" $name]
  if {[dict exists $worst reg]} {
    lassign [dict get $worst reg] time start end
    append line [format " needed %7.1f to %s" $time $end]
  } else {
    append line " needed    none"
  }
  if {[dict exists $worst port]} {
    lassign [dict get $worst port] time start end
    append line [format " through %7.1f to %s" $time $end]
  }
  puts $line
}
EOF
  # The block's SDC addition and the unit's port delays are left out, so that
  # every port starts at zero.
  CD_SYN_SDC= \
    CD_STA_OWN_PORT_DELAYS=1 \
    CD_STA_SETUP=$syn_dir/sta_setup.tcl \
    CD_STA_TOP=$top \
    CD_STA_NETLIST=$results/1_2_yosys.v \
    CD_STA_SDC=$syn_dir/constraint.sdc \
    CD_STA_LIBS="$("${orfs[@]}" --no-print-directory print-WC_LIB_FILES | sed -n "s/^WC_LIB_FILES: //p")" \
    sta -no_init -no_splash -exit "$out/$block.ports.tcl" | tee "$out/$block.ports.log"
  grep -q "^in " "$out/$block.ports.log" || {
    echo "FAIL ports $block: no port timing"
    exit 1
  }
  exit 0
fi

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
# The flow's make rules do not depend on the configuration, so a floorplan
# older than config.mk is made again with the settings in force.
if [ -f "$results/2_1_floorplan.odb" ] && [ "$syn_dir/config.mk" -nt "$results/2_1_floorplan.odb" ]; then
  echo "floorplan of $block is older than config.mk, starting again from it"
  "${orfs[@]}" clean_floorplan >/dev/null 2>&1 || true
fi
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
