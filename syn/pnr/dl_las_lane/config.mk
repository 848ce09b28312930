# Hardened block dl_las_lane
DL_UNIT = dl_las_lane
DL_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
