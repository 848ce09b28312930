# Hardened block dl_las_pool, the budget pool of dl_las
DL_UNIT = dl_las_pool
DL_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
