[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . dl_defs.vh dl_cmpl.v dl_cmpl_formal.sv
prep -flatten -top dl_cmpl_formal
memory_map
opt -fast

[files]
../../../rtl/dl_defs.vh
../../../rtl/dl_cmpl.v
dl_cmpl_formal.sv
