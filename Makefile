# Delos-MIMO build targets
BUILD ?= build
PYTHON ?= python3
export TMPDIR := /tmp

# Parallel steps follow the processors this make may use
NPROC := $(shell nproc 2>/dev/null || echo 1)
TEST_JOBS ?= $(shell echo $$(( $(NPROC) < 2 ? 1 : ($(NPROC) + 2) / 3 > 2 ? ($(NPROC) + 2) / 3 : 2 )))
MUTANT_JOBS ?= $(shell echo $$(( $(NPROC) < 2 ? 1 : ($(NPROC) + 1) / 3 > 2 ? ($(NPROC) + 1) / 3 : 2 )))
# On two processors or fewer the waived mutants are only located, because their runs decide nothing
MUTANT_OPTIONS ?= $(if $(filter 1 2,$(NPROC)),--skip-waived)
FORMAL_JOBS ?= $(shell echo $$(( $(NPROC) / 4 > 1 ? $(NPROC) / 4 : 1 )))
# make test builds with coverage instrumentation, and make coverage merges what it wrote
COVERAGE ?= 1

VERILATOR_LINT := verilator --lint-only -Wall --timing dv/lint/waivers.vlt
SLANG := slang --quiet -Wextra

.PHONY: all lint lint-full lint-reduced test elab elab-full elab-reduced ber cases mutants clean \
	capacity sharing isolation latency determinism perf formal coverage

all: lint test elab

lint: lint-full lint-reduced

lint-full:
	$(VERILATOR_LINT) -f rtl/dl_full.f --top-module dl_top
	$(SLANG) -f rtl/dl_full.f --top dl_top

lint-reduced:
	$(VERILATOR_LINT) -f rtl/dl_reduced.f --top-module dl_top_reduced
	$(SLANG) -f rtl/dl_reduced.f --top dl_top_reduced

test:
	$(PYTHON) dv/run_suite.py --build $(BUILD) --jobs $(TEST_JOBS) $(if $(filter 1,$(COVERAGE)),--coverage)

elab: elab-full elab-reduced

elab-full:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/full.log -c syn/elab.tcl -- rtl/dl_full.f dl_top

elab-reduced:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/reduced.log -c syn/elab.tcl -- rtl/dl_reduced.f dl_top_reduced

# Accuracy against the double-precision model (outside CI, several minutes)
ber:
	$(PYTHON) dv/model/ber.py

# Regenerate the committed test cases
cases:
	$(PYTHON) dv/model/mkcases.py
	$(PYTHON) dv/model/mkerrors.py
	$(PYTHON) dv/model/mktiming.py
	$(PYTHON) dv/tb/jobq_cases.py
	$(PYTHON) dv/tb/tb_cases.py

# Random traffic on ten seeds beyond those of make test at full size, forty more at short memory
# latency in the reduced build, and the reduced error and abort cases at five memory timings on
# four seeds (outside CI)
random:
	BUILD_DIR=$(abspath $(BUILD))/random bash dv/tb/run_random.sh 101 102 103 104 105 106 107 108 109 110
	BUILD_DIR=$(abspath $(BUILD))/random_short bash dv/tb/run_random.sh --short --size reduced $$(seq 301 340)
	BUILD_DIR=$(abspath $(BUILD))/random_short REUSE_BUILD=1 bash dv/tb/run_timing.sh lat4,lat20,lat60,press,press0 1 2 3 4

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) $(MUTANT_OPTIONS)

# SymbiYosys proofs, one folder per proof under dv/formal
formal:
	BUILD_DIR=$(BUILD)/formal JOBS=$(FORMAL_JOBS) bash dv/formal/run_formal.sh

# Line, branch and cover-point coverage of the last make test, which must have run with COVERAGE=1
coverage:
	BUILD=$(abspath $(BUILD)) PYTHON=$(PYTHON) bash dv/coverage/run_coverage.sh

# Capacity, sharing, isolation, latency and determinism at full size (outside CI, long)
PERF_RUN := BUILD_DIR=$(BUILD)/perf PYTHON=$(PYTHON) bash dv/tb/run_perf.sh full
capacity:
	$(PERF_RUN) capacity capacity_noise capacity_wlat300
sharing:
	$(PERF_RUN) sharing_equal sharing_mixed sharing_noise
isolation:
	$(PERF_RUN) isolation
latency:
	$(PERF_RUN) latency_backlog latency_eight
determinism:
	$(PERF_RUN) determinism
perf:
	$(PERF_RUN)

clean:
	rm -rf $(BUILD)

# ASAP7 synthesis and timing: make synth, make synth-unit UNIT=... PARAMS=...
include syn/synth.mk
include syn/pnr.mk
include syn/netlist.mk
