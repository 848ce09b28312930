# Module netlists, module timing runs and the top timing run of the
# full-size build (make -f modules.mk -j N WORK=<run folder> SYN_DIR=... SYN_TOP=...)

MODULES := $(shell cat $(WORK)/modules.txt)
SUBMODULES := $(filter-out $(SYN_TOP),$(MODULES))
STA_RUN = sta -no_init -no_splash -exit
unsigned = sed -E 's/^( *(input|output|inout|wire)) signed /\1 /'
model_libs = $(foreach child,$(children_$(1)),$(WORK)/timing/$(child)/model.lib)
NETLISTS = $(MODULES:%=$(WORK)/modules/%.v)
MODELS = $(SUBMODULES:%=$(WORK)/timing/%/model.lib)

.PHONY: all netlists
all: $(WORK)/sta/summary.txt
netlists: $(NETLISTS)

# children_<module> lists the modules that <module> instances
include $(WORK)/hierarchy.mk
$(WORK)/hierarchy.mk: $(WORK)/hierarchy.txt
	awk '{ printf "children_%s :=", $$1; for (i = 2; i <= NF; i++) printf " %s", $$i; print "" }' $< > $@

# Module netlists
# Each depends on the module's own elaborated text, so an RTL change remaps
# only the modules whose text it changes. A change to unit.tcl takes effect
# once the netlists in modules/ are removed. SYN_SKIP holds name patterns
# (dl_chan_coef%) of modules not to be mapped in this run, which fails the
# run once everything else is done.
$(NETLISTS): $(WORK)/modules/%.v: $(WORK)/rtlil/%.il
	$(if $(filter $(SYN_SKIP),$*),@echo "$*: not mapped (SYN_SKIP)"; exit 1)
	$(if $(SYN_MEM_KB),ulimit -v $(SYN_MEM_KB) &&) SYN_MODULE=$* SYN_OUT=$(WORK)/modules SYN_ELAB=$(WORK)/elab.il \
	  yosys -q -l $(WORK)/modules/$*.log -c $(SYN_DIR)/hier/unit.tcl > /dev/null
	@grep -m1 'cells$$' $(WORK)/modules/$*.stat | awk '{print "$*:", $$1, "cells"}'

# Module timing runs
# Every module below the top is timed on its own netlist, with its
# submodules as their models, and leaves a model for its parent.
.SECONDEXPANSION:
$(MODELS): $(WORK)/timing/%/model.lib: $(WORK)/modules/%.v $$(call model_libs,$$*) $(SYN_DIR)/hier/model.tcl
	rm -rf $(@D) && mkdir -p $(@D)
	$(unsigned) $< > $(@D)/netlist.v
	STA_LIBS="$(SYN_LIBS) $(call model_libs,$*)" STA_NETLIST=$(@D)/netlist.v STA_TOP=$* \
	  STA_PERIOD=$(SYN_PERIOD) STA_REPORT_DIR=$(@D) $(STA_RUN) $(SYN_DIR)/hier/model.tcl > $(@D)/sta.log
	@grep -m1 "setup WNS" $(@D)/sta.log

# Top run
$(WORK)/sta/summary.txt: $(WORK)/modules/$(SYN_TOP).v $$(call model_libs,$(SYN_TOP)) \
                         $(WORK)/cells.txt $(SYN_DIR)/hier/sta.tcl $(SYN_SDC)
	rm -rf $(@D) && mkdir -p $(@D)
	$(unsigned) $< > $(@D)/netlist.v
	STA_LIBS="$(SYN_LIBS) $(call model_libs,$(SYN_TOP))" STA_NETLIST=$(@D)/netlist.v STA_TOP=$(SYN_TOP) \
	  STA_SDC=$(SYN_SDC) STA_WORK=$(WORK) STA_CELLS=$(WORK)/cells.txt STA_REPORT_DIR=$(@D) $(STA_RUN) $(SYN_DIR)/hier/sta.tcl > $(@D)/sta.log

# Cell counts
$(WORK)/netlist.v: $(NETLISTS)
	cat $^ | $(unsigned) > $@

$(WORK)/cells.txt: $(WORK)/netlist.v $(SYN_DIR)/hier/stat.tcl
	SYN_LIBS="$(SYN_LIBS)" SYN_NETLIST="$(NETLISTS)" SYN_TOP=$(SYN_TOP) SYN_OUT=$(WORK) \
	  yosys -q -l $(WORK)/stat.log -c $(SYN_DIR)/hier/stat.tcl > /dev/null
