# Corner timing and routed nets of a finished layout, for signoff.py
source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] clock_insertion.tcl]
load_design 6_final.odb 6_final.sdc
if { ![file exists $::env(RESULTS_DIR)/6_final.spef] } {
  error "6_final.spef not found"
}
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set out [open $::env(REPORTS_DIR)/signoff_sta.txt w]
foreach corner $::env(CORNERS) {
  foreach check {max min} name {setup hold} {
    set scene [sta::find_scene $corner]
    if { $scene == "NULL" } {
      error "corner $corner not defined"
    }
    set wns [sta::worst_slack_scene $scene $check]
    set tns [sta::total_negative_slack_scene_cmd $scene $check]
    puts $out [format "%s %s wns %.3f tns %.3f" $corner $name \
      [sta::time_sta_ui $wns] [sta::time_sta_ui $tns]]
  }
}

# Routed nets
# A signal net with at least two pins must carry a routed wire.
set nets 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] != "NULL" } {
    incr routed
  }
}
puts $out "nets $nets routed $routed"

# Clock tree against the port timing
# The reference sinks are those that CTS chose, and the final SDC must still
# time the ports against them.
set ref_file [open $::env(REPORTS_DIR)/clock_insertion.txt]
set ref_text [read $ref_file]
close $ref_file
if { ![regexp -line {^reference (\S+) (\S+)$} $ref_text -> input_reference output_reference] } {
  error "no reference sinks in clock_insertion.txt"
}
if { ![regexp -line {^port_skew ([0-9]+)$} $ref_text -> port_skew] } {
  error "no port skew in clock_insertion.txt"
}
if { ![regexp -line {^port_margin ([0-9]+) ([0-9]+)$} $ref_text -> input_margin output_margin] } {
  error "no port margins in clock_insertion.txt"
}
set sdc_file [open $::env(RESULTS_DIR)/6_final.sdc]
set sdc [read $sdc_file]
close $sdc_file
if { [regexp -all -- {-reference_pin} $sdc] < 4 } {
  error "6_final.sdc does not time the ports against reference sinks"
}
foreach line [dl_clock_report $input_reference $output_reference] {
  puts $out $line
}
puts $out "port_skew $port_skew margins $input_margin $output_margin"

# Hold buffers of the resizer
set hold 0
foreach inst [[ord::get_db_block] getInsts] {
  if { [string match "hold*" [$inst getName]] } {
    incr hold
  }
}
puts $out "hold_buffers $hold"
close $out
