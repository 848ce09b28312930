# Hardened block dl_chan_ldl, the factorization and A rows of dl_chan
DL_UNIT = dl_chan_ldl
DL_BLOCK = 1
# The results of the MAC array reach the dot-product rounding with 239 ps to
# spare after synthesis, about what dl_chan_hscale had before it needed timing
# drive.
export GPL_TIMING_DRIVEN = 1
# At the platform's placement density of 0.55 global routing ended with 496
# overflows on M2 to M5 after 30 extra iterations, at 30% average use, so the
# cells are spread further.
export PLACE_DENSITY = 0.45
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
# After CTS the latest sink at WC lay 21.7 ps before the latest at BC and
# the latest at BC 10.1 ps before the latest at WC, and no sink was within the
# 10 ps port tolerance of both, so the trees are split further during CTS
# (clock_fanout.tcl).
export DL_CTS_FANOUT = 8
