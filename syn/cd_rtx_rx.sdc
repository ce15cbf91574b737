# cd_rtx_rx on its own: port budgets toward cd_rtx_tx and the glue of cd_rtx

# Counted from one of our own registers, as in the unit SDC
set reference {}
set clock_pins [all_registers -edge_triggered -clock_pins -clock lclk]
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex $clock_pins 0]]
}

# To the glue
# The event strobes reach rtx_reg_evt and the rtx_reg_fec outputs through a
# buffer at most, and rx_retrain only meets the OR in front of the retrain
# register.
foreach {port needed} {
  rx_evt_accept         670
  rx_evt_crc_err        670
  rx_evt_fec_end        670
  rx_evt_fec_uncorr     670
  rx_evt_fec_corrected  670
  rx_retrain            70
} {
  set_output_delay -max $needed -clock lclk {*}$reference [get_ports "$port*"]
}

# To cd_rtx_tx
source [file join [file dirname $::env(CD_SYN_SDC)] cd_rtx_budget.sdc]
