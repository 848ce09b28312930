# Hardened block dl_tile_turns, with its staging and SINR RAMs
DL_UNIT = dl_tile_turns
DL_BLOCK = 1
# Seven rows of macros at 40% left gaps of 5.3 um between them, through which
# every horizontal wire across a column had to pass, and global routing still
# reported 19,878 congested gcells after 10 of its extra iterations. Five rows
# on a die at 30% leave gaps of about 31 um (macro_columns.tcl).
DL_UTIL_dl_tile_turns = 30
export DL_MACRO_ROWS = 5
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
export MACRO_PLACEMENT_TCL = $(DL_PNR_DIR)/macro_columns.tcl
# Clock pin at the middle of the bottom edge, other pins free (clock_pin.tcl)
export PRE_IO_PLACEMENT_TCL = $(DL_PNR_DIR)/clock_pin.tcl
# The RAM macros sit in columns over the whole die, and CTS gave their tree
# only two H-tree levels, so one buffer drove up to 15 macro clusters and the
# macro pins saw the clock from 443 to 719 ps at WC against 530 to 720 ps at
# the flops. A fanout limit of 4 during CTS splits both trees further
# (clock_fanout.tcl). It brought the skew at WC from 305 to 159 ps on the die
# at 40%, and from 268 to 191 ps on this one.
export DL_CTS_FANOUT = 4
