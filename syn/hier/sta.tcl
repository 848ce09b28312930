# Top run of the full-size build: the top with every unit as its extracted
# timing model, and the figures of each unit from its own module runs
foreach name {STA_NETLIST STA_TOP STA_SDC STA_LIBS STA_WORK STA_CELLS STA_REPORT_DIR} {
  if { ![info exists ::env($name)] || $::env($name) == "" } {
    puts stderr "sta.tcl: $name is not set"
    exit 1
  }
}
set top $::env(STA_TOP)
set work $::env(STA_WORK)
set report_dir $::env(STA_REPORT_DIR)
file mkdir $report_dir

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $top
read_sdc $::env(STA_SDC)

proc slack_text { value } {
  if { $value == "" || $value == "INF" || $value > 1e20 } {
    return "n/a"
  }
  return [format "%.1f" $value]
}

proc lesser { a b } {
  if { $a == "n/a" } {
    return $b
  }
  if { $b == "n/a" || $a < $b } {
    return $a
  }
  return $b
}

# Reset paths, for information
# rst_n reaches every flop through one net that placement has not yet
# buffered, so its timing is reported and then cut, as in the unit runs.
set reset_ports [get_ports -quiet rst_n]
set reset_setup "n/a"
if { [llength $reset_ports] > 0 } {
  report_checks -path_delay max -from $reset_ports -digits 1 > $report_dir/reset.rpt
  set reset_paths [find_timing_paths -from $reset_ports -path_delay max]
  if { [llength $reset_paths] > 0 } {
    set reset_setup [slack_text [get_property [lindex $reset_paths 0] slack]]
  }
  set_false_path -from $reset_ports
}

# Top level
report_checks -path_delay max -fields {fanout slew} -digits 1 > $report_dir/setup.rpt
report_checks -path_delay min -fields {fanout slew} -digits 1 > $report_dir/hold.rpt
report_checks -path_delay max -slack_max 0 -group_path_count 1000 -endpoint_path_count 1 \
  -format end > $report_dir/setup_violations.rpt
report_checks -path_delay min -slack_max 0 -group_path_count 1000 -endpoint_path_count 1 \
  -format end > $report_dir/hold_violations.rpt
set top_setup [slack_text [sta::time_sta_ui [sta::worst_slack_cmd max]]]
set top_hold [slack_text [sta::time_sta_ui [sta::worst_slack_cmd min]]]

# Module runs
# hierarchy.txt gives each module and the modules it instances, and every
# module below the top has timing/<module>/summary.txt from its own run.
set hierarchy [open $work/hierarchy.txt]
foreach line [split [string trim [read $hierarchy]] "\n"] {
  set children([lindex $line 0]) [lrange $line 1 end]
}
close $hierarchy

proc module_figures { module } {
  set path $::work/timing/$module/summary.txt
  if { ![file exists $path] } {
    puts stderr "sta.tcl: no report of module $module"
    exit 1
  }
  set file [open $path]
  foreach line [split [read $file] "\n"] {
    set figures([lindex $line 0]) [lrange $line 1 end]
  }
  close $file
  return [list $figures(setup_wns_ps) $figures(hold_wns_ps)]
}

# Worst internal setup and hold of a module and everything below it, with
# the module that holds each
proc subtree_figures { module } {
  lassign [module_figures $module] setup hold
  set result [list $setup $module $hold $module]
  foreach child $::children($module) {
    lassign [subtree_figures $child] child_setup setup_module child_hold hold_module
    if { [lesser $child_setup [lindex $result 0]] != [lindex $result 0] } {
      lset result 0 $child_setup
      lset result 1 $setup_module
    }
    if { [lesser $child_hold [lindex $result 2]] != [lindex $result 2] } {
      lset result 2 $child_hold
      lset result 3 $hold_module
    }
  }
  return $result
}

# Cell counts including submodules, from the Yosys statistics
set file [open $::env(STA_CELLS)]
foreach line [split [read $file] "\n"] {
  if { [lindex $line 0] == "cells" } {
    set cells([lindex $line 1]) [lindex $line 2]
  }
}
close $file

# Units
# A unit is an instance of the top. Its figure is the lesser of the worst
# path inside it, from the module runs of its subtree, and the worst path
# that ends at one of its input pins in this run.
set units {}
foreach cell [get_cells *] {
  if { [info exists children([get_property $cell ref_name])] } {
    lappend units $cell
  }
}
if { [llength $units] == 0 } {
  puts stderr "sta.tcl: no unit models in $top"
  exit 1
}

proc unit_inputs { cell } {
  return [get_pins -of_objects $cell -filter "direction == input && name != clk"]
}

proc clock_pins { cells } {
  set pins {}
  foreach cell $cells {
    set pin [get_pins -quiet [get_full_name $cell]/clk]
    if { [llength $pin] > 0 } {
      lappend pins $pin
    }
  }
  return $pins
}

set lines {}
set between_slack "n/a"
set between_path "none"
set design_setup $top_setup
set design_hold $top_hold
foreach unit $units {
  set name [get_full_name $unit]
  set module [get_property $unit ref_name]
  lassign [subtree_figures $module] inside_setup setup_module inside_hold hold_module
  set inputs [unit_inputs $unit]

  set port_setup "n/a"
  set port_hold "n/a"
  if { [llength $inputs] > 0 } {
    set paths [find_timing_paths -to $inputs -path_delay max]
    if { [llength $paths] > 0 } {
      set port_setup [slack_text [get_property [lindex $paths 0] slack]]
    }
    set paths [find_timing_paths -to $inputs -path_delay min]
    if { [llength $paths] > 0 } {
      set port_hold [slack_text [get_property [lindex $paths 0] slack]]
    }

    # Worst path from another unit
    set sources [clock_pins [lsearch -all -inline -not -exact $units $unit]]
    if { [llength $sources] > 0 } {
      set paths [find_timing_paths -from $sources -to $inputs -path_delay max]
      if { [llength $paths] > 0 } {
        # Read the path before report_checks runs a new search, which frees it
        set path [lindex $paths 0]
        set slack [slack_text [get_property $path slack]]
        set path_text "from [get_full_name [get_property $path startpoint]]\
          to [get_full_name [get_property $path endpoint]]"
        report_checks -from $sources -to $inputs -path_delay max -fields {fanout} -digits 1 \
          >> $report_dir/between_units.rpt
        if { [lesser $slack $between_slack] == $slack } {
          set between_slack $slack
          set between_path $path_text
        }
      }
    }
  }

  set setup [lesser $inside_setup $port_setup]
  set hold [lesser $inside_hold $port_hold]
  if { ![info exists cells($module)] } {
    puts stderr "sta.tcl: no cell count of module $module"
    exit 1
  }
  lappend lines [format "unit %s %s cells %s setup %s hold %s inside_setup %s (%s) inside_hold %s (%s)\
    inputs_setup %s inputs_hold %s" $name $module $cells($module) $setup $hold $inside_setup $setup_module \
    $inside_hold $hold_module $port_setup $port_hold]
  set design_setup [lesser $design_setup $setup]
  set design_hold [lesser $design_hold $hold]
}

set result met
if { [lesser $design_setup 0] < 0 || [lesser $design_hold 0] < 0 } {
  set result violated
}
set summary [open $report_dir/summary.txt w]
puts $summary "top $top"
puts $summary "setup_wns_ps $design_setup"
puts $summary "hold_wns_ps $design_hold"
puts $summary "top_setup_wns_ps $top_setup"
puts $summary "top_hold_wns_ps $top_hold"
puts $summary "reset_setup_wns_ps $reset_setup"
puts $summary "between_units_setup_ps $between_slack $between_path"
puts $summary [join $lines "\n"]
puts $summary "timing $result"
close $summary
puts "$top: setup WNS $design_setup ps, hold WNS $design_hold ps, timing $result"
exit 0
