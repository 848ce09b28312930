# Hardened block dl_mf_result_layer
DL_UNIT = dl_mf_result_layer
DL_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
# Timing-driven global placement, because without it the routed block missed
# setup at WC by 5.8 ps
export GPL_TIMING_DRIVEN = 1
