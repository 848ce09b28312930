# Layout of the units at reduced size (included from the top Makefile)

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/pnr
PNR_WORK = $(abspath $(BUILD))/pnr
PNR_CORES ?= 4
PNR_UNITS = dl_regs dl_cmpl dl_soft dl_dma dl_jobq dl_las dl_chan dl_tile dl_mf

# The flow on one design in the unit's folder $(PNR_WORK)/<unit>, where its
# results stay, so a stopped run resumes from the last finished stage
# $(1) unit, $(2) design, $(3) config
pnr_flow = DL_UNIT=$(2) $(MAKE) --no-print-directory -C $(PNR_WORK)/$(1) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(3) NUM_CORES=$(PNR_CORES)

# $(1) unit, $(2) design, $(3) config, $(4) nickname
pnr_signoff = $(call pnr_flow,$(1),$(2),$(3)) run RUN_SCRIPT=$(PNR_DIR)/signoff.tcl \
  RUN_LOG_NAME_STEM=signoff > /dev/null && \
  $(PYTHON) $(PNR_DIR)/signoff.py $(PNR_WORK)/$(1) $(4) $(2)

# Blocks of one design, from its config
# $(1) unit, $(2) design, $(3) config
pnr_blocks = $(call pnr_flow,$(1),$(2),$(3)) -s print-BLOCKS | sed -n 's/^BLOCKS: //p'

# Blocks first, then the unit. A block that misses sign-off does not stop the
# others or the unit, which are laid out against its abstract so that one run
# gives every figure, but the unit then fails. A block's own blocks come before it, and the
# flow looks for them under <block nickname>_<inner block>, which is linked to
# the one layout of the inner block in the unit's folder. The block rules of
# the flow write one timing model per corner but expect <block>_typ.lib, so
# the WC model is copied there with its time, which keeps a finished parent
# up to date when make pnr runs again.
define pnr_unit
	mkdir -p $(PNR_WORK)/$(1)/results/asap7
	rm -f $(PNR_WORK)/$(1)/signoff_*.txt
	order=""; \
	for block in $$($(call pnr_blocks,$(1),$(1),$(PNR_DIR)/config.mk)); do \
	  for inner in $$($(call pnr_blocks,$(1),$$block,$(PNR_DIR)/$$block/config.mk)); do \
	    order="$$order $$inner"; \
	    ln -sfn delos_$$inner $(PNR_WORK)/$(1)/results/asap7/delos_$${block}_$$inner; \
	  done; \
	  order="$$order $$block"; \
	done; \
	status=0; abstracts=1; \
	for block in $$(echo $$order | tr ' ' '\n' | awk '!seen[$$0]++'); do \
	  results=$(PNR_WORK)/$(1)/results/asap7/delos_$$block/base; \
	  if $(call pnr_flow,$(1),$$block,$(PNR_DIR)/$$block/config.mk) generate_abstract && \
	    cp -p $$results/$${block}_WC.lib $$results/$${block}_typ.lib; then \
	    $(call pnr_signoff,$(1),$$block,$(PNR_DIR)/$$block/config.mk,delos_$$block) || status=1; \
	  else \
	    echo "$$block: layout stopped before its abstract" > $(PNR_WORK)/$(1)/signoff_$$block.txt; \
	    status=1; abstracts=0; \
	  fi; \
	done; \
	if [ $$abstracts = 1 ] && $(call pnr_flow,$(1),$(1),$(PNR_DIR)/config.mk) finish; then \
	  $(call pnr_signoff,$(1),$(1),$(PNR_DIR)/config.mk,delos) || status=1; \
	else \
	  echo "$(1): layout stopped before sign-off" > $(PNR_WORK)/$(1)/signoff_$(1).txt; \
	  status=1; \
	fi; \
	exit $$status
endef

.PHONY: pnr pnr-synth $(addprefix pnr-,$(PNR_UNITS))

# Synthesis of every partition of one unit, inner blocks first, each with its
# cells, its port slacks against constraints.sdc and a pins model for its
# parent (syn/pnr/synth_partition.sh), without layout
pnr-synth:
	@test -n "$(UNIT)" || { echo "pnr-synth: set UNIT=<unit>"; exit 1; }
	mkdir -p $(PNR_WORK)/$(UNIT)/results/asap7
	@status=0; order=""; \
	for block in $$($(call pnr_blocks,$(UNIT),$(UNIT),$(PNR_DIR)/config.mk)); do \
	  for inner in $$($(call pnr_blocks,$(UNIT),$$block,$(PNR_DIR)/$$block/config.mk)); do \
	    order="$$order $$inner:$(PNR_DIR)/$$inner/config.mk"; \
	    ln -sfn delos_$$inner $(PNR_WORK)/$(UNIT)/results/asap7/delos_$${block}_$$inner; \
	  done; \
	  order="$$order $$block:$(PNR_DIR)/$$block/config.mk"; \
	done; \
	for entry in $$(echo $$order | tr ' ' '\n' | awk '!seen[$$0]++') $(UNIT):$(PNR_DIR)/config.mk; do \
	  bash $(PNR_DIR)/synth_partition.sh $(PNR_WORK)/$(UNIT) $${entry%%:*} $${entry#*:} $(PNR_CORES) || status=1; \
	done; exit $$status

# Every unit, then the gate-level checks of the reduced netlist, which a
# release passes with its layouts. UNIT= runs the layout of one unit alone.
pnr:
	@status=0; for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
	if [ -z "$(UNIT)" ]; then \
	  $(MAKE) --no-print-directory netlist-synth && \
	  $(MAKE) --no-print-directory netlist-sim && \
	  $(MAKE) --no-print-directory netlist-reset || { echo "netlist checks: FAIL"; status=1; }; \
	fi; \
	for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  cat $(PNR_WORK)/$$unit/signoff_*.txt 2>/dev/null || echo "$$unit: no sign-off figures"; done; \
	exit $$status

$(addprefix pnr-,$(PNR_UNITS)):
	$(call pnr_unit,$(patsubst pnr-%,%,$@))
