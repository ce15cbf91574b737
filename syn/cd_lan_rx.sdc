# cd_lan_rx on its own: port budgets from the glue of cd_lan

# sync_ok also leaves the unit as lan_rtx_data_mode, through a buffer that
# the glue puts between the two output ports.
set reference {}
set clock_pins [all_registers -edge_triggered -clock_pins -clock lclk]
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex $clock_pins 0]]
}
set_output_delay -max 690 -clock lclk {*}$reference [get_ports sync_ok]

# From cd_lan_rx_map
source [file join [file dirname $::env(CD_SYN_SDC)] cd_lan_rx_budget.sdc]
