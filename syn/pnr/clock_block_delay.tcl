# One buffer in front of the clock pin of every hardened block after CTS
# (DL_CTS_BLOCK_DELAY)
#
# CTS balances the clock pins of hardened blocks against the flops by their
# arrival plus the internal clock latency of each block's timing model, so in
# dl_las the clock pins of the lanes and the pool came 50 to 100 ps ahead of
# the flops. The port timing counts from the earliest clock pin and pays for
# it as skew. The buffer takes the cell of the leaf buffer that drives the
# pin and is placed on the pin.

if { [info exists ::env(DL_CTS_BLOCK_DELAY)] && $::env(DL_CTS_BLOCK_DELAY) ne "" } {
  rename clock_tree_synthesis dl_block_clock_tree_synthesis
  proc clock_tree_synthesis { args } {
    dl_block_clock_tree_synthesis {*}$args

    set block [ord::get_db_block]
    set count 0
    foreach inst [$block getInsts] {
      if { [lsearch -exact $::env(BLOCKS) [[$inst getMaster] getName]] < 0 } {
        continue
      }
      foreach pin [$inst getITerms] {
        set net [$pin getNet]
        if { $net eq "NULL" || [$net getSigType] ne "CLOCK" || ![$pin isInputSignal] } {
          continue
        }
        set driver [$net getFirstOutput]
        if { $driver eq "NULL" } {
          error "clock pin [$inst getName]/[[$pin getMTerm] getName] has no driving buffer"
        }
        set buffer [odb::dbInst_create $block [[$driver getInst] getMaster] block_delay_$count]
        set output [odb::dbNet_create $block block_delay_net_$count]
        $output setSigType CLOCK
        lassign [$pin getAvgXY] found x y
        $buffer setLocation $x $y
        $buffer setPlacementStatus PLACED
        $buffer setSourceType TIMING
        $pin disconnect
        [$buffer findITerm A] connect $net
        [$buffer findITerm Y] connect $output
        $pin connect $output
        incr count
      }
    }
    puts "clock_block_delay: $count buffers in front of the clock pins of hardened blocks"
  }
}
