# Port budgets between the sub-blocks of cd_upk

# A path from one block of cd_upk into another is split at one time in the
# cycle. The driving block must have its output at the port by then and the
# receiving block starts its input there, so the two budgets add up to exactly
# one period and each block can be timed on its own. Ports that face logic
# outside cd_upk keep the unit budgets of constraint.sdc.
#
# Each split sits a little above the driver's worst arrival in its own netlist
# (WC, ideal clocks) and leaves the rest of the cycle to the receiver. The
# parser's outputs to the buffer are set from its routed layout instead, at
# least 20 ps above the arrivals there, because the layout adds an output port
# buffer, clock skew and the read pointer's fanout tree to each of them.
# prs_wq_class gets less. The buffer takes it on to buf_in_cnt and keeps only
# 7 ps, so the parser is left with 2.6 ps there.
#
# Two other splits are tight on purpose. buf_rdr_free carries the consumer's
# ready, which already spends the unit's 625 ps before the reader adds its
# gate, and buf_in_cnt has to share the cycle between the buffer's write queue
# take and the reader's header decode of the new front slot. The B slots run from parser registers
# into the size check of the B queue, which has time to spare, so their split
# sits halfway into the spare time and both sides keep about 480 ps.

# Counted from one of our own registers, as in the unit SDC
set reference {}
set clock_pins [all_registers -edge_triggered -clock_pins -clock lclk]
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex $clock_pins 0]]
}

# Driving port, receiving port, split (ps)
set upk_budgets {
  prs_stg_data  buf_stg_data   200
  prs_stg_fill  buf_stg_fill   210
  prs_pend_zero buf_pend_zero  240
  prs_wq_valid  buf_wq_valid   380
  prs_wq_class  buf_wq_class   370
  prs_wq_data   buf_wq_data    570
  buf_wq_pop    prs_wq_pop     1700
  rdr_occ       buf_rdr_occ    250
  rdr_need      buf_rdr_need   480
  rdr_free      buf_rdr_free   730
  buf_in_cnt    rdr_in_cnt     880
  buf_in_skip   rdr_in_skip    850
  buf_in_data   rdr_in_data    900
  prs_b_valid   bq_in_valid    610
  prs_b_data    bq_in_data     610
}

# A row names ports of two blocks, so half of it finds nothing in any one
# block. A name with this block's prefix that finds nothing is a typo or a
# renamed port, and it stops the run rather than leave the unit budget there.
proc upk_budget_ports {name} {
  set ports [get_ports -quiet "${name}*"]
  set prefix [lindex [split $name _] 0]
  if {[llength $ports] == 0 && [llength [get_ports -quiet "${prefix}_*"]] > 0} {
    error "cd_upk_budget.sdc: no port $name in this block"
  }
  return $ports
}

foreach {driver receiver split} $upk_budgets {
  set outputs [upk_budget_ports $driver]
  if {[llength $outputs] > 0} {
    set_output_delay -max [expr {$lclk_period - $split}] -clock lclk {*}$reference $outputs
  }
  set inputs [upk_budget_ports $receiver]
  if {[llength $inputs] > 0} {
    set_input_delay -max $split -clock lclk {*}$reference $inputs
  }
}
