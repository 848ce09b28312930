# Setup and hold report on a synthesized netlist at one corner (OpenSTA)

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

proc slack_of { min_max } {
  set value [sta::worst_slack_cmd $min_max]
  return [format "%.1f" [sta::time_sta_ui $value]]
}

# Reset paths, for information
# rst_n drives every flop through one unbuffered net until placement buffers
# it, so its slew here says nothing about the layout. We report it once and
# then cut it from the figures that decide pass or fail.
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

# Path groups
set inputs [all_inputs -no_clocks]
set registers [all_registers]
group_path -name in2reg -from $inputs -to $registers
group_path -name reg2out -from $registers -to [all_outputs]
group_path -name in2out -from $inputs -to [all_outputs]
group_path -name reg2reg -from $registers -to $registers

proc group_slack { group } {
  set paths [find_timing_paths -path_group $group -path_delay max]
  if { [llength $paths] == 0 } {
    return "n/a"
  }
  return [format "%.1f" [get_property [lindex $paths 0] slack]]
}

# Data paths
report_checks -path_delay max -fields {fanout slew} -digits 1 > $report_dir/setup.rpt
report_checks -path_delay min -fields {fanout slew} -digits 1 > $report_dir/hold.rpt
report_checks -path_delay max -group_path_count 50 -endpoint_path_count 1 \
  -format end > $report_dir/setup_endpoints.rpt
report_tns > $report_dir/tns.rpt

set setup_wns [slack_of max]
set hold_wns [slack_of min]
set tns [format "%.1f" [sta::time_sta_ui [sta::total_negative_slack_cmd max]]]

set summary [open $report_dir/summary.txt w]
puts $summary "top $::env(STA_TOP)"
puts $summary "setup_wns_ps $setup_wns"
puts $summary "setup_tns_ps $tns"
puts $summary "hold_wns_ps $hold_wns"
foreach group {reg2reg in2reg reg2out in2out} {
  puts $summary "${group}_setup_ps [group_slack $group]"
}
puts $summary "reset_setup_wns_ps $reset_setup"
close $summary

puts "$::env(STA_TOP): setup WNS $setup_wns ps (TNS $tns), hold WNS $hold_wns ps"
if { $setup_wns < 0 || $hold_wns < 0 } {
  puts "$::env(STA_TOP): timing violated, see $report_dir"
  exit 2
}
exit 0
