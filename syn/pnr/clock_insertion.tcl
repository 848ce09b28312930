# Clock tree of clk per corner: earliest and latest sink, and arrival at a pin

# {early early_pin late late_pin} at the rising edge
proc dl_clock_extremes { scene } {
  sta::redirect_string_begin
  report_clock_latency -clock [get_clocks clk] -scenes $scene -digits 1
  set text [sta::redirect_string_end]
  set early ""
  set late ""
  foreach line [split $text "\n"] {
    if { [string match "fall*" $line] } {
      break
    }
    if { [regexp {^(.{7}) (.{7}) network latency (\S+)$} $line -> min max pin] } {
      if { [string trim $min] ne "" } {
        set early [list [string trim $min] $pin]
      } else {
        set late [list [string trim $max] $pin]
      }
    }
  }
  if { $early eq "" || $late eq "" } {
    error "no sink latencies of clk at $scene:\n$text"
  }
  return [concat $early $late]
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
# Each is the earliest (inputs) or latest (outputs) sink of one corner, the
# one that lies nearest the extreme of every other corner. The WC sink is
# taken on a tie.
proc dl_reference_offset { pin side } {
  set worst 0
  foreach scene $::env(CORNERS) {
    lassign [dl_clock_extremes $scene] early early_pin late late_pin
    if { $side eq "early" } {
      set offset [expr {[dl_clock_arrival $pin $scene early] - $early}]
    } else {
      set offset [expr {$late - [dl_clock_arrival $pin $scene late]}]
    }
    set worst [expr {max($worst, $offset)}]
  }
  return $worst
}

proc dl_reference_sinks {} {
  set early_pins {}
  set late_pins {}
  foreach scene [concat WC [lsearch -all -inline -not $::env(CORNERS) WC]] {
    lassign [dl_clock_extremes $scene] early early_pin late late_pin
    lappend early_pins $early_pin
    lappend late_pins $late_pin
  }
  set picks {}
  foreach pins [list $early_pins $late_pins] side {early late} {
    set best ""
    foreach pin $pins {
      set offset [dl_reference_offset $pin $side]
      if { $best eq "" || $offset < $best_offset } {
        set best $pin
        set best_offset $offset
      }
    }
    lappend picks $best
  }
  return $picks
}
