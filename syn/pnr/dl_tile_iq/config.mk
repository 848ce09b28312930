# Hardened block dl_tile_iq, with its IQ slot and H store RAMs
DL_UNIT = dl_tile_iq
DL_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
export MACRO_PLACEMENT_TCL = $(DL_PNR_DIR)/macro_columns.tcl
# Clock pin at the middle of the bottom edge (tile_pins.tcl)
export PRE_IO_PLACEMENT_TCL = $(DL_PNR_DIR)/tile_pins.tcl
