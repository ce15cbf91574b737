# cd_lan_tx on its own: the unit's port budgets on tclk, and the wake loop

# The block has tclk and no lclk port, so the unit SDC gives its ports no
# delay at all. In cd_lan tclk is lclk through the clock gate, so every port
# takes the unit's lclk budget against tclk instead.
set reference {}
set clock_pins [all_registers -edge_triggered -clock_pins -clock tclk]
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex $clock_pins 0]]
}
set max_delay [expr {round($lclk_period * $io_max_share)}]
set_input_delay -max $max_delay -clock tclk {*}$reference [all_inputs -no_clocks]
set_input_delay -min $input_min_delay -clock tclk {*}$reference [all_inputs -no_clocks]
set_output_delay -max $max_delay -clock tclk {*}$reference [all_outputs]
set_output_delay -min $output_min_delay -clock tclk {*}$reference [all_outputs]

# Wake loop through the glue
# tx_wake is the wake register of cd_lan ANDed with our own tx_sync_sent, and
# tx_sync_sent comes back to us that way, so both stay well inside the cycle.
set_input_delay -max 130 -clock tclk {*}$reference [get_ports tx_wake]
set_output_delay -max 960 -clock tclk {*}$reference [get_ports tx_sync_sent]
