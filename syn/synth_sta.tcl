# Setup timing of a synthesized netlist at the slow corner

source [file join [file dirname [info script]] sta_setup.tcl]

# One path group: worst slack, failing endpoints, five worst, worst in full
proc report_group {group title} {
  set paths [find_timing_paths -path_delay max -path_group [list $group]]
  if {[llength $paths] == 0} {
    puts "\n$title: no constrained paths"
    return
  }
  set worst [get_property [lindex $paths 0] slack]
  set failing [find_timing_paths -path_delay max -path_group [list $group] \
    -group_path_count 1000000 -slack_max 0]
  puts [format "\n%s: worst setup slack %.1f ps, %d failing endpoints" \
    $title $worst [llength $failing]]
  puts "failing paths (startpoint, endpoint, slack in ps)"
  report_checks -path_delay max -path_group [list $group] -group_path_count 5 \
    -slack_max 0 -format summary -digits 1
  report_checks -path_delay max -path_group [list $group] -fields {fanout} \
    -digits 1
}

puts [format "worst setup slack %.1f ps" [worst_slack -max]]
foreach clock [all_clocks] {
  report_group [get_name $clock] "clock [get_name $clock]"
}
report_group "gated clock" "clock gating checks"

# The lclk-aclk bound of constraint.sdc puts the crossings in a group of their own
if {[llength [get_clocks -quiet aclk]] > 0 && [llength [all_clocks]] > 1} {
  report_group "path delay" "clock crossings"
}
