# RAM macros of a block placed in columns from the left edge of the core
#
# The macro placer did not finish on dl_tile's 228 register files in 40
# minutes, so the blocks that hold them place them here instead. The columns
# come in pairs whose pins face a shared channel for the bank logic, and every
# macro keeps the R0 or MY orientation, because a flip in y would move its M4
# pins off the track grid.

source [file join [file dirname [info script]] core_box.tcl]

set macros {}
set macro_w 0.0
set macro_h 0.0
foreach inst [find_macros] {
  set master [$inst getMaster]
  lappend macros [list [$inst getName] $inst]
  set macro_w [expr {max($macro_w, double([$master getWidth]) / $dbu)}]
  set macro_h [expr {max($macro_h, double([$master getHeight]) / $dbu)}]
}
set macros [lsort -dictionary -index 0 $macros]

# Pitches
# Rows go on a 2.16 um grid, which is a whole number of standard cell rows
# and of M4 tracks.
set grid 2.16
set halo [expr {2.0 * $::env(MACRO_ROWS_HALO_X)}]
set channel 10.8

# Channel width (DL_MACRO_CHANNEL)
# A block can widen the channel between the columns of a pair, which carries
# the read data of every macro in both columns.
if { [info exists ::env(DL_MACRO_CHANNEL)] && $::env(DL_MACRO_CHANNEL) ne "" } {
  set channel $::env(DL_MACRO_CHANNEL)
}
set row_pitch [expr {ceil(($macro_h + $halo) / $grid) * $grid}]
set rows [expr {int(($core_uy - $core_ly - $halo) / $row_pitch)}]

# Fewer rows, spread over the core height (DL_MACRO_ROWS)
# The macros block M1 to M4, so every horizontal wire that crosses a column
# has to pass between two of its macros. A block can ask for fewer rows than
# fit, which widens those gaps.
set spread [expr {[info exists ::env(DL_MACRO_ROWS)] && $::env(DL_MACRO_ROWS) ne ""}]
if { $spread } {
  set rows $::env(DL_MACRO_ROWS)
  set row_pitch [expr {floor(($core_uy - $core_ly) / $rows / $grid) * $grid}]
}
set pair_pitch [expr {2.0 * $macro_w + $channel + $halo}]
set pairs [expr {int(ceil(double([llength $macros]) / (2 * $rows)))}]

if {$rows < 1 || $core_lx + $halo + $pairs * $pair_pitch > $core_ux} {
  error "macro_columns: [llength $macros] macros do not fit in $pairs column pairs of $rows"
}

set index 0
foreach entry $macros {
  set column [expr {$index / $rows}]
  set row [expr {$index % $rows}]
  set pair [expr {$column / 2}]
  set x [expr {$core_lx + $halo + $pair * $pair_pitch}]
  if {$column % 2 == 0} {
    set orient MY
  } else {
    set orient R0
    set x [expr {$x + $macro_w + $channel}]
  }
  if { $spread } {
    set y [expr {$core_ly + $row * $row_pitch + ($row_pitch - $macro_h) / 2.0}]
  } else {
    set y [expr {$core_ly + $halo / 2.0 + $row * $row_pitch}]
  }
  set y [expr {ceil($y / $grid) * $grid}]
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation $orient
  incr index
}
puts "macro_columns: [llength $macros] macros in $pairs column pairs of $rows rows"
