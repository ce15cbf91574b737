# cd_stm_rx on its own: port budgets from the glue of cd_stm

# Counted from one of our own registers, as in the unit SDC
set reference {}
set clock_pins [all_registers -edge_triggered -clock_pins -clock lclk]
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex $clock_pins 0]]
}

# stm_flush comes straight from the flush register of cd_stm
set_input_delay -max 130 -clock lclk {*}$reference [get_ports stm_flush]

# To the glue
# rx_busy leaves the unit as stm_pwr_idle two gates later, with the unit's
# 625 ps after that. rx_clean only reaches the flush register.
foreach {port needed} {
  rx_busy   710
  rx_clean  100
} {
  set_output_delay -max $needed -clock lclk {*}$reference [get_ports "$port*"]
}
