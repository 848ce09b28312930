# The dl_las_pool wrapper and its assumptions, with two job slots and 8-bit budgets
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . dl_defs.vh dl_las_pool.v dl_las_pool_formal.sv -G N_JOBS=2 -G BUDGET_W=8
prep -flatten -top dl_las_pool_formal
memory_map
opt -fast

[files]
../../../rtl/dl_defs.vh
../../../rtl/dl_las_pool.v
../dl_las_pool/dl_las_pool_formal.sv
