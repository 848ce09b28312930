# Hardened block dl_tile_iq, with its IQ slot and H store RAMs
DL_UNIT = dl_tile_iq
DL_BLOCK = 1
# Eight rows of macros at 40% left gaps of 5.3 um between them, through which
# every horizontal wire across a column had to pass, and global routing did
# not clear its overflow. Six rows on a die at 30% leave gaps of about 27 um
# (macro_columns.tcl).
DL_UTIL_dl_tile_iq = 30
export DL_MACRO_ROWS = 6
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
export MACRO_PLACEMENT_TCL = $(DL_PNR_DIR)/macro_columns.tcl
# Clock pin at the middle of the bottom edge (tile_pins.tcl)
export PRE_IO_PLACEMENT_TCL = $(DL_PNR_DIR)/tile_pins.tcl
# The IQ and H store RAMs sit in columns over the whole die, and CTS gave
# their tree so few H-tree levels that its macro pins saw the clock from 532
# to 736 ps at WC against 556 to 706 ps at the flops. A fanout limit during
# CTS splits both trees further (clock_fanout.tcl). A limit of 8 brings the
# skew at WC from 235 to 144 ps. A limit of 3 to 6 gave 120 to 144 ps, but
# the earliest sink at WC then lay 12 to 14 ps after the earliest at BC,
# beyond the port tolerance.
export DL_CTS_FANOUT = 8
