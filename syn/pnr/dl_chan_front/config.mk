# Hardened block dl_chan_front, the front stage of dl_chan, with its 16
# dl_chan_hscale blocks
DL_UNIT = dl_chan_front
DL_BLOCK = 1
# The H beat reaches the dl_chan_hscale blocks with 221 ps to spare after
# synthesis, the path that needed timing drive in dl_chan_hscale itself.
export GPL_TIMING_DRIVEN = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
# The macro placer left gaps of 4.4 um between hscale blocks, 0.4 um of rows
# between their halos, and the input buffers of the pins there and then the
# output and slew buffers that global placement put there could not be placed
# (DPL-0036). Halos of 6 um leave channels of at least 12 um, and the pins
# stay off the edges beside macros (macro_pins.tcl). With halos of 10 um the
# macro placer found no tiling on the die at 40% (MPL-0003), so the die is
# grown to 35%.
DL_UTIL_dl_chan_front = 35
export MACRO_PLACE_HALO = 6 6
export PRE_IO_PLACEMENT_TCL = $(DL_PNR_DIR)/macro_pins.tcl
# With the CTS settings of the other blocks the 16 hscale blocks and the
# register files saw the clock up to 521 ps apart at WC, the causes found in
# the dl_las parent, so the same tree settings are used (DL_BLOCK_TREE_DESIGNS
# in config.mk).
