[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . dl_defs.vh dl_ram_1r1w.v dl_ram_sp.v dl_chan.v dl_chan_ainv.v dl_chan_anorm.v dl_chan_array.v dl_chan_cmac.v dl_chan_coef.v dl_chan_dotsum.v dl_chan_factor.v dl_chan_front.v dl_chan_gentry.v dl_chan_gram.v dl_chan_hscale.v dl_chan_lambda.v dl_chan_layer.v dl_chan_ldl.v dl_chan_log2.v dl_chan_lscale.v dl_chan_post.v dl_chan_result.v dl_chan_scaler.v dl_chan_slots.v dl_chan_wstore.v dl_sum_tree.v dl_recip.v dl_chan_slots_formal.sv
prep -flatten -top dl_chan_slots_formal
memory_map
opt -fast

[files]
../../../rtl/dl_defs.vh
../../../rtl/ram/dl_ram_1r1w.v
../../../rtl/ram/dl_ram_sp.v
../../../rtl/dl_chan.v
../../../rtl/dl_chan_ainv.v
../../../rtl/dl_chan_anorm.v
../../../rtl/dl_chan_array.v
../../../rtl/dl_chan_cmac.v
../../../rtl/dl_chan_coef.v
../../../rtl/dl_chan_dotsum.v
../../../rtl/dl_chan_factor.v
../../../rtl/dl_chan_front.v
../../../rtl/dl_chan_gentry.v
../../../rtl/dl_chan_gram.v
../../../rtl/dl_chan_hscale.v
../../../rtl/dl_chan_lambda.v
../../../rtl/dl_chan_layer.v
../../../rtl/dl_chan_ldl.v
../../../rtl/dl_chan_log2.v
../../../rtl/dl_chan_lscale.v
../../../rtl/dl_chan_post.v
../../../rtl/dl_chan_result.v
../../../rtl/dl_chan_scaler.v
../../../rtl/dl_chan_slots.v
../../../rtl/dl_chan_wstore.v
../../../rtl/dl_sum_tree.v
../../../rtl/dl_recip.v
dl_chan_slots_formal.sv
