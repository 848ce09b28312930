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
# CTS splits both trees further (clock_fanout.tcl). On the die at 40% a limit
# of 8 brought the skew at WC from 235 to 144 ps. On this die a limit of 6
# gives 194 ps. Limits of 4 and 5 gave 150 ps, but the earliest sink at WC
# then lay 13 ps after the earliest at BC, beyond the port tolerance, and 8
# gave 245 ps.
export DL_CTS_FANOUT = 6
