# Routed block checks: every net routed, no router DRC, setup and hold met at both corners

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set failures {}

# Routing
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts "routed nets $routed"
puts "unrouted nets $unrouted"
if {$unrouted > 0} {
  lappend failures "$unrouted unrouted nets"
}

# Router DRC
set report [open $::env(REPORTS_DIR)/5_route_drc.rpt r]
set violations [regexp -all -line {^\s*violation type} [read $report]]
close $report
puts "router DRC violations $violations"
if {$violations > 0} {
  lappend failures "$violations DRC violations"
}

# Slack at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner]
    if {[llength $paths] == 0} {
      lappend failures "$corner $check: no constrained paths"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    puts [format "%s %s slack %.1f ps" $corner $check $slack]
    if {$slack < 0} {
      lappend failures "$corner $check slack $slack"
      report_checks -path_delay $delay -scenes $corner -group_path_count 5 \
        -format summary -slack_max 0
    }
  }
}

if {[llength $failures] > 0} {
  puts "FAIL pnr $::env(DESIGN_NICKNAME): [join $failures {, }]"
  exit 1
}
puts "PASS pnr $::env(DESIGN_NICKNAME)"
