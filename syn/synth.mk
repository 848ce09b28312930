# ASAP7 synthesis and timing (included from the top Makefile)

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYN_CONFIG = $(SYN_DIR)/asap7/config.mk
SYN_STA = $(SYN_DIR)/sta.tcl
SYN_WORK = $(abspath $(BUILD))/synth
SYN_CORES ?= 3

UNIT ?=
PARAMS ?=

syn_empty :=
syn_space := $(syn_empty) $(syn_empty)
SYN_UNIT_RUN = $(UNIT)$(if $(strip $(PARAMS)),-$(subst $(syn_space),-,$(strip $(PARAMS))))

# Synthesize one top in $(SYN_WORK)/<run> and time it at WC
# $(1) run folder, $(2) top module, $(3) parameter overrides
define syn_run
	mkdir -p $(SYN_WORK)/$(1)
	$(MAKE) -C $(SYN_WORK)/$(1) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) \
	  DESIGN_NAME=$(2) DL_PARAMS="$(3)" NUM_CORES=$(SYN_CORES) synth
	cd $(SYN_WORK)/$(1) && rm -rf sta && \
	  STA_LIBS="$$($(MAKE) -s --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(SYN_CONFIG) DESIGN_NAME=$(2) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  STA_NETLIST=results/asap7/delos_mimo/base/1_2_yosys.v \
	  STA_SDC=results/asap7/delos_mimo/base/1_2_yosys.sdc \
	  STA_TOP=$(2) STA_REPORT_DIR=$(SYN_WORK)/$(1)/sta \
	  sta -no_init -no_splash -exit $(SYN_STA) > $(SYN_WORK)/$(1)/sta.log; \
	  status=$$?; \
	  grep -m1 ' cells$$' reports/asap7/delos_mimo/base/synth_stat.txt | awk '{print "cells", $$1}' >> sta/summary.txt; \
	  cat sta/summary.txt; exit $$status
endef

.PHONY: synth synth-unit

synth:
	$(call syn_run,dl_top,dl_top,)

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT=<module>"; exit 1; }
	$(call syn_run,$(SYN_UNIT_RUN),$(UNIT),$(PARAMS))
