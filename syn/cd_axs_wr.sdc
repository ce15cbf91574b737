# cd_axs_wr on its own: port budgets from the glue of cd_axs

# Counted from one of our own registers, as in the unit SDC
set reference {}
set clock_pins [all_registers -edge_triggered -clock_pins -clock lclk]
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex $clock_pins 0]]
}

# From the glue
# axs_err_mode comes straight from the error mode register. The block's
# pwr_port_block is the unit's port of that name ORed with the reset, and
# axs_recover is trn_link_up ANDed with the error mode.
foreach {port arrival} {
  axs_err_mode    130
  axs_recover     670
  pwr_port_block  670
} {
  set_input_delay -max $arrival -clock lclk {*}$reference [get_ports "$port*"]
}

# To the glue
# The busy and settled flags leave the unit as axs_pwr_idle and the error as
# axs_reg_slverr, one gate later, with the unit's 625 ps after that.
foreach {port needed} {
  axs_wr_busy     710
  axs_wr_settled  690
  axs_wr_slverr   680
} {
  set_output_delay -max $needed -clock lclk {*}$reference [get_ports "$port*"]
}
