# Blocks of a block on an even grid inside the core
#
# The macro placer put MACs of dl_mf_row against the core edge, and the input
# buffers in front of the pins beside them found no rows within reach
# (DPL-0036 on 92 buffers). The grid leaves the same gap between the blocks
# and to the core edge, so every pin has rows in front of it.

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
set count [llength $macros]

set columns [expr {int(ceil(sqrt($count)))}]
set rows [expr {int(ceil(double($count) / $columns))}]
set gap_x [expr {($core_ux - $core_lx - $columns * $macro_w) / ($columns + 1)}]
set gap_y [expr {($core_uy - $core_ly - $rows * $macro_h) / ($rows + 1)}]
if {$gap_x < 4.0 || $gap_y < 4.0} {
  error "macro_grid: $count macros of $macro_w x $macro_h um leave gaps of $gap_x and $gap_y um"
}

# Pitches
# x on 0.432 um (8 sites, 9 M5 tracks), y on 2.16 um (8 rows, whole M4 tracks)
set index 0
foreach entry $macros {
  set column [expr {$index % $columns}]
  set row [expr {$index / $columns}]
  set x [expr {$core_lx + $gap_x + $column * ($macro_w + $gap_x)}]
  set y [expr {$core_ly + $gap_y + $row * ($macro_h + $gap_y)}]
  set x [expr {round($x / 0.432) * 0.432}]
  set y [expr {round($y / 2.16) * 2.16}]
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation R0
  incr index
}
puts "macro_grid: $count macros in $rows rows of $columns, gaps [format %.1f $gap_x] and [format %.1f $gap_y] um"
