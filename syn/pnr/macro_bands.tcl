# Macros of a unit in horizontal bands, one band per macro master
#
# The macro placer found no balanced partition for the four dl_soft_coord
# blocks and the register files of the dl_soft parent (MPL-0045). Each master
# here gets its own band of rows, the tallest first, with the same gap between
# bands, between macros and to the core edge, so every pin has rows in front
# of it.

source [file join [file dirname [info script]] core_box.tcl]
set core_w [expr {$core_ux - $core_lx}]
set core_h [expr {$core_uy - $core_ly}]

# Groups by master
set groups [dict create]
foreach inst [find_macros] {
  set master [$inst getMaster]
  dict lappend groups [$master getName] [list [$inst getName] \
    [expr {double([$master getWidth]) / $dbu}] [expr {double([$master getHeight]) / $dbu}]]
}

# Rows of each band, as square as the core allows
set bands {}
set total_h 0.0
set row_count 0
foreach master [dict keys $groups] {
  set macros [lsort -dictionary -index 0 [dict get $groups $master]]
  lassign [lindex $macros 0] name width height
  set count [llength $macros]
  set columns [expr {min($count, int(floor(($core_w - 4.0) / ($width + 4.0))))}]
  set columns [expr {max(1, min($columns, int(ceil(sqrt($count * $height / $width)))))}]
  set rows [expr {int(ceil(double($count) / $columns))}]
  lappend bands [list $height $width $columns $rows $macros]
  set total_h [expr {$total_h + $rows * $height}]
  incr row_count $rows
}
set bands [lsort -real -decreasing -index 0 $bands]
set gap_y [expr {($core_h - $total_h) / ($row_count + 1)}]
if {$gap_y < 4.0} {
  error "macro_bands: [llength [find_macros]] macros leave vertical gaps of $gap_y um"
}

# Placement on 0.432 um in x (8 sites, 9 M5 tracks) and 2.16 um in y (8 rows,
# whole M4 tracks)
set y [expr {$core_ly + $gap_y}]
foreach band $bands {
  lassign $band height width columns rows macros
  set gap_x [expr {($core_w - $columns * $width) / ($columns + 1)}]
  set index 0
  foreach entry $macros {
    set column [expr {$index % $columns}]
    set row [expr {$index / $columns}]
    set x [expr {$core_lx + $gap_x + $column * ($width + $gap_x)}]
    set row_y [expr {$y + $row * ($height + $gap_y)}]
    place_macro -macro_name [lindex $entry 0] \
      -location [list [expr {round($x / 0.432) * 0.432}] [expr {round($row_y / 2.16) * 2.16}]] \
      -orientation R0
    incr index
  }
  set y [expr {$y + $rows * ($height + $gap_y)}]
}
puts "macro_bands: [llength [find_macros]] macros in [llength $bands] bands, vertical gap [format %.1f $gap_y] um"
