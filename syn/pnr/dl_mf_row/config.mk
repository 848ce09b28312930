# Hardened block dl_mf_row, with its 16 dl_mf_mac blocks
DL_UNIT = dl_mf_row
DL_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
# MACs on an even grid with rows all round, where the macro placer left input
# buffers no room at the core edge (macro_grid.tcl)
export MACRO_PLACEMENT_TCL = $(DL_PNR_DIR)/macro_grid.tcl
# The 16 MAC blocks got a macro tree of three buffers that reached their
# clock pins at 412 ps at WC, while the flops of the row saw the clock up to
# 780 ps, and latency balancing inserted no delay buffer. A fanout limit of 4
# during CTS (clock_fanout.tcl) brought the skew from 368 to 269 ps.
export DL_CTS_FANOUT = 4
