# Routed block checks: every net routed, no router DRC, no negative slack at either corner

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
# OpenSTA lists the asynchronous group (recovery and removal) ahead of the
# clock groups, so the first path of an unsorted search is usually a reset
# check. We take the worst path of every group, sorted by slack, and keep the
# first of each kind. Every check other than recovery and removal is a data
# check (register, output port, the clock crossing bound).
foreach corner $::env(CORNERS) {
  foreach {data async delay} {setup recovery max hold removal min} {
    set worst [dict create]
    foreach path [find_timing_paths -path_delay $delay -scenes $corner \
        -sort_by_slack -group_path_count 1 -endpoint_path_count 1] {
      set check [$path check_role]
      if {$check ne $async} {
        set check $data
      }
      if {![dict exists $worst $check]} {
        dict set worst $check [list [get_property $path slack] \
          [get_full_name [get_property $path endpoint]]]
      }
    }
    if {![dict exists $worst $data]} {
      lappend failures "$corner $data: no constrained paths"
    }
    set negative 0
    foreach check [list $data $async] {
      if {![dict exists $worst $check]} {
        puts "$corner $check no checks"
        continue
      }
      lassign [dict get $worst $check] slack endpoint
      puts [format "%s %s slack %.1f ps at %s" $corner $check $slack $endpoint]
      if {$slack < 0} {
        lappend failures [format "%s %s slack %.1f ps" $corner $check $slack]
        set negative 1
      }
    }
    if {$negative} {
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
