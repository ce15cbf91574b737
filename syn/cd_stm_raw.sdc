# cd_stm_raw on its own: port budgets from the glue of cd_stm

# Counted from one of our own registers, as in the unit SDC
set reference {}
set clock_pins [all_registers -edge_triggered -clock_pins -clock lclk]
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex $clock_pins 0]]
}

# From the glue
# stm_flush comes straight from the flush register, and stm_block is the
# unit's pwr_port_block through one OR gate. Under the unit's 625 ps the
# flush alone left 29 ps on the write address of the slot RAMs.
foreach {port arrival} {
  stm_flush  130
  stm_block  660
} {
  set_input_delay -max $arrival -clock lclk {*}$reference [get_ports "$port*"]
}

# To the glue
# raw_busy leaves the unit as stm_pwr_idle two gates later, with the unit's
# 625 ps after that. raw_clean only reaches the flush register.
foreach {port needed} {
  raw_busy   720
  raw_clean  100
} {
  set_output_delay -max $needed -clock lclk {*}$reference [get_ports "$port*"]
}
