# cd_upk_buf on its own: port budgets from the blocks that face it in cd_upk
#
# The readers and the parser drive most inputs of the buffer from their own
# registers, and the readers take the buffer's row select into their rings in
# the same cycle. The default 30 percent of the period is then wrong both ways,
# so each port gets the worst arrival (inputs) or the worst delay to a capture
# flop (outputs) that the facing block has in its own netlist at WC, rounded up
# to 10 ps. buf_init and the parts of buf_rdr_free that start at the consumer's
# ready keep the unit's 625 ps in front of the reader's own logic.

set reference {}
set clock_pins [all_registers -edge_triggered -clock_pins -clock lclk]
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex $clock_pins 0]]
}

# Inputs
foreach {port arrival} {
  buf_rdr_occ   220
  buf_rdr_need  450
  buf_rdr_free  710
  buf_stg_data  110
  buf_stg_fill  450
  buf_pend_zero 180
  buf_wq_valid  310
  buf_wq_class  330
  buf_wq_data   440
} {
  set_input_delay -max $arrival -clock lclk {*}$reference [get_ports "$port*"]
}

# Outputs
foreach {port needed} {
  buf_in_cnt  1170
  buf_in_skip 1170
  buf_in_data 1010
  buf_wq_pop  340
} {
  set_output_delay -max $needed -clock lclk {*}$reference [get_ports "$port*"]
}
