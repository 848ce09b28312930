# Hardened block dl_jobq_cell, with its dl_jobq_admit, dl_jobq_ring and dl_jobq_slot
DL_UNIT = dl_jobq_cell
DL_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
