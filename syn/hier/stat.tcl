# Cell count of each unit and the RAM macros of the assembled netlist
yosys -import

# Module netlists through RTLIL
# The Verilog frontend took over 5.6 GB on the joined netlist of
# dl_top_reduced (106 MB), most of it syntax trees that it keeps. Each module
# netlist is therefore read on its own and passed on as RTLIL.
set rtlil_dir $::env(SYN_OUT)/stat
file mkdir $rtlil_dir
foreach path $::env(SYN_NETLIST) {
  design -reset
  read_verilog $path
  write_rtlil $rtlil_dir/[file rootname [file tail $path]].il
}
design -reset
foreach lib $::env(SYN_LIBS) {
  read_liberty -lib $lib
}
foreach path $::env(SYN_NETLIST) {
  read_rtlil $rtlil_dir/[file rootname [file tail $path]].il
}
hierarchy -check -top $::env(SYN_TOP)

# The hierarchy summary opens with the count of the whole top including its
# submodules, and lists every other module with its own cells only. Each unit
# is therefore counted as a top of its own, on a copy of the design, because
# a second stat -top in one design stopped Yosys. The units are the modules
# the top instances, or those of its one core when it wraps a single module,
# as dl_top_reduced does.
proc children { module } {
  return [split [string trim [tee -q -s result.string select -list-mod =$module/c:* %M =A:blackbox %d]] "\n"]
}

proc total { module } {
  design -load whole
  hierarchy -top $module
  set text [tee -q -s result.string stat -top $module]

  # A module without submodules has no hierarchy summary, only its own
  set start [string first "=== design hierarchy ===" $text]
  if { $start < 0 } {
    if { ![regexp -line {^\s*(\d+) cells$} $text -> count] } {
      error "stat.tcl: no cell count of $module"
    }
    return [list $count $text]
  }
  if { ![regexp -line {^\s*(\d+) (\S+)$} [string range $text $start end] -> count name] || $name ne $module } {
    error "stat.tcl: no cell count of $module in its hierarchy summary"
  }
  return [list $count [string range $text $start end]]
}

set top $::env(SYN_TOP)
set units [children $top]
if { [llength $units] == 1 } {
  set units [children [lindex $units 0]]
}
design -save whole

lassign [total $top] count text
set summary [open $::env(SYN_OUT)/cells.txt w]
puts $summary "cells $top $count"
foreach unit [lsort $units] {
  puts $summary "cells $unit [lindex [total $unit] 0]"
}
foreach line [split $text "\n"] {
  if { [regexp {^\s*(\d+)\s+(fake\S+)$} $line -> count macro] } {
    puts $summary "macros $macro $count"
  }
}
close $summary
