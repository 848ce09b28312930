# Hardened block dl_mf_mac
DL_UNIT = dl_mf_mac
DL_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
