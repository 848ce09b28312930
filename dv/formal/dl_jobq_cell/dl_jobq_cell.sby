[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . dl_defs.vh dl_jobq_admit.v dl_jobq_ring.v dl_jobq_slot.v dl_jobq_cell.v dl_jobq_cell_formal.sv
prep -flatten -top dl_jobq_cell_formal
memory_map
opt -fast

[files]
../../../rtl/dl_defs.vh
../../../rtl/dl_jobq_admit.v
../../../rtl/dl_jobq_ring.v
../../../rtl/dl_jobq_slot.v
../../../rtl/dl_jobq_cell.v
dl_jobq_cell_formal.sv
