# Hardened block dl_soft_coord
DL_UNIT = dl_soft_coord
DL_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
