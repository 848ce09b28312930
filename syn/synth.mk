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

# Full size, one Yosys run per unique module
# Yosys elaborates dl_top once, each unique module (per parameter set) is then
# mapped on its own with the modules below it as black boxes, and OpenSTA
# times the assembled hierarchical netlist.
SYN_TOP ?= dl_top
SYN_FULL = $(SYN_WORK)/$(SYN_TOP)
SYN_JOBS ?= 4
SYN_PERIOD = 3000
SYN_RTL = $(filter-out +% %.vh %/ram/dl_ram_sp.v %/ram/dl_ram_1r1w.v,$(shell cat rtl/dl_full.f)) \
          $(SYN_DIR)/asap7/dl_ram_sp.v $(SYN_DIR)/asap7/dl_ram_1r1w.v
syn_flow_var = $$($(MAKE) -s --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) \
  DESIGN_NAME=dl_top print-$(1) | sed -n 's/^$(1): //p')

.PHONY: synth synth-unit synth-modules synth-module-sta

# Every step below is a file target, so a stopped run picks up where it left
# off. The module netlists depend only on the elaborated design.
synth: $(SYN_FULL)/netlist.v
	SYN_LIBS="$(call syn_flow_var,WC_LIB_FILES)" SYN_NETLIST=$(SYN_FULL)/netlist.v SYN_TOP=$(SYN_TOP) \
	  SYN_OUT=$(SYN_FULL) yosys -q -l $(SYN_FULL)/stat.log -c $(SYN_DIR)/hier/stat.tcl > /dev/null
	rm -rf $(SYN_FULL)/sta && mkdir -p $(SYN_FULL)/sta
	STA_LIBS="$(call syn_flow_var,WC_LIB_FILES)" STA_NETLIST=$(SYN_FULL)/netlist.v STA_TOP=$(SYN_TOP) \
	  STA_SDC=$(SYN_DIR)/asap7/constraints.sdc STA_REPORT_DIR=$(SYN_FULL)/sta \
	  sta -no_init -no_splash -exit $(SYN_DIR)/hier/sta.tcl > $(SYN_FULL)/sta.log; \
	  status=$$?; cat $(SYN_FULL)/cells.txt $(SYN_FULL)/sta/summary.txt; exit $$status

$(SYN_FULL)/elab.il: $(SYN_RTL) rtl/dl_defs.vh $(SYN_DIR)/hier/elab.tcl
	rm -rf $(SYN_FULL) && mkdir -p $(SYN_FULL)/modules
	SYN_MACRO_LIBS="$(call syn_flow_var,ADDITIONAL_LIBS)" SYN_INCDIR=rtl SYN_RTL="$(SYN_RTL)" \
	  SYN_TOP=$(SYN_TOP) SYN_OUT=$(SYN_FULL) yosys -q -l $(SYN_FULL)/elab.log -c $(SYN_DIR)/hier/elab.tcl > /dev/null

synth-modules: $(SYN_FULL)/elab.il
	SYN_LIBS="$(call syn_flow_var,WC_LIB_FILES)" SYN_DONT_USE="$(call syn_flow_var,DONT_USE_CELLS)" \
	  SYN_PERIOD=$(SYN_PERIOD) $(MAKE) --no-print-directory -j$(SYN_JOBS) -f $(SYN_DIR)/hier/modules.mk \
	  SYN_DIR=$(SYN_DIR) OUT=$(SYN_FULL)/modules MODULES="$$(cat $(SYN_FULL)/modules.txt)"

# OpenSTA does not read signed port and wire declarations, which mean
# nothing in a gate netlist anyway.
$(SYN_FULL)/netlist.v: synth-modules
	cd $(SYN_FULL) && for module in $$(cat modules.txt); do cat modules/$$module.v; done | \
	  sed -E 's/^( *(input|output|inout|wire)) signed /\1 /' > netlist.v.tmp
	mv $(SYN_FULL)/netlist.v.tmp $(SYN_FULL)/netlist.v

# One unit of the full-size netlist, timed from the module netlists built so
# far with its own ports under the port budgets of constraints.sdc.
# SYN_MODULE is a name from $(SYN_FULL)/modules.txt, for example dl_soft_coord.
# Modules in SYN_MODELS are replaced by their extracted timing models, which
# keeps a unit with many copies of one module small enough for OpenSTA.
SYN_MODELS ?=
SYN_MODULE_STA = $(SYN_FULL)/sta-$(SYN_MODULE)
syn_unsigned = sed -E 's/^( *(input|output|inout|wire)) signed /\1 /'

synth-module-sta:
	@grep -qx '$(SYN_MODULE)' $(SYN_FULL)/modules.txt || { echo "synth-module-sta: set SYN_MODULE to a name in $(SYN_FULL)/modules.txt"; exit 1; }
	rm -rf $(SYN_MODULE_STA) && mkdir -p $(SYN_MODULE_STA)
	for model in $(SYN_MODELS); do \
	  $(syn_unsigned) $(SYN_FULL)/modules/$$model.v > $(SYN_MODULE_STA)/$$model.v && \
	  STA_LIBS="$(call syn_flow_var,WC_LIB_FILES)" STA_NETLIST=$(SYN_MODULE_STA)/$$model.v STA_TOP=$$model \
	    STA_PERIOD=$(SYN_PERIOD) STA_MODEL=$(SYN_MODULE_STA)/$$model.lib \
	    sta -no_init -no_splash -exit $(SYN_DIR)/hier/model.tcl > $(SYN_MODULE_STA)/$$model.log || exit 1; \
	done
	cat $(filter-out $(patsubst %,$(SYN_FULL)/modules/%.v,$(SYN_MODELS)),$(wildcard $(SYN_FULL)/modules/*.v)) | \
	  $(syn_unsigned) > $(SYN_MODULE_STA)/netlist.v
	STA_LIBS="$(call syn_flow_var,WC_LIB_FILES) $(patsubst %,$(SYN_MODULE_STA)/%.lib,$(SYN_MODELS))" \
	  STA_NETLIST=$(SYN_MODULE_STA)/netlist.v STA_TOP=$(SYN_MODULE) STA_SDC=$(SYN_DIR)/asap7/constraints.sdc \
	  STA_REPORT_DIR=$(SYN_MODULE_STA) sta -no_init -no_splash -exit $(SYN_DIR)/hier/sta.tcl > $(SYN_MODULE_STA)/sta.log; \
	  status=$$?; cat $(SYN_MODULE_STA)/summary.txt; exit $$status

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT=<module>"; exit 1; }
	$(call syn_run,$(SYN_UNIT_RUN),$(UNIT),$(PARAMS))
