# cd_rtx_tx on its own: port budgets from cd_rtx_rx and the glue of cd_rtx

# Counted from one of our own registers, as in the unit SDC
set reference {}
set clock_pins [all_registers -edge_triggered -clock_pins -clock lclk]
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex $clock_pins 0]]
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

# From cd_rtx_rx
source [file join [file dirname $::env(CD_SYN_SDC)] cd_rtx_budget.sdc]
