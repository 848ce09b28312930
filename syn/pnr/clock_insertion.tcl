# Clock tree of clk per corner: earliest and latest sink, and arrival at a pin

# {early early_pin late late_pin} at the rising edge, over the clock pins of
# every register, RAM macro and hardened block
#
# report_clock_latency is not used here. It picks its extremes by the arrival
# plus the internal clock latency of a hardened block (the clock tree path of
# its timing model), but prints the arrival alone, so with blocks among the
# sinks it reported a latest sink earlier than the earliest in dl_las.
proc dl_clock_extremes { scene } {
  set early ""
  set late ""
  foreach pin [all_registers -clock_pins] {
    sta::redirect_string_begin
    report_arrival $pin -scene $scene -digits 1
    set text [sta::redirect_string_end]
    if { ![regexp {\(clk \^\) r (-?[0-9.]+):(-?[0-9.]+)} $text -> min max] } {
      continue
    }
    if { $early eq "" || $min < [lindex $early 0] } {
      set early [list $min [get_full_name $pin]]
    }
    if { $late eq "" || $max > [lindex $late 0] } {
      set late [list $max [get_full_name $pin]]
    }
  }
  if { $early eq "" } {
    error "no sink latencies of clk at $scene"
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
# The sink that lies nearest the earliest (inputs) or latest (outputs) sink of
# every corner. The candidates are the sinks within the tolerance of the
# extreme of the first corner, because the extremes of the two corners are
# often different sinks, and each of them can lie beyond the tolerance at the
# other corner while a third sink is within it at both.
proc dl_clock_sinks {} {
  set sinks [all_registers -clock_pins]
  foreach inst [[ord::get_db_block] getInsts] {
    if { ![[$inst getMaster] isBlock] } {
      continue
    }
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if { $net ne "NULL" && [$net getSigType] eq "CLOCK" && [$iterm isInputSignal] } {
        lappend sinks [sta::find_pin [$inst getName]/[[$iterm getMTerm] getName]]
      }
    }
  }
  return $sinks
}

proc dl_reference_offset { pin side } {
  set worst 0
  foreach scene $::env(CORNERS) {
    lassign [dl_clock_extremes $scene] early early_pin late late_pin
    if { $side eq "early" } {
      set offset [expr {[dl_clock_arrival [get_full_name $pin] $scene early] - $early}]
    } else {
      set offset [expr {$late - [dl_clock_arrival [get_full_name $pin] $scene late]}]
    }
    set worst [expr {max($worst, $offset)}]
  }
  return $worst
}

proc dl_reference_sinks {} {
  set sinks [dl_clock_sinks]
  set picks {}
  foreach side {early late} property {arrival_min_rise arrival_max_rise} {
    set arrivals {}
    foreach pin $sinks {
      lappend arrivals [list $pin [get_property $pin $property]]
    }
    set arrivals [lsort -real -index 1 [expr {$side eq "early" ? "-increasing" : "-decreasing"}] $arrivals]
    set extreme [lindex $arrivals 0 1]
    set best ""
    foreach entry $arrivals {
      lassign $entry pin arrival
      if { abs($arrival - $extreme) > $::env(DL_PORT_TOLERANCE) } {
        break
      }
      set offset [dl_reference_offset $pin $side]
      if { $best eq "" || $offset < $best_offset } {
        set best [get_full_name $pin]
        set best_offset $offset
      }
    }
    lappend picks $best
  }
  return $picks
}
