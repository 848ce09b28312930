[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . dl_defs.vh dl_ram_1r1w.v dl_las_lane.v dl_las_tree.v dl_las_queue.v dl_las_engine.v dl_las_ctx_formal.sv
hierarchy -top dl_las_ctx_formal
cutpoint w:u_engine.root_candidate w:u_engine.root_cost
prep -flatten -top dl_las_ctx_formal
memory_map
opt -fast

[files]
../../../rtl/dl_defs.vh
../../../rtl/ram/dl_ram_1r1w.v
../../../rtl/dl_las_lane.v
../../../rtl/dl_las_tree.v
../../../rtl/dl_las_queue.v
../../../rtl/dl_las_engine.v
dl_las_ctx_formal.sv
