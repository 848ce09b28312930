# Hardened block dl_chan_cmac
DL_UNIT = dl_chan_cmac
DL_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
