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

# Full size, bottom-up
# Yosys elaborates dl_top once and maps each unique module (per parameter
# set) on its own with the modules below it as black boxes. OpenSTA then
# times every module on its own netlist with its submodules as extracted
# timing models, and finally the top with its units as models.
SYN_TOP ?= dl_top
SYN_FULL = $(SYN_WORK)/$(SYN_TOP)
# Parallel runs from the memory each may take (about 3 GB at most for the
# largest module seen) and the processors, whichever allows fewer
SYN_JOB_KB ?= 3000000
SYN_JOBS ?= $(shell mem=$$(awk '/^MemTotal/ {print $$2}' /proc/meminfo); cpus=$$(nproc); \
  jobs=$$((mem / $(SYN_JOB_KB))); [ $$jobs -gt $$cpus ] && jobs=$$cpus; [ $$jobs -lt 1 ] && jobs=1; echo $$jobs)
SYN_PERIOD = 3000
SYN_SKIP ?=
SYN_MEM_KB ?=

SYN_RTL = $(filter-out +% %.vh %/ram/dl_ram_sp.v %/ram/dl_ram_1r1w.v,$(shell cat rtl/dl_full.f)) \
          $(SYN_DIR)/asap7/dl_ram_sp.v $(SYN_DIR)/asap7/dl_ram_1r1w.v
syn_flow_var = $$($(MAKE) -s --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) \
  DESIGN_NAME=dl_top print-$(1) | sed -n 's/^$(1): //p')
syn_modules = SYN_LIBS="$(call syn_flow_var,WC_LIB_FILES)" SYN_DONT_USE="$(call syn_flow_var,DONT_USE_CELLS)" \
  $(MAKE) --no-print-directory -f $(SYN_DIR)/hier/modules.mk SYN_DIR=$(SYN_DIR) WORK=$(SYN_FULL) \
  SYN_TOP=$(SYN_TOP) SYN_PERIOD=$(SYN_PERIOD) SYN_SDC=$(SYN_DIR)/asap7/constraints.sdc \
  SYN_SKIP="$(SYN_SKIP)" SYN_MEM_KB=$(SYN_MEM_KB)

.PHONY: synth synth-unit synth-module

# Every step is a file target, so a stopped run resumes, and an RTL change
# redoes only the modules whose elaborated text changed.
synth: $(SYN_FULL)/elab.il
	$(syn_modules) -j$(SYN_JOBS) netlists all
	cat $(SYN_FULL)/cells.txt $(SYN_FULL)/sta/summary.txt
	grep -qx 'timing met' $(SYN_FULL)/sta/summary.txt

$(SYN_FULL)/elab.il: $(SYN_RTL) rtl/dl_defs.vh $(SYN_DIR)/hier/elab.tcl
	mkdir -p $(SYN_FULL)/modules
	SYN_MACRO_LIBS="$(call syn_flow_var,ADDITIONAL_LIBS)" SYN_INCDIR=rtl SYN_RTL="$(SYN_RTL)" \
	  SYN_TOP=$(SYN_TOP) SYN_OUT=$(SYN_FULL) yosys -q -l $(SYN_FULL)/elab.log -c $(SYN_DIR)/hier/elab.tcl > /dev/null

# One module of $(SYN_FULL)/modules.txt, mapped and timed with everything
# below it, for example SYN_MODULE=dl_soft_coord
SYN_MODULE ?=
synth-module: $(SYN_FULL)/elab.il
	@grep -qx '$(SYN_MODULE)' $(SYN_FULL)/modules.txt || \
	  { echo "synth-module: set SYN_MODULE to a name in $(SYN_FULL)/modules.txt"; exit 1; }
	$(syn_modules) -j$(SYN_JOBS) $(SYN_FULL)/timing/$(SYN_MODULE)/model.lib
	cat $(SYN_FULL)/timing/$(SYN_MODULE)/summary.txt

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT=<module>"; exit 1; }
	$(call syn_run,$(SYN_UNIT_RUN),$(UNIT),$(PARAMS))
