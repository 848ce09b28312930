# Hardened block dl_mf_row, with its 16 dl_mf_mac blocks
DL_UNIT = dl_mf_row
DL_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
# MACs on an even grid with rows all round, where the macro placer left input
# buffers no room at the core edge (macro_grid.tcl)
export MACRO_PLACEMENT_TCL = $(DL_PNR_DIR)/macro_grid.tcl
