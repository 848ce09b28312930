# Delos-MIMO on ASAP7, for the stock OpenROAD flow (make -f $FLOW_HOME/Makefile DESIGN_CONFIG=...)

DL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
DL_REPO := $(abspath $(DL_SYN_DIR)/../..)

export PLATFORM = asap7

# Design under test
# DESIGN_NAME picks the top: dl_top_reduced by default, dl_top for the full
# size, or any single module for a unit run. DL_PARAMS holds its parameter
# overrides as name/value pairs, for example "N_LANES 8 N_LAYERS 4".
export DESIGN_NAME ?= dl_top_reduced
export DESIGN_NICKNAME ?= delos_mimo
DL_PARAMS ?=
export VERILOG_TOP_PARAMS = $(DL_PARAMS)

# Sources
# The RTL RAM wrappers are replaced by the macro-mapped views next to this file.
export VERILOG_FILES = $(sort $(wildcard $(DL_REPO)/rtl/*.v)) \
                       $(DL_SYN_DIR)/dl_ram_sp.v \
                       $(DL_SYN_DIR)/dl_ram_1r1w.v
export VERILOG_INCLUDE_DIRS = $(DL_REPO)/rtl
export SDC_FILE = $(DL_SYN_DIR)/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
# The macros come with a single Liberty view, which serves both corners.
DL_PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
DL_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
            fakeram7_64x256 fakeram7_256x32 fakeram_256x64 fakeram_256x128 \
            fakeram7_256x256 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(DL_MACROS),$(DL_PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DL_MACROS),$(DL_PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
