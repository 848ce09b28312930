# Pin sides of a block whose RAM macros stand in columns (before place_pins)
#
# The columns of macro_columns.tcl start at the left core edge. A pin on the
# left edge, or on the top or bottom edge above the columns, then has no rows
# for the hold buffers in front of it, and in dl_tile_iq those buffers could
# not be legalized (DPL-0036). Pins therefore stay off those parts of the edges.
#
# The clock pin goes to the middle of the bottom edge. Placed freely, it sat
# far from the sinks in dl_tile_turns, and the wire from the pin took about
# 320 ps of a clock insertion of 730 to 987 ps, which hold repair at the ports
# could not make up.

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set die [$block getDieArea]
set die_lx [expr {double([$die xMin]) / $dbu}]
set die_ux [expr {double([$die xMax]) / $dbu}]

set macro_ux $die_lx
foreach inst [find_macros] {
  set box [$inst getBBox]
  set macro_ux [expr {max($macro_ux, double([$box xMax]) / $dbu)}]
}
# The halo of MACRO_PLACE_HALO, which the flow no longer passes to this stage
set halo 2.0
set macro_ux [expr {min($macro_ux + 2.0 * $halo, $die_ux)}]

# Clock window
set middle [expr {($die_lx + $die_ux) / 2.0}]
set clock_lx [format %.3f [expr {$middle - 2.0}]]
set clock_ux [format %.3f [expr {$middle + 2.0}]]
set_io_pin_constraint -pin_names {clk} -region bottom:$clock_lx-$clock_ux

# Edges beside the columns
set exclude [list -exclude left:*]
set lx [format %.3f $die_lx]
set ux [format %.3f $macro_ux]
if {$macro_ux > $middle - 2.0} {
  lappend exclude -exclude top:$lx-$ux
  lappend exclude -exclude bottom:$lx-[format %.3f [expr {$middle - 3.0}]]
  if {$macro_ux > $middle + 3.0} {
    lappend exclude -exclude bottom:[format %.3f [expr {$middle + 3.0}]]-$ux
  }
} else {
  lappend exclude -exclude top:$lx-$ux -exclude bottom:$lx-$ux
}

set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] $exclude]
puts "macro_pins: pins kept off the edges left of x = $ux, clock at x = $clock_lx to $clock_ux"
