# Time one module on its own netlist, with its submodules as extracted
# timing models, and write the module's own model for its parent
foreach name {STA_NETLIST STA_TOP STA_LIBS STA_PERIOD STA_REPORT_DIR} {
  if { ![info exists ::env($name)] || $::env($name) == "" } {
    puts stderr "model.tcl: $name is not set"
    exit 1
  }
}
set module $::env(STA_TOP)
set report_dir $::env(STA_REPORT_DIR)
file mkdir $report_dir

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $module

# Only the clock is set. The ports carry no delays, so the paths timed here
# start and end inside the module, at its flops, its RAM macros and the
# ports of its submodule models. The parent times the rest through the model.
if { [llength [get_ports -quiet clk]] > 0 } {
  create_clock -name clk -period $::env(STA_PERIOD) [get_ports clk]
}

proc worst { min_max } {
  set value [sta::time_sta_ui [sta::worst_slack_cmd $min_max]]
  if { $value > 1e20 } {
    return "n/a"
  }
  return [format "%.1f" $value]
}

proc worst_path { min_max } {
  set paths [find_timing_paths -path_delay $min_max]
  if { [llength $paths] == 0 } {
    return "none"
  }
  set path [lindex $paths 0]
  return "[get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]"
}

# Internal paths
report_checks -path_delay max -fields {fanout} -digits 1 > $report_dir/setup.rpt
report_checks -path_delay min -fields {fanout} -digits 1 > $report_dir/hold.rpt
report_checks -path_delay max -slack_max 0 -group_path_count 1000 -endpoint_path_count 1 \
  -format end > $report_dir/setup_violations.rpt
report_checks -path_delay min -slack_max 0 -group_path_count 1000 -endpoint_path_count 1 \
  -format end > $report_dir/hold_violations.rpt

set setup_wns [worst max]
set hold_wns [worst min]
set summary [open $report_dir/summary.txt w]
puts $summary "module $module"
puts $summary "instances [llength [get_cells *]]"
puts $summary "setup_wns_ps $setup_wns"
puts $summary "setup_path [worst_path max]"
puts $summary "hold_wns_ps $hold_wns"
puts $summary "hold_path [worst_path min]"
close $summary
puts "$module: setup WNS $setup_wns ps, hold WNS $hold_wns ps"

write_timing_model -library_name ${module}_model $report_dir/model.lib
exit 0
