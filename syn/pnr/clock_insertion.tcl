# Clock tree of clk per corner: earliest and latest sink, and arrival at a pin

# Early and late arrival of the rising edge at every clock pin of a register,
# RAM macro or hardened block, as a list of {pin early late}
#
# report_clock_latency is not used here. It picks its extremes by the arrival
# plus the internal clock latency of a hardened block (the clock tree path of
# its timing model), but prints the arrival alone, so with blocks among the
# sinks it reported a latest sink earlier than the earliest in dl_las.
proc dl_clock_arrivals { scene } {
  set arrivals {}
  foreach pin [all_registers -clock_pins] {
    sta::redirect_string_begin
    report_arrival $pin -scene $scene -digits 1
    set text [sta::redirect_string_end]
    if { [regexp {\(clk \^\) r (-?[0-9.]+):(-?[0-9.]+)} $text -> early late] } {
      lappend arrivals [list [get_full_name $pin] $early $late]
    }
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
      lassign $entry pin early late
      dict set table $pin $scene [list $early $late]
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
