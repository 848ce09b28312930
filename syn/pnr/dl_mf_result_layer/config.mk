# Hardened block dl_mf_result_layer
DL_UNIT = dl_mf_result_layer
DL_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
