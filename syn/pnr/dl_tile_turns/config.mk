# Hardened block dl_tile_turns, with its staging and SINR RAMs
DL_UNIT = dl_tile_turns
DL_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
export MACRO_PLACEMENT_TCL = $(DL_PNR_DIR)/macro_columns.tcl
# Clock pin at the middle of the bottom edge, other pins free (clock_pin.tcl)
export PRE_IO_PLACEMENT_TCL = $(DL_PNR_DIR)/clock_pin.tcl
# The RAM macros sit in columns over the whole die, and CTS gave their tree
# only two H-tree levels, so one buffer drove up to 15 macro clusters and the
# macro pins saw the clock from 443 to 719 ps at WC against 530 to 720 ps at
# the flops. A fanout limit of 4 during CTS splits both trees further and
# brings the skew at WC from 305 to 159 ps (clock_fanout.tcl).
export DL_CTS_FANOUT = 4
