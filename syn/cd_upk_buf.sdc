# cd_upk_buf on its own: port budgets from the blocks that face it in cd_upk

# The parser and the readers drive most inputs from their own registers, and
# the readers take the row select into their rings in the same cycle, so the
# unit's 30 percent is wrong both ways. Each port gets the worst arrival or
# capture delay of the facing block's own netlist at WC, rounded up to 10 ps.
# buf_init comes from cd_trn and keeps the unit budget.

# Counted from one of our own registers, as in the unit SDC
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
