# cd_rtx_rx on its own: port budgets from cd_rtx_tx and the glue of cd_rtx

# Counted from one of our own registers, as in the unit SDC
set reference {}
set clock_pins [all_registers -edge_triggered -clock_pins -clock lclk]
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex $clock_pins 0]]
}

# To cd_rtx_tx
# Most of these land in an owed flag of the transmitter after a gate or two.
# rx_cum_ack also runs through the transmitter to tx_idle and tx_busy, which
# leave the unit with 625 ps, and rx_hdr_ack and rx_hdr_valid go through the
# LM acknowledge compare, so those three need much more.
foreach {port needed} {
  rx_cum_ack      970
  rx_hdr_valid    720
  rx_hdr_ack      1090
  rx_hdr_nak      360
  rx_dup          70
  rx_nak_req      70
  rx_burst_end    100
  rx_flit_start   110
} {
  set_output_delay -max $needed -clock lclk {*}$reference [get_ports "$port*"]
}

# To the glue
# The event strobes reach rtx_reg_evt through a buffer, and rx_retrain only
# meets the OR in front of the retrain register.
foreach {port needed} {
  rx_evt_accept   670
  rx_evt_crc_err  670
  rx_retrain      70
} {
  set_output_delay -max $needed -clock lclk {*}$reference [get_ports "$port*"]
}
