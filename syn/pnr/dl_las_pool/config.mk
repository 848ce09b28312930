# Hardened block dl_las_pool, the budget pool of dl_las
DL_UNIT = dl_las_pool
DL_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
# Before its query was registered the block ended within 2 ps of the clock
# after CTS and lost 8.6 ps more to the routed wires, so the repair at CTS and
# after global routing aims 20 ps beyond zero, with timing-driven global
# placement. Both stay, because they cost about a minute here.
export GPL_TIMING_DRIVEN = 1
export SETUP_SLACK_MARGIN = 20
