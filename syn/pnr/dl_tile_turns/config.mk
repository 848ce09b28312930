# Hardened block dl_tile_turns, with its staging and SINR RAMs
DL_UNIT = dl_tile_turns
DL_BLOCK = 1
# Seven rows of macros at 40% left gaps of 5.3 um between them, and global
# routing still reported 19,878 congested gcells after 10 of its extra
# iterations. Most of the overflow lay at the pin edges of the macros, where
# the two columns of a pair face their shared channel. Five rows on a die at
# 30% left 3,503 after 10 iterations, and with a 15.12 um channel six rows
# left 1,180. Five rows at 25% with a 14 um channel left 7 after 10
# iterations (macro_columns.tcl).
DL_UTIL_dl_tile_turns = 25
export DL_MACRO_ROWS = 5
export DL_MACRO_CHANNEL = 14.0
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
export MACRO_PLACEMENT_TCL = $(DL_PNR_DIR)/macro_columns.tcl
# Clock pin at the middle of the bottom edge, other pins free (clock_pin.tcl)
export PRE_IO_PLACEMENT_TCL = $(DL_PNR_DIR)/clock_pin.tcl
# The RAM macros sit in columns over the whole die, and CTS gave their tree
# only two H-tree levels, so one buffer drove up to 15 macro clusters and the
# macro pins saw the clock from 443 to 719 ps at WC against 530 to 720 ps at
# the flops. A fanout limit of 4 during CTS splits both trees further
# (clock_fanout.tcl). It brought the skew at WC from 305 to 159 ps on the die
# at 40%, and gives 206 ps on this one.
export DL_CTS_FANOUT = 4
