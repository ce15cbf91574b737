# Routed block checks: every net routed, no router DRC, no negative slack at either corner

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] slack_check.tcl]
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
lappend failures {*}[check_slack $::env(CORNERS)]

if {[llength $failures] > 0} {
  puts "FAIL pnr $::env(DESIGN_NICKNAME): [join $failures {, }]"
  exit 1
}
puts "PASS pnr $::env(DESIGN_NICKNAME)"
