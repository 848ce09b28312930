# Hardened block dl_chan_anorm
DL_UNIT = dl_chan_anorm
DL_BLOCK = 1
# The block met setup by only 0.5 ps after CTS, as dl_chan_hscale did before
# its routed wires took the rest, so the repair at CTS and after global
# routing aims 20 ps beyond zero, with timing-driven global placement.
export GPL_TIMING_DRIVEN = 1
export SETUP_SLACK_MARGIN = 20
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
