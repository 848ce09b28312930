# Pins of dl_tile_iq: off the edges beside its RAM columns,
# with the clock pin at the middle of the bottom edge
set clock_bottom 1
source [file join [file dirname [info script]] macro_pins.tcl]
