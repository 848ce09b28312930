# Hardened block dl_mf_row, with its 16 dl_mf_mac blocks
DL_UNIT = dl_mf_row
DL_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
