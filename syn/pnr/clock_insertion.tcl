# Clock tree of clk per corner: earliest and latest sink, and arrival at a pin

# Internal clock latency of every hardened block at one corner, as a dict of
# {min max} by block name, from the clock tree paths of its timing model
proc dl_block_latencies { scene } {
  set latencies {}
  if { ![info exists ::env(BLOCKS)] } {
    return $latencies
  }
  foreach block $::env(BLOCKS) {
    set path ""
    foreach lib $::env(${scene}_LIB_FILES) {
      if { [file tail $lib] eq "${block}_${scene}.lib" } {
        set path $lib
      }
    }
    if { $path eq "" } {
      error "no timing model of $block at $scene in ${scene}_LIB_FILES"
    }
    set lib_file [open $path]
    set text [read $lib_file]
    close $lib_file
    foreach which {min max} {
      set values {}
      foreach segment [lrange [split [string map [list "timing_type" \x01] $text] \x01] 1 end] {
        if { ![regexp "^\\s*:\\s*\"?${which}_clock_tree_path" $segment] } {
          continue
        }
        if { ![regexp {cell_rise[^\{]*\{[^\}]*?values\s*\(([^)]*)\)} $segment -> table] } {
          error "$path: ${which}_clock_tree_path without a cell_rise table"
        }
        foreach number [regexp -all -inline {[-+]?[0-9]*\.?[0-9]+(?:[eE][-+]?[0-9]+)?} $table] {
          lappend values [expr {double($number)}]
        }
      }
      if { [llength $values] == 0 } {
        error "$path: no ${which}_clock_tree_path of $block"
      }
      set sorted [lsort -real $values]
      set $which [expr {$which eq "min" ? [lindex $sorted 0] : [lindex $sorted end]}]
    }
    dict set latencies $block [list $min $max]
  }
  return $latencies
}

# Early and late arrival of the rising edge at every sink of clk, as a list of
# {pin early late block}
#
# The sinks are the clock pins of every register and RAM macro and the flops
# inside every hardened block. CTS balances a block's clock pin by the clock
# tree path of its timing model, so the pin itself sees the clock early, and
# the block's sinks are taken at the pin's arrival plus that latency, the
# least for the early and the most for the late arrival. Such an entry has
# block 1 and cannot be a reference pin.
#
# report_clock_latency is not used here. It picks its extremes by the arrival
# plus the internal latency, but prints the arrival alone.
proc dl_clock_arrivals { scene } {
  set latencies [dl_block_latencies $scene]
  set arrivals {}
  foreach pin [all_registers -clock_pins] {
    sta::redirect_string_begin
    report_arrival $pin -scene $scene -digits 1
    set text [sta::redirect_string_end]
    if { ![regexp {\(clk \^\) r (-?[0-9.]+):(-?[0-9.]+)} $text -> early late] } {
      continue
    }
    set master [get_property [get_cells -of_objects $pin] ref_name]
    set block 0
    if { [dict exists $latencies $master] } {
      lassign [dict get $latencies $master] internal_min internal_max
      set early [expr {$early + $internal_min}]
      set late [expr {$late + $internal_max}]
      set block 1
    }
    lappend arrivals [list [get_full_name $pin] $early $late $block]
  }
  if { [llength $arrivals] == 0 } {
    error "no sink latencies of clk at $scene"
  }
  return $arrivals
}

# {early early_pin late late_pin} of a list of arrivals
proc dl_arrival_extremes { arrivals } {
  set early [lindex [lsort -real -increasing -index 1 $arrivals] 0]
  set late [lindex [lsort -real -decreasing -index 2 $arrivals] 0]
  return [list [lindex $early 1] [lindex $early 0] [lindex $late 2] [lindex $late 0]]
}

# {early early_pin late late_pin} at the rising edge
proc dl_clock_extremes { scene } {
  return [dl_arrival_extremes [dl_clock_arrivals $scene]]
}

# Early or late arrival of the rising clock edge at one pin
proc dl_clock_arrival { pin scene which } {
  sta::redirect_string_begin
  report_arrival [sta::find_pin $pin] -scene $scene -digits 1
  set text [sta::redirect_string_end]
  if { ![regexp {\(clk \^\) r (-?[0-9.]+):(-?[0-9.]+)} $text -> early late] } {
    error "no clock arrival at $pin at $scene:\n$text"
  }
  return [set $which]
}

# One line per corner: the tree's extremes, its skew and how far the
# reference sinks lie from the extremes
proc dl_clock_report { input_reference output_reference } {
  set lines {}
  foreach scene $::env(CORNERS) {
    lassign [dl_clock_extremes $scene] early early_pin late late_pin
    set input_offset [expr {[dl_clock_arrival $input_reference $scene early] - $early}]
    set output_offset [expr {$late - [dl_clock_arrival $output_reference $scene late]}]
    lappend lines [format "tree %s early %.1f late %.1f skew %.1f input_offset %.1f output_offset %.1f" \
      $scene $early $late [expr {$late - $early}] $input_offset $output_offset]
  }
  return $lines
}

# Reference sinks of the inputs and the outputs
# The sink whose early (inputs) or late (outputs) arrival lies nearest the
# extreme of every corner. The extremes of the two corners are often
# different sinks, each beyond the tolerance at the other corner, while a
# third sink is within it at both.
proc dl_reference_sinks {} {
  set corners $::env(CORNERS)
  foreach scene $corners {
    set arrivals [dl_clock_arrivals $scene]
    dict set extreme $scene [dl_arrival_extremes $arrivals]
    foreach entry $arrivals {
      lassign $entry pin early late block
      if { !$block } {
        dict set table $pin $scene [list $early $late]
      }
    }
  }
  set picks {}
  foreach side {early late} {
    set best ""
    dict for {pin corner_arrivals} $table {
      if { [dict size $corner_arrivals] != [llength $corners] } {
        continue
      }
      set worst 0.0
      foreach scene $corners {
        lassign [dict get $corner_arrivals $scene] early late
        lassign [dict get $extreme $scene] min_early min_pin max_late max_pin
        if { $side eq "early" } {
          set offset [expr {$early - $min_early}]
        } else {
          set offset [expr {$max_late - $late}]
        }
        set worst [expr {max($worst, $offset)}]
      }
      if { $best eq "" || $worst < $best_offset } {
        set best $pin
        set best_offset $worst
      }
    }
    lappend picks $best
  }
  return $picks
}
