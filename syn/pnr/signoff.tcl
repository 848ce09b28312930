# Corner timing and routed nets of a finished layout, for signoff.py
source $::env(SCRIPTS_DIR)/load.tcl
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
    puts $out [format "%s %s wns %.1f tns %.1f" $corner $name \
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
close $out
