# Cell count of each unit and the RAM macros of the assembled netlist
yosys -import

foreach lib $::env(SYN_LIBS) {
  read_liberty -lib $lib
}
read_verilog $::env(SYN_NETLIST)
hierarchy -check -top $::env(SYN_TOP)

# The hierarchy summary lists the top, then each instance with its count
# including submodules, indented two spaces per level below the units.
set text [tee -q -s result.string stat -top $::env(SYN_TOP)]
set start [string first "=== design hierarchy ===" $text]
if { $start < 0 } {
  error "stat.tcl: no hierarchy summary"
}
set summary [open $::env(SYN_OUT)/cells.txt w]
set found 0
foreach line [split [string range $text $start end] "\n"] {
  if { [regexp {^\s*(\d+) (\S+)$} $line -> count module]
       && [lsearch {wires ports cells submodules processes memories} $module] < 0 } {
    puts $summary "cells $module $count"
    incr found
  } elseif { [regexp {^\s*(\d+)\s+(fake\S+)$} $line -> count macro] } {
    puts $summary "macros $macro $count"
  }
}
close $summary
if { $found == 0 } {
  error "stat.tcl: no cell counts in the hierarchy summary"
}
