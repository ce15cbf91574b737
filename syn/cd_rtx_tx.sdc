# cd_rtx_tx on its own: port budgets from cd_rtx_rx and the glue of cd_rtx

# Counted from one of our own registers, as in the unit SDC
set reference {}
set clock_pins [all_registers -edge_triggered -clock_pins -clock lclk]
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex $clock_pins 0]]
}

# From cd_rtx_rx
# The receiver drives its header fields and strobes from its own registers, so
# they arrive long before the unit's 625 ps. rx_flit_start is the exception.
# It is combinational from trn_fec_on, which arrives at 625 ps at the unit
# port, through the framing of the receiver.
foreach {port arrival} {
  rx_cum_ack      130
  rx_hdr_valid    180
  rx_hdr_ack      150
  rx_hdr_nak      130
  rx_hdr_starved  150
  rx_dup          100
  rx_nak_req      100
  rx_burst_end    100
  rx_flit_start   1100
} {
  set_input_delay -max $arrival -clock lclk {*}$reference [get_ports "$port*"]
}

# To the glue
# The event strobes reach rtx_reg_evt through a buffer, and tx_retrain only
# meets the OR in front of the retrain register.
foreach {port needed} {
  tx_evt_sent      670
  tx_evt_nak_sent  670
  tx_evt_replay    670
  tx_evt_timeout   670
  tx_retrain       70
} {
  set_output_delay -max $needed -clock lclk {*}$reference [get_ports "$port*"]
}
