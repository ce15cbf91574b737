# Setup timing of a synthesized netlist at the slow corner

# Same library warning as the platform suppresses in the flow
suppress_msg 1212
foreach lib $::env(CD_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(CD_STA_NETLIST)
link_design $::env(CD_STA_TOP)
read_sdc $::env(CD_STA_SDC)

# Reset nets are unbuffered before placement, so we time data pins only and
# leave recovery, removal and every path from a reset port or a cd_rst_sync
# output to the placed design. The synchronizer outputs are cut out of the
# timing graph altogether, so that the slew of their nets does not spill into
# data paths through gates that also see a reset.
set sta_recovery_removal_checks_enabled 0
set reset_ports [get_ports -quiet *rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
set reset_flops [get_cells -quiet -hierarchical *rst_out_n*]
if {[llength $reset_flops] > 0} {
  set_disable_timing $reset_flops
}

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
