# The dl_dma_wr wrapper and its assumptions by k-induction, without the W order property
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . dl_defs.vh dl_dma_pick.v dl_dma_cut.v dl_dma_wr.v dl_dma_cut_helpers.sv dl_dma_wr_formal.sv
prep -flatten -top dl_dma_wr_formal
chformal -remove c:*a_w_order
memory_map
opt -fast

[files]
../dl_dma_cut/dl_dma_cut_helpers.sv
../../../rtl/dl_defs.vh
../../../rtl/dl_dma_pick.v
../../../rtl/dl_dma_cut.v
../../../rtl/dl_dma_wr.v
../dl_dma_wr/dl_dma_wr_formal.sv
