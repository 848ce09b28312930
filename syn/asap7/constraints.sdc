# Delos-MIMO timing constraints, ASAP7 (times in ps, loads in fF)

set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
# Every port meets logic of the same clock on the far side, in the AXI fabric,
# the interrupt controller or, in a unit run, the neighbouring unit. Each side
# gets 30% of the period (900 ps) for its own clock-to-output delay, logic and
# wiring, which leaves 40% for the wire between the blocks and clock skew. The
# minimum delays cover hold: an input changes no sooner than 50 ps after the
# edge (a flop's fastest clock-to-output), and an output must stay stable
# 20 ps after the edge for the receiving flop's hold time. rst_n is an ordinary
# synchronous input and takes the same budget.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 900 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 900 [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
