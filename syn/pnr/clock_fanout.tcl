# Fanout limit of the clock tree buffers during CTS (DL_CTS_FANOUT)
#
# CTS stops splitting its H-tree once a region holds no more sinks than the
# fanout limit of its buffers, which it reads from the design (15 without
# one). With the RAM macros spread over the die, the macro tree then ends in
# regions of 80 by 86 um, where one buffer drives up to 15 clusters over long
# wires. A lower limit makes both trees split further. The limit is lifted
# after CTS, because repair_design after global routing would otherwise
# buffer every data net of larger fanout, and OpenSTA has no command to
# remove it, so 4_cts.sdc carries a limit that no net reaches.

if { [info exists ::env(DL_CTS_FANOUT)] && $::env(DL_CTS_FANOUT) ne "" } {
  rename clock_tree_synthesis dl_clock_tree_synthesis
  proc clock_tree_synthesis { args } {
    set_max_fanout $::env(DL_CTS_FANOUT) [current_design]
    dl_clock_tree_synthesis {*}$args
    set_max_fanout 1000000 [current_design]
  }
}
