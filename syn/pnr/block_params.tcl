# Parameters of the hardened blocks' instances, dropped in the parent's synthesis
foreach block $::env(DL_HARD_BLOCKS) {
  set dump $::env(RESULTS_DIR)/block_params_$block.il
  tee -q -o $dump dump t:$block
  set names {}
  set fid [open $dump r]
  foreach line [split [read $fid] "\n"] {
    if {[regexp {^\s*parameter \\(\S+) } $line -> name]} {
      lappend names $name
    }
  }
  close $fid
  foreach name [lsort -unique $names] {
    setparam -unset $name t:$block
  }
}
