[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . dl_defs.vh dl_las_pool.v dl_las_pool_ref.v dl_las_pool_retime_size.sv dl_las_pool_retime.sv
prep -flatten -top dl_las_pool_retime
memory_map
opt -fast

[files]
../../../rtl/dl_defs.vh
../../../rtl/dl_las_pool.v
dl_las_pool_ref.v
dl_las_pool_retime_size.sv
dl_las_pool_retime.sv
