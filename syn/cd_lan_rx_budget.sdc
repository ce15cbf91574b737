# Port budgets between the two receive blocks of cd_lan

# The map block drives the mapped words and lane flags from its own registers.
# Each split sits halfway into the time that the assembled unit leaves spare
# on the path (WC, ideal clocks), so both blocks keep about the same slack.
source [file join [file dirname $::env(CD_SYN_SDC)] split_budget.tcl]

# Map output, receive input, split (ps)
split_budgets $lclk_period cd_lan_rx_map cd_lan_rx {
  rx_word_r2   rx_word_r2   740
  rx_eidle_r2  rx_eidle_r2  1020
  rx_active    rx_active    740
  rx_phys_err  rx_phys_err  1010
}
