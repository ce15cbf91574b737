# Port budgets between the two halves of cd_rtx

# The receiver drives these from its own registers, except rx_flit_start,
# which is combinational from trn_fec_on through the framing. Each split sits
# halfway into the time that the assembled unit leaves spare on the path (WC,
# ideal clocks), so both halves keep about the same slack. rx_cum_ack also
# runs through the transmitter to tx_idle and tx_busy, which leave the unit
# with 625 ps, and that counts in its split. The receiver's rtx_crd_starved is
# an output of the unit as well, and the split leaves it an output delay above
# the unit's 625 ps.
source [file join [file dirname $::env(CD_SYN_SDC)] split_budget.tcl]

# Receiver output, transmitter input, split (ps)
split_budgets $lclk_period cd_rtx_rx cd_rtx_tx {
  rx_cum_ack       rx_cum_ack       620
  rx_hdr_valid     rx_hdr_valid     770
  rx_hdr_ack       rx_hdr_ack       570
  rx_hdr_nak       rx_hdr_nak       930
  rtx_crd_starved  rx_hdr_starved   1040
  rx_dup           rx_dup           1060
  rx_nak_req       rx_nak_req       1060
  rx_burst_end     rx_burst_end     1040
  rx_flit_start    rx_flit_start    1540
}
