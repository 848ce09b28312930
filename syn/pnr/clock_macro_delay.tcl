# Buffers in front of the macro tree after CTS (DL_CTS_MACRO_DELAY)
#
# CTS balances the tree of the macro clock pins against the flop tree by the
# average arrival plus the internal clock latency of each hardened block, so
# in dl_las the clock pins of the lanes and the pool came 50 to 100 ps ahead
# of the flops, and the port timing, which counts from the earliest clock
# pin, paid for it as skew. Each buffer here delays the whole macro tree by
# one stage of the top buffer's cell.

if { [info exists ::env(DL_CTS_MACRO_DELAY)] && $::env(DL_CTS_MACRO_DELAY) ne "" } {
  rename clock_tree_synthesis dl_macro_clock_tree_synthesis
  proc clock_tree_synthesis { args } {
    dl_macro_clock_tree_synthesis {*}$args

    set block [ord::get_db_block]
    foreach clock [all_clocks] {
      foreach source [get_property $clock sources] {
        set net_name [[[$block findBTerm [get_full_name $source]] getNet] getName]
        set top [$block findInst clkbuf_0_$net_name]
        if { $top eq "NULL" } {
          error "no top buffer clkbuf_0_$net_name of the macro tree"
        }
        lassign [$top getLocation] x y
        for { set index 0 } { $index < $::env(DL_CTS_MACRO_DELAY) } { incr index } {
          set input [$top findITerm A]
          set net [$input getNet]
          set buffer [odb::dbInst_create $block [$top getMaster] macro_delay_${index}_$net_name]
          set output [odb::dbNet_create $block macro_delay_net_${index}_$net_name]
          $output setSigType CLOCK
          $buffer setLocation $x $y
          $buffer setPlacementStatus PLACED
          $buffer setSourceType TIMING
          $input disconnect
          [$buffer findITerm A] connect $net
          [$buffer findITerm Y] connect $output
          $input connect $output
        }
        puts "clock_macro_delay: $::env(DL_CTS_MACRO_DELAY) buffers in front of clkbuf_0_$net_name"
      }
    }
  }
}
