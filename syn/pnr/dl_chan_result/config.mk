# Hardened block dl_chan_result, the result stage of dl_chan, with its 4
# dl_chan_anorm blocks
DL_UNIT = dl_chan_result
DL_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
