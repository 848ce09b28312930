# Macros of the dl_las parent: lanes along two edges, the pool at the right and
# the register files in column pairs between them
#
# The macro placer packed the 28 register files into one block in a corner,
# 4 um apart, so their 2 um halos left no row between them. CTS then put the
# leaf buffers of their clock tree inside the block and detailed placement
# moved them up to 92 um away, which spread the register files' clock from
# 487 to 935 ps at WC. Here every register file has rows beside its clock
# pins, and every macro keeps a gap to the core edge for the buffers in front
# of the pins there.

source [file join [file dirname [info script]] core_box.tcl]

set lanes {}
set pools {}
set files {}
foreach inst [find_macros] {
  set master [$inst getMaster]
  set entry [list [$inst getName] \
    [expr {double([$master getWidth]) / $dbu}] [expr {double([$master getHeight]) / $dbu}]]
  switch [$master getName] {
    dl_las_lane { lappend lanes $entry }
    dl_las_pool { lappend pools $entry }
    default { lappend files $entry }
  }
}
set lanes [lsort -dictionary -index 0 $lanes]
set files [lsort -dictionary -index 0 $files]
if { [llength $pools] != 1 || [llength $lanes] % 2 != 0 } {
  error "las_macros: [llength $lanes] lanes and [llength $pools] pools"
}

# Pitches
# x on 0.432 um (8 sites, 9 M5 tracks), y on 2.16 um (8 rows, whole M4 tracks)
proc las_place { name x y orient } {
  set x [expr {round($x / 0.432) * 0.432}]
  set y [expr {round($y / 2.16) * 2.16}]
  place_macro -macro_name $name -location [list $x $y] -orientation $orient
}
set edge 17.28
set channel 10.8
set pair_gap 12.96
set row_gap 8.64

# Lanes, half along the bottom edge and half along the top
set per_row [expr {[llength $lanes] / 2}]
set lane_w [lindex $lanes 0 1]
set lane_h [lindex $lanes 0 2]
set lane_gap [expr {($core_ux - $core_lx - $per_row * $lane_w) / ($per_row + 1)}]
set index 0
foreach entry $lanes {
  set column [expr {$index % $per_row}]
  set x [expr {$core_lx + $lane_gap + $column * ($lane_w + $lane_gap)}]
  if { $index < $per_row } {
    set y [expr {$core_ly + $edge}]
  } else {
    set y [expr {$core_uy - $edge - $lane_h}]
  }
  las_place [lindex $entry 0] $x $y R0
  incr index
}
set middle_ly [expr {$core_ly + $edge + $lane_h}]
set middle_uy [expr {$core_uy - $edge - $lane_h}]

# Pool at the middle of the right edge
lassign [lindex $pools 0] pool_name pool_w pool_h
set pool_x [expr {$core_ux - $edge - $pool_w}]
las_place $pool_name $pool_x [expr {($middle_ly + $middle_uy - $pool_h) / 2.0}] R0

# Register files in column pairs whose clock and data pins face a shared
# channel, as in macro_columns.tcl, centred in the space left of the pool
set file_w [lindex $files 0 1]
set file_h [lindex $files 0 2]
set rows [expr {int(($middle_uy - $middle_ly - $row_gap) / ($file_h + $row_gap))}]
set rows [expr {min($rows, 4)}]
set pairs [expr {int(ceil(double([llength $files]) / (2 * $rows)))}]
set pair_w [expr {2 * $file_w + $channel}]
set field_w [expr {$pairs * $pair_w + ($pairs - 1) * $pair_gap}]
set field_h [expr {$rows * $file_h + ($rows - 1) * $row_gap}]
set field_lx [expr {($core_lx + $pool_x - $field_w) / 2.0}]
set field_ly [expr {($middle_ly + $middle_uy - $field_h) / 2.0}]
if { $rows < 1 || $field_lx < $core_lx + $edge } {
  error "las_macros: [llength $files] register files do not fit in $pairs pairs of $rows rows"
}
set index 0
foreach entry $files {
  set column [expr {$index / $rows}]
  set row [expr {$index % $rows}]
  set x [expr {$field_lx + ($column / 2) * ($pair_w + $pair_gap)}]
  if { $column % 2 == 0 } {
    set orient MY
  } else {
    set orient R0
    set x [expr {$x + $file_w + $channel}]
  }
  las_place [lindex $entry 0] $x [expr {$field_ly + $row * ($file_h + $row_gap)}] $orient
  incr index
}
puts "las_macros: [llength $lanes] lanes, the pool and [llength $files] register files in $pairs column pairs of $rows rows"
