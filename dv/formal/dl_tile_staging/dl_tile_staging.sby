[options]
mode bmc
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D STAGING -I . dl_defs.vh dl_ram_stub.v dl_tile_turns.v dl_tile_turns_formal.sv
prep -flatten -top dl_tile_turns_formal
memory_map
opt -fast

[files]
../../../rtl/dl_defs.vh
../../../rtl/dl_tile_turns.v
../dl_tile_turns/dl_ram_stub.v
../dl_tile_turns/dl_tile_turns_formal.sv
