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
