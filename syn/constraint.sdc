# One clock at 425 MHz (ASAP7 units are picoseconds)
current_design $::env(DESIGN_NAME)

set clk_period 2353
create_clock -name core_clock -period $clk_period [get_ports clk_i]

# The 50 ps stand for cycle jitter and for the skew of a tree that is not
# built before clock tree synthesis. A hold check compares two paths from the
# same edge, so jitter does not enter it, and after clock tree synthesis the
# skew is in the propagated clock. Hold therefore gets no uncertainty, and the
# flow's hold margin is the only allowance.
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 0 [get_clocks core_clock]

# Port budget
# Every port is registered on both sides, so a third of the period is
# budgeted outside the block.
set io_max [expr {$clk_period * 0.33}]
set io_min 20
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $inputs [get_ports rst_ni]]

# Synthesis timing gives inputs a path delay limit instead of an input delay,
# because OpenSTA hashes all input delays into one bucket and a unit with
# 50,000 input bits did not finish repair_design in 15 minutes. The limit
# leaves out the clock uncertainty, which the path delay check subtracts on
# its own. Layout blocks are small enough for input delays, which also give
# the hold check its minimum (ALN_INPUT_DELAYS=1, set by make pnr).
set port_clock [list -clock core_clock]
if {[info exists ::env(ALN_INPUT_DELAYS)] && $::env(ALN_INPUT_DELAYS)} {
  # Ports are timed from the clock pin of one flop of the block, so that after
  # clock tree synthesis the outside registers see the same insertion delay as
  # the inside ones, as on a balanced tree of the whole chip. Timed from the
  # ideal edge, every input needed the whole insertion delay in hold buffers.
  set clock_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    lappend clock_pins [get_full_name $pin]
  }
  lappend port_clock -reference_pin [lindex [lsort $clock_pins] 0]
  set_input_delay -max $io_max {*}$port_clock $inputs
  set_input_delay -min $io_min {*}$port_clock $inputs
} else {
  set_max_delay [expr {$clk_period - $io_max}] -from $data_inputs

  # rst_ni is released synchronously to clk_i, so its release is checked for
  # recovery and removal at every flop. Before placement the reset net has no
  # buffer tree yet, so synthesis timing leaves it to layout, where it gets
  # the input delays of the other ports.
  set_false_path -from [get_ports rst_ni]
}
set_output_delay -max $io_max {*}$port_clock [all_outputs]
set_output_delay -min $io_min {*}$port_clock [all_outputs]
