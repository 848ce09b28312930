# Pins kept off the die edge beside macros (before place_pins)
#
# A macro within 10 um of the die edge leaves no rows for the buffers in front
# of a pin beside it. In dl_tile_iq, whose RAM columns start at the left core
# edge, the hold buffers of such inputs could not be legalized at CTS
# (DPL-0036), and in dl_mf_row the input buffers beside the MACs that the
# macro placer put on the edge could not be placed. Those parts of the edges
# are therefore left out of pin placement.
#
# A design that sets clock_bottom first (syn/pnr/tile_pins.tcl) also gets its
# clock pin at the middle of the bottom edge. Placed freely, the clock pin of
# dl_tile_turns sat far from the sinks, and the wire from it took about 320 ps
# of a clock insertion of 730 to 987 ps, which hold repair at the ports could
# not make up.

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set die [$block getDieArea]
set die_lx [expr {double([$die xMin]) / $dbu}]
set die_ly [expr {double([$die yMin]) / $dbu}]
set die_ux [expr {double([$die xMax]) / $dbu}]
set die_uy [expr {double([$die yMax]) / $dbu}]

# The halo of MACRO_PLACE_HALO, which the flow no longer passes to this stage
set halo 2.0
set reach 10.0
set pad 2.0

# Clock window
set windows {}
if {[info exists clock_bottom]} {
  set middle [expr {($die_lx + $die_ux) / 2.0}]
  set_io_pin_constraint -pin_names {clk} \
    -region bottom:[format %.3f [expr {$middle - 2.0}]]-[format %.3f [expr {$middle + 2.0}]]
  lappend windows [expr {$middle - 3.0}] [expr {$middle + 3.0}]
}

# Edge intervals beside macros
set intervals [dict create left {} right {} bottom {} top {}]
foreach inst [find_macros] {
  set box [$inst getBBox]
  set lx [expr {double([$box xMin]) / $dbu - $halo}]
  set ly [expr {double([$box yMin]) / $dbu - $halo}]
  set ux [expr {double([$box xMax]) / $dbu + $halo}]
  set uy [expr {double([$box yMax]) / $dbu + $halo}]
  if {$lx - $die_lx < $reach} {
    dict lappend intervals left [list [expr {$ly - $pad}] [expr {$uy + $pad}]]
  }
  if {$die_ux - $ux < $reach} {
    dict lappend intervals right [list [expr {$ly - $pad}] [expr {$uy + $pad}]]
  }
  if {$ly - $die_ly < $reach} {
    dict lappend intervals bottom [list [expr {$lx - $pad}] [expr {$ux + $pad}]]
  }
  if {$die_uy - $uy < $reach} {
    dict lappend intervals top [list [expr {$lx - $pad}] [expr {$ux + $pad}]]
  }
}

# Merged intervals, clipped to the die, with the clock window cut out
proc dl_merge_intervals {intervals low high} {
  set merged {}
  foreach interval [lsort -real -index 0 $intervals] {
    lassign $interval begin end
    set begin [expr {max($begin, $low)}]
    set end [expr {min($end, $high)}]
    if {$end <= $begin} {
      continue
    }
    if {[llength $merged] > 0 && $begin <= [lindex $merged end 1]} {
      lset merged end 1 [expr {max($end, [lindex $merged end 1])}]
    } else {
      lappend merged [list $begin $end]
    }
  }
  return $merged
}

set exclude {}
set excluded 0.0
foreach edge {left right bottom top} {
  if {$edge in {left right}} {
    set merged [dl_merge_intervals [dict get $intervals $edge] $die_ly $die_uy]
  } else {
    set merged [dl_merge_intervals [dict get $intervals $edge] $die_lx $die_ux]
  }
  foreach interval $merged {
    lassign $interval begin end
    set pieces [list [list $begin $end]]
    if {$edge == "bottom" && [llength $windows] == 2} {
      lassign $windows window_lx window_ux
      set pieces {}
      if {$begin < $window_lx} {
        lappend pieces [list $begin [expr {min($end, $window_lx)}]]
      }
      if {$end > $window_ux} {
        lappend pieces [list [expr {max($begin, $window_ux)}] $end]
      }
    }
    foreach piece $pieces {
      lassign $piece begin end
      lappend exclude -exclude $edge:[format %.3f $begin]-[format %.3f $end]
      set excluded [expr {$excluded + $end - $begin}]
    }
  }
}

set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] $exclude]
puts "macro_pins: [expr {[llength $exclude] / 2}] edge intervals of [format %.1f $excluded] um left out"
