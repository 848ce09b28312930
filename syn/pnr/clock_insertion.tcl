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
