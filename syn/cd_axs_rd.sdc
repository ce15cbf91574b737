# cd_axs_rd on its own: port budgets from the glue of cd_axs

# Counted from one of our own registers, as in the unit SDC
set reference {}
set clock_pins [all_registers -edge_triggered -clock_pins -clock lclk]
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex $clock_pins 0]]
}

# From the glue
# axs_err_mode comes straight from the error mode register. axs_rd_open is
# pwr_port_block and trn_link_up, each at the unit's 625 ps, through two gates.
foreach {port arrival} {
  axs_err_mode  130
  axs_rd_open   690
} {
  set_input_delay -max $arrival -clock lclk {*}$reference [get_ports "$port*"]
}

# To the glue
# axs_rd_busy leaves the unit as axs_pwr_idle and axs_rd_slverr as
# axs_reg_slverr, each one gate later, with the unit's 625 ps after that.
foreach {port needed} {
  axs_rd_busy    710
  axs_rd_slverr  680
} {
  set_output_delay -max $needed -clock lclk {*}$reference [get_ports "$port*"]
}
