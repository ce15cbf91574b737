# Port budgets between two blocks of one unit, split at one time in the cycle

# Each row names the driving block's output, the receiving block's input and
# the split in ps. The driver gets an output delay of the period less the
# split and the receiver an input delay of the split, so the two add up to
# exactly one period and each block can be timed on its own. The rows are
# read by both blocks, and a port that the block should have and does not is
# a typo or a renamed port, which stops the run rather than leave the unit
# budget in place.
proc split_budgets {period driver receiver rows} {
  set block $::env(CD_SYN_TOP)
  if {$block ne $driver && $block ne $receiver} {
    error "split_budgets: $block is neither $driver nor $receiver"
  }

  # Counted from one of our own registers, as in the unit SDC
  set reference {}
  set clock_pins [all_registers -edge_triggered -clock_pins -clock lclk]
  if {[llength $clock_pins] > 0} {
    set reference [list -reference_pin [lindex $clock_pins 0]]
  }

  foreach {output input split} $rows {
    if {$block eq $driver} {
      set ports [get_ports -quiet $output]
      if {[llength $ports] == 0} {
        error "split_budgets: no output $output in $block"
      }
      set_output_delay -max [expr {$period - $split}] -clock lclk {*}$reference $ports
    } else {
      set ports [get_ports -quiet $input]
      if {[llength $ports] == 0} {
        error "split_budgets: no input $input in $block"
      }
      set_input_delay -max $split -clock lclk {*}$reference $ports
    }
  }
}
