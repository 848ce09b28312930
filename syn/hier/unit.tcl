# Map one module of the elaborated design onto ASAP7 cells, with every
# module below it kept as a black box
yosys -import

set module $::env(SYN_MODULE)
set out $::env(SYN_OUT)

read_rtlil $::env(SYN_ELAB)
foreach lib $::env(SYN_LIBS) {
  read_liberty -lib -ignore_redef $lib
}
hierarchy -check -top $module
blackbox =A:blackbox %n =$module %d
opt_clean -purge

# Index widths
# A part-select at a computed index, such as gmat[(row*N+k)*2*GZ_W+:GZ_W],
# elaborates into a shifter over the whole vector with a 32-bit shift. The
# default passes leave many at that width, and techmap then builds shifters of
# several million muxes. A few rounds of full constant folding, width
# reduction and peephole rewrites first cut the shift to the bits it needs.
opt_expr -full
opt -nodffe -nosdff
wreduce
peepopt
opt -full
wreduce
peepopt
opt_clean

# Coarse and fine synthesis as in the OpenROAD flow
set map_args [list -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v]
synth -top $module -flatten -run :fine {*}$map_args

# Memories above 4,096 bits belong in the RAM wrappers, which map them onto
# macros, so any other one stops the run, as in the OpenROAD flow. An array
# with at least one read port per word is read in parallel, can only be built
# from flops and passes.
foreach memory [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if { $memory == "" } {
    continue
  }
  set cell [string range $memory [expr { [string first "/" $memory] + 1 }] end]
  set size [rtlil::get_param -uint $module $cell SIZE]
  set bits [expr { [rtlil::get_param -uint $module $cell WIDTH] * $size }]
  set parallel [expr { [rtlil::get_param -uint $module $cell RD_PORTS] >= $size }]
  if { $bits > 4096 && $parallel } {
    puts "unit.tcl: memory $memory of $bits bits is built from flops"
  } elseif { $bits > 4096 } {
    error "unit.tcl: memory $memory has $bits bits, above the 4,096 allowed outside the RAM wrappers"
  }
}

synth -top $module -run fine: {*}$map_args
chformal -remove
delete t:\$print
renames -wire
opt -purge

# Cell mapping
set lib_args {}
foreach lib $::env(SYN_LIBS) {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $::env(SYN_DONT_USE) {
  lappend dont_use_args -dont_use $cell
}
dfflibmap {*}$lib_args {*}$dont_use_args
opt
setundef -zero

set constr [open $out/$module.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$lib_args {*}$dont_use_args \
  -constr $out/$module.constr -D $::env(SYN_PERIOD)

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

tee -q -o $out/$module.stat stat {*}$lib_args
check -assert -mapped
write_verilog -noattr -noexpr -nohex -nodec $out/$module.v
