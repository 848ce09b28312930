# Hardened block dl_tile_turns, with its staging and SINR RAMs
DL_UNIT = dl_tile_turns
DL_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
export MACRO_PLACEMENT_TCL = $(DL_PNR_DIR)/macro_columns.tcl
# Clock pin at the middle of the bottom edge, other pins free (clock_pin.tcl)
export PRE_IO_PLACEMENT_TCL = $(DL_PNR_DIR)/clock_pin.tcl
