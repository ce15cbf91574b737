# Timing of a unit assembled from its routed blocks, at every corner

source [file join [file dirname [info script]] slack_check.tcl]

set unit $::env(CD_ROUTED_UNIT)
set corners $::env(CORNERS)

# Libraries, netlists and constraints
suppress_msg 1212
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(CD_STA_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}
foreach netlist $::env(CD_ASM_NETLISTS) {
  read_verilog $netlist
}
read_verilog $::env(CD_STA_NETLIST)
link_design $::env(CD_STA_TOP)
read_sdc $::env(CD_STA_SDC)
set_propagated_clock [all_clocks]

# Blocks and their parasitics
# Each block keeps the clock tree of its own layout, and the unit's clock port
# reaches every block pin and glue register at the same time, as the clock
# port of each block did in its own layout. The top-level nets and the glue
# have no parasitics.
set failures {}
set boundary {}
set blocks {}
set spefs $::env(CD_ROUTED_SPEFS)
foreach module $::env(CD_ASM_BLOCKS) {
  set found 0
  foreach cell [get_cells *] {
    if {[get_property $cell ref_name] ne $module} {
      continue
    }
    set inst [get_name $cell]
    if {[llength $spefs] > 0} {
      read_spef -path $inst [lindex $spefs [lsearch -exact $::env(CD_ASM_BLOCKS) $module]]
    }
    set pins [get_pins $inst/*]
    puts [format "block %s %s, %d pins" $module $inst [llength $pins]]
    lappend boundary {*}$pins
    lappend blocks $inst
    incr found
  }
  if {$found == 0} {
    lappend failures "no instance of $module"
  }
}
if {[llength $spefs] == 0} {
  puts "no parasitics"
}

# Clock latency of each block
# Earliest and latest arrival of the rising edge at the clock pins of the
# block's registers and macros, over every corner. Pins are matched on the
# instance name as a prefix, because an instance in a generate loop has
# brackets in its name.
set clock_pins [all_registers -clock_pins]
foreach inst $blocks {
  set latest {}
  set earliest {}
  foreach pin $clock_pins {
    if {[string first $inst/ [get_full_name $pin]] != 0} {
      continue
    }
    set late [get_property $pin arrival_max_rise]
    set early [get_property $pin arrival_min_rise]
    if {$late ne "" && ($latest eq {} || $late > $latest)} {
      set latest $late
    }
    if {$early ne "" && ($earliest eq {} || $early < $earliest)} {
      set earliest $early
    }
  }
  if {$latest ne {}} {
    puts [format "clock latency %s %.1f to %.1f ps" $inst $earliest $latest]
  }
}

# Data checks across block boundaries
# Paths from register to register through a pin of a block: between the
# blocks, and between a block and the glue. A path from or to a port of the
# unit is timed in the layout of its block, against the unit's port delays.
set across [list -from [all_registers -clock_pins] -through $boundary \
  -to [concat [all_registers -data_pins] [all_registers -async_pins]]]
lappend failures {*}[check_slack $corners {*}$across]

# Worst data path across a boundary
# Printed in full for setup at the first corner, as start and end elsewhere.
foreach corner $corners {
  foreach {check delay} {setup max hold min} {
    foreach path [find_timing_paths -path_delay $delay -scenes $corner {*}$across \
        -sort_by_slack -group_path_count 1 -endpoint_path_count 1] {
      if {[$path check_role] in {recovery removal}} {
        continue
      }
      set start [get_full_name [get_property $path startpoint]]
      set end [get_full_name [get_property $path endpoint]]
      puts [format "%s %s worst path %.1f ps from %s to %s" $corner $check \
        [get_property $path slack] $start $end]
      if {$corner eq [lindex $corners 0] && $check eq "setup"} {
        report_checks -path_delay max -scenes $corner -from [get_pins $start] \
          -to [get_pins $end] -format full
      }
      break
    }
  }
}

if {[llength $failures] > 0} {
  puts "FAIL routed $unit: [join $failures {, }]"
  exit 1
}
puts "PASS routed $unit"
