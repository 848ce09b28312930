# Port timing against the partition's own clock tree, set up after CTS
#
# Timing repair after CTS first takes the earliest and the latest sink of the
# new tree as the reference pins of the inputs and the outputs, each from the
# corner whose extreme lies nearest that of the other corner (dl_port_delays
# in constraints.sdc), and writes the tree of each corner to
# clock_insertion.txt with the port skew it sets. The port skew is the largest
# skew of the two corners, widened by 5% and rounded up to 5 ps, because the
# tree changes a little with routed wires, and sign-off fails a routed tree
# beyond it. A reference lies off the extreme of a corner when another
# corner's extreme is another sink, or when the extreme lies inside a hardened
# block, which cannot be a reference. The minimum delays then give up that
# offset rather than the tolerance (DL_PORT_TOLERANCE), which makes hold at the
# ports harder, never easier. The delays written here go on to the later
# stages in their SDC.

source [file join [file dirname [info script]] repair_hold.tcl]
source [file join [file dirname [info script]] clock_insertion.tcl]
source [file join [file dirname [info script]] clock_fanout.tcl]

# The stage reads the SDC that placement wrote, which keeps no procs, so the
# port delays are taken from the source of the one SDC.
if { [info commands dl_port_delays] eq "" } {
  set sdc_path [file join [file dirname [info script]] .. asap7 constraints.sdc]
  set sdc_file [open $sdc_path]
  set sdc [read $sdc_file]
  close $sdc_file
  if { ![regexp {\nproc dl_port_delays .*?\n\}\n} $sdc port_delays] } {
    error "no dl_port_delays in $sdc_path"
  }
  eval $port_delays
}

rename repair_timing_helper dl_hold_repair_timing_helper
proc repair_timing_helper { args } {
  lassign [dl_reference_sinks] input_reference output_reference
  set lines [dl_clock_report $input_reference $output_reference]
  set skew 0
  set input_margin $::env(DL_PORT_TOLERANCE)
  set output_margin $::env(DL_PORT_TOLERANCE)
  foreach line $lines {
    regexp {skew (\S+) input_offset (\S+) output_offset (\S+)} $line -> tree_skew input_offset output_offset
    set skew [expr {max($skew, $tree_skew)}]
    set input_margin [expr {max($input_margin, int(ceil($input_offset)))}]
    set output_margin [expr {max($output_margin, int(ceil($output_offset)))}]
  }
  set port_skew [expr {int(ceil($skew * 1.05 / 5.0)) * 5}]

  set out [open $::env(REPORTS_DIR)/clock_insertion.txt w]
  puts $out "reference $input_reference $output_reference"
  puts $out "port_skew $port_skew"
  puts $out "port_margin $input_margin $output_margin"
  puts $out [join $lines "\n"]
  close $out

  dl_port_delays $input_reference $output_reference $port_skew $input_margin $output_margin
  dl_hold_repair_timing_helper {*}$args
}
