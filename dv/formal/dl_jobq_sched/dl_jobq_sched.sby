[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . dl_defs.vh dl_jobq_sched.v dl_jobq_sched_formal.sv
prep -flatten -top dl_jobq_sched_formal
memory_map
opt -fast

[files]
../../../rtl/dl_defs.vh
../../../rtl/dl_jobq_sched.v
dl_jobq_sched_formal.sv
