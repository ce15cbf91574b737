# Cordierite-D2D constraints for cd_top and each unit on its own (ASAP7, ps)

set lclk_period 2083
set aclk_period 10000

# Logic outside the block takes 30 percent of each period. The earliest input
# change is a neighbour's clock-to-output time, and outputs must hold for a
# receiving flop's hold time.
set io_max_share 0.3
set input_min_delay 50
set output_min_delay -20

# Clocks
# The transmit clock of cd_lan is lclk behind a clock gate, so at unit level
# it gets its own clock of the same period, synchronous to lclk.
set link_clocks {}
foreach port {lclk tclk} {
  if {[llength [get_ports -quiet $port]] > 0} {
    create_clock -name $port -period $lclk_period [get_ports $port]
    lappend link_clocks $port
  }
}
set aux_clocks {}
if {[llength [get_ports -quiet aclk]] > 0} {
  create_clock -name aclk -period $aclk_period [get_ports aclk]
  lappend aux_clocks aclk
}

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Clock crossings
# The two domains are unrelated and meet only in cd_sync, cd_async_fifo and
# the handshakes built on them. We bound every path between them to one lclk
# period of data delay in both directions and drop their hold checks. A Gray
# pointer of cd_async_fifo written on lclk changes every lclk cycle, so its
# bits must reach the other side within one lclk period of each other, and
# the toggle-qualified buses of cd_reg_xfer must settle before the toggle that
# follows them is seen.
#
# Every port also gets delays against both clocks (below). A path from a port
# into the other domain is a crossing outside the block, checked where both
# ends are registers, so it is cut here and each port is timed only against
# the clock of the logic it meets.
foreach link $link_clocks {
  foreach aux $aux_clocks {
    foreach {from to} [list $link $aux $aux $link] {
      set_max_delay -ignore_clock_latency $lclk_period \
        -from [get_clocks $from] -to [get_clocks $to]
      set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
      if {[llength $data_inputs] > 0} {
        set_false_path -from [get_clocks $from] -through $data_inputs -to [get_clocks $to]
      }
      if {[llength $data_outputs] > 0} {
        set_false_path -from [get_clocks $from] -through $data_outputs -to [get_clocks $to]
      }
    }
  }
}

# Port delays
set io_clocks {}
if {[llength [get_ports -quiet lclk]] > 0} {
  lappend io_clocks [list lclk $lclk_period]
}
if {[llength $aux_clocks] > 0} {
  lappend io_clocks [list aclk $aclk_period]
}

# The flops on the other side of a port hang on the same clock tree as ours,
# so port delays count from the clock at one of our own registers. Without
# this a propagated clock adds the whole insertion delay (about 370 ps in a
# unit of 30,000 cells) to every hold check from an input.
set add_delay {}
foreach entry $io_clocks {
  lassign $entry clock period
  set max_delay [expr {round($period * $io_max_share)}]
  set reference {}
  set clock_pins [all_registers -edge_triggered -clock_pins -clock $clock]
  if {[llength $clock_pins] > 0} {
    set reference [list -reference_pin [lindex $clock_pins 0]]
  }
  set_input_delay -max $max_delay -clock $clock {*}$reference {*}$add_delay $data_inputs
  set_input_delay -min $input_min_delay -clock $clock {*}$reference {*}$add_delay $data_inputs
  set_output_delay -max $max_delay -clock $clock {*}$reference {*}$add_delay $data_outputs
  set_output_delay -min $output_min_delay -clock $clock {*}$reference {*}$add_delay $data_outputs
  set add_delay -add_delay
}

# Port drive and load
# Resets arrive from a buffered reset tree, so their ports get no driving cell.
set driven_inputs {}
foreach port $data_inputs {
  if {![string match *rst_n [get_name $port]]} {
    lappend driven_inputs $port
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $driven_inputs
set_load 4.0 $data_outputs

# Sub-block additions
# syn/blocks.txt can name a file of its own for a sub-block, to set the budget
# of ports that cd_upk drives from registers.
if {[info exists ::env(CD_SYN_SDC)] && $::env(CD_SYN_SDC) ne ""} {
  source $::env(CD_SYN_SDC)
}
