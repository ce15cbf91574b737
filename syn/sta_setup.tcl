# Netlist, libraries, constraints and reset cuts of every timing run on a
# synthesized netlist. CD_ASM_NETLISTS adds the block netlists of an assembled unit.

# Same library warning as the platform suppresses in the flow
suppress_msg 1212
foreach lib $::env(CD_STA_LIBS) {
  read_liberty $lib
}
if {[info exists ::env(CD_ASM_NETLISTS)]} {
  foreach netlist $::env(CD_ASM_NETLISTS) {
    read_verilog $netlist
  }
}
read_verilog $::env(CD_STA_NETLIST)
link_design $::env(CD_STA_TOP)

# Port delays of the caller's own
# OpenSTA 3.1.0 deletes a port's delays on other clocks when a delay is set
# without -add_delay, but keeps them in its index by reference pin, and the
# next path search crashes on them. A caller that sets its own port delays
# (the ports step) therefore reads the SDC without any.
if {[info exists ::env(CD_STA_OWN_PORT_DELAYS)]} {
  rename set_input_delay sdc_set_input_delay
  rename set_output_delay sdc_set_output_delay
  proc set_input_delay {args} {}
  proc set_output_delay {args} {}
  read_sdc $::env(CD_STA_SDC)
  rename set_input_delay {}
  rename set_output_delay {}
  rename sdc_set_input_delay set_input_delay
  rename sdc_set_output_delay set_output_delay
} else {
  read_sdc $::env(CD_STA_SDC)
}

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
