# Delos-MIMO timing constraints, ASAP7 (times in ps, loads in fF)

set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
# Every port meets logic of the same clock on the far side, in the AXI fabric,
# the interrupt controller or, in a unit run, the neighbouring unit. Each side
# gets 30% of the period (900 ps) for its own clock-to-output delay, logic and
# wiring, so the far side and the 40% kept for the wire between the blocks and
# clock skew take the other 2,100 ps of every maximum delay. The minimum delays
# cover hold, and both sides use the same figure: an output must not change
# sooner than 50 ps after the edge, and an input assumes exactly that of its
# driver. rst_n is an ordinary synchronous input and takes the same budget.
#
# In a layout run with propagated clocks the flops of a partition see the
# clock one tree after the ideal edge, and so does the neighbour that drives
# or receives each port. After CTS the ports are therefore timed against the
# partition's own tree (syn/pnr/port_clock.tcl): every input counts from the
# arrival at the earliest sink and every output from the latest, per corner,
# and the maximum delays grow by the largest spread of the tree in one corner
# (skew), so that setup at an input counts from the latest sink and setup at
# an output from the earliest. The minimum delays give up a tolerance for a
# sink that is earlier or later than the reference at another corner, or
# inside a hardened block, one for the inputs and one for the outputs.
# make synth keeps ideal clocks and the plain budgets.
proc dl_port_delays { {input_reference ""} {output_reference ""} {skew 0} {tolerance 0} {output_tolerance ""} } {
  if { $output_tolerance eq "" } {
    set output_tolerance $tolerance
  }
  # Far side and wire of a maximum delay, and the hold figure of both sides
  set far_side 2100
  set hold 50
  set inputs [all_inputs -no_clocks]
  set input_pin {}
  set output_pin {}
  if { $input_reference ne "" } {
    set input_pin [list -reference_pin [sta::find_pin $input_reference]]
    set output_pin [list -reference_pin [sta::find_pin $output_reference]]
  }
  set_input_delay -clock clk -max [expr {$far_side + $skew}] {*}$input_pin $inputs
  set_input_delay -clock clk -min [expr {$hold - $tolerance}] {*}$input_pin $inputs
  set_output_delay -clock clk -max [expr {$far_side + $skew}] {*}$output_pin [all_outputs]
  set_output_delay -clock clk -min [expr {-$hold - $output_tolerance}] {*}$output_pin [all_outputs]
}

set data_inputs [all_inputs -no_clocks]
dl_port_delays

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
