# Pins of dl_tile_iq and dl_tile_turns: off the edges beside their RAM columns,
# with the clock pin at the middle of the bottom edge
set clock_bottom 1
source [file join [file dirname [info script]] macro_pins.tcl]
