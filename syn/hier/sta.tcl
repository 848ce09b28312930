# Setup and hold of the assembled hierarchical netlist at one corner, with
# the worst endpoint of each unit and the worst path into each unit
foreach name {STA_NETLIST STA_TOP STA_SDC STA_LIBS STA_REPORT_DIR} {
  if { ![info exists ::env($name)] || $::env($name) == "" } {
    puts stderr "sta.tcl: $name is not set"
    exit 1
  }
}
set report_dir $::env(STA_REPORT_DIR)
file mkdir $report_dir

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# Reset paths, for information
# rst_n reaches every flop through one net that placement has not yet
# buffered, so its timing is reported and then cut, as in the unit runs.
set reset_ports [get_ports -quiet rst_n]
set reset_setup "n/a"
if { [llength $reset_ports] > 0 } {
  report_checks -path_delay max -from $reset_ports -digits 1 > $report_dir/reset.rpt
  set reset_paths [find_timing_paths -from $reset_ports -path_delay max]
  if { [llength $reset_paths] > 0 } {
    set reset_setup [format "%.1f" [get_property [lindex $reset_paths 0] slack]]
  }
  set_false_path -from $reset_ports
}

# Whole design
report_checks -path_delay max -fields {fanout slew} -digits 1 > $report_dir/setup.rpt
report_checks -path_delay min -fields {fanout slew} -digits 1 > $report_dir/hold.rpt
report_checks -path_delay max -group_path_count 50 -endpoint_path_count 1 \
  -format end > $report_dir/setup_endpoints.rpt

set setup_wns [format "%.1f" [sta::time_sta_ui [sta::worst_slack_cmd max]]]
set hold_wns [format "%.1f" [sta::time_sta_ui [sta::worst_slack_cmd min]]]
set tns [format "%.1f" [sta::time_sta_ui [sta::total_negative_slack_cmd max]]]

# Units
# A unit is an instance of the top. Its worst slack is the worst setup slack
# at the flops and macro inputs inside it. Flops of the top itself count as
# the unit "top".
set units {}
foreach cell [get_cells *] {
  if { [get_property $cell is_hierarchical] } {
    lappend units [get_full_name $cell]
  }
}

set endpoints [concat [all_registers -data_pins] \
  [get_pins -of_objects [get_cells -hierarchical -filter "ref_name =~ fake*"] \
     -filter "direction == input"]]
foreach pin $endpoints {
  set name [get_full_name $pin]
  set parts [split $name "/"]
  if { [llength $parts] > 2 } {
    set unit [lindex $parts 0]
  } else {
    set unit top
  }
  set slack [get_property $pin slack_max]
  if { $slack == "INF" || $slack == "" } {
    continue
  }
  if { ![info exists unit_slack($unit)] || $slack < $unit_slack($unit) } {
    set unit_slack($unit) $slack
    set unit_pin($unit) $name
  }
}

set between [open $report_dir/between_units.rpt w]
close $between
set summary [open $report_dir/summary.txt w]
puts $summary "top $::env(STA_TOP)"
puts $summary "setup_wns_ps $setup_wns"
puts $summary "setup_tns_ps $tns"
puts $summary "hold_wns_ps $hold_wns"
puts $summary "reset_setup_wns_ps $reset_setup"
foreach unit [concat $units top] {
  if { [info exists unit_slack($unit)] } {
    puts $summary [format "unit %s worst %.1f at %s" $unit $unit_slack($unit) $unit_pin($unit)]
    report_checks -path_delay max -to [get_pins $unit_pin($unit)] -fields {fanout} -digits 1 \
      >> $report_dir/units.rpt
  } else {
    puts $summary "unit $unit worst n/a"
  }

  # Worst path into the unit from anywhere else
  if { $unit == "top" } {
    continue
  }
  set inputs [get_pins -of_objects [get_cells $unit] -filter "direction == input"]
  set paths [find_timing_paths -through $inputs -path_delay max]
  if { [llength $paths] > 0 } {
    set path [lindex $paths 0]
    puts $summary [format "into %s worst %.1f from %s to %s" $unit \
      [get_property $path slack] [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
    report_checks -through $inputs -path_delay max -fields {fanout} -digits 1 \
      >> $report_dir/between_units.rpt
  }
}
close $summary

puts "$::env(STA_TOP): setup WNS $setup_wns ps (TNS $tns), hold WNS $hold_wns ps"
if { $setup_wns < 0 || $hold_wns < 0 } {
  puts "$::env(STA_TOP): timing violated, see $report_dir"
  exit 2
}
exit 0
