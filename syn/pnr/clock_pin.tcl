# Clock pin at the middle of the bottom edge, other pins free (before place_pins)
#
# Placed freely, the clock pin of dl_tile_turns sat far from its sinks, and the
# wire from it took about 320 ps of a clock insertion of 730 to 987 ps, which
# hold repair at the ports could not make up. With its other pins also kept
# off the edges beside its RAM columns (macro_pins.tcl), global placement
# diverged (GPL-0305), so only the clock pin is placed here.

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set die [$block getDieArea]
set middle [expr {double([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
set_io_pin_constraint -pin_names {clk} \
  -region bottom:[format %.3f [expr {$middle - 2.0}]]-[format %.3f [expr {$middle + 2.0}]]
