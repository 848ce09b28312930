# Hardened block dl_mf_gd_row
DL_UNIT = dl_mf_gd_row
DL_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
