[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . dl_defs.vh dl_dma_cut.v dl_dma_cut_formal.sv
prep -flatten -top dl_dma_cut_formal
memory_map
opt -fast

[files]
../../../rtl/dl_defs.vh
../../../rtl/dl_dma_cut.v
dl_dma_cut_formal.sv
