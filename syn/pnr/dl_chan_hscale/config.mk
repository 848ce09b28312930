# Hardened block dl_chan_hscale
DL_UNIT = dl_chan_hscale
DL_BLOCK = 1
# The scaling of one stream is a single stage behind the input budget of the
# ports, and left about 0 ps after global routing without timing drive, and
# 0.3 ps with it, so the repair at CTS and after global routing aims 20 ps
# beyond zero for the wires of detailed routing.
export GPL_TIMING_DRIVEN = 1
export SETUP_SLACK_MARGIN = 20
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
