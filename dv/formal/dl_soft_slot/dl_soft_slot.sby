[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . dl_defs.vh dl_ram_1r1w.v dl_soft_coord.v dl_soft_fifo.v dl_soft.v dl_soft_slot_formal.sv
prep -flatten -top dl_soft_slot_formal
memory_map
opt -fast

[files]
../../../rtl/dl_defs.vh
../../../rtl/ram/dl_ram_1r1w.v
../../../rtl/dl_soft_coord.v
../../../rtl/dl_soft_fifo.v
../../../rtl/dl_soft.v
dl_soft_slot_formal.sv
