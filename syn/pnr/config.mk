# Layout of one Delos-MIMO unit at reduced size on ASAP7 (stock OpenROAD flow)

DL_PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Unit
# DL_UNIT comes from the environment (syn/pnr.mk), or from a block's own
# config.mk, which sets it before including this file. It is never passed on
# the make command line, because that would override the block configs in the
# flow's sub-makes.
DL_UNIT ?= dl_regs

DL_PARAMS_dl_regs = N_STREAMS 16 N_LAYERS 4 N_ENGINES 1
DL_PARAMS_dl_jobq = N_STREAMS 16 N_LAYERS 4 N_ENGINES 1
DL_PARAMS_dl_dma =
DL_PARAMS_dl_tile = N_LAYERS 4
DL_PARAMS_dl_tile_turns = N_LAYERS 4
DL_PARAMS_dl_tile_pack = N_LAYERS 4
DL_PARAMS_dl_chan = N_STREAMS 16 N_LAYERS 4 CHAN_MACS 8
DL_PARAMS_dl_mf = N_LAYERS 4 MF_ROWS 4
DL_PARAMS_dl_las = N_LAYERS 4 N_ENGINES 1 N_LANES 8
DL_PARAMS_dl_soft = N_LAYERS 4 N_LANES 8
DL_PARAMS_dl_cmpl =
DL_PARAMS_dl_mf_row = N_LAYERS 4 COLS 16
DL_PARAMS_dl_mf_gd_row = N_LAYERS 4
DL_PARAMS_dl_las_pool = N_ENGINES 1
DL_PARAMS_dl_chan_front = N_STREAMS 16 N_LAYERS 4 TAG_W 53
DL_PARAMS_dl_chan_ldl = N_LAYERS 4 TAG_W 53 SUM_W 62
DL_PARAMS_dl_chan_result = N_LAYERS 4

# Hardened submodules, each laid out first from <name>/config.mk
# A block can have blocks of its own (dl_mf_row), which syn/pnr.mk lays out
# before it.
DL_BLOCKS_dl_las = dl_las_lane dl_las_pool
DL_BLOCKS_dl_soft = dl_soft_coord
DL_BLOCKS_dl_mf = dl_mf_row dl_mf_gd_row dl_mf_result_layer
DL_BLOCKS_dl_mf_row = dl_mf_mac
DL_BLOCKS_dl_jobq = dl_jobq_cell
DL_BLOCKS_dl_dma = dl_dma_rd
DL_BLOCKS_dl_chan = dl_chan_front dl_chan_ldl dl_chan_result dl_chan_cmac
DL_BLOCKS_dl_chan_front = dl_chan_hscale
DL_BLOCKS_dl_chan_result = dl_chan_anorm
DL_BLOCKS_dl_tile = dl_tile_iq dl_tile_turns dl_tile_pack

export DESIGN_NAME = $(DL_UNIT)
export DESIGN_NICKNAME = $(if $(DL_BLOCK),delos_$(DL_UNIT),delos)
DL_PARAMS = $(DL_PARAMS_$(DL_UNIT))
export BLOCKS = $(DL_BLOCKS_$(DL_UNIT))

include $(DL_PNR_DIR)/../asap7/config.mk

# Hardened blocks
# The parent reads each block as the cell of its timing model, so the block's
# own source is left out. Slang would otherwise import the instance as a black
# box with every parameter and localparam of the source attached, which the
# cell does not have.
ifneq ($(BLOCKS),)
export VERILOG_FILES := $(filter-out $(foreach block,$(BLOCKS),%/rtl/$(block).v),$(VERILOG_FILES))
endif

# Corners
# A hardened block gets one timing model per corner. The flow's BLOCKS rules
# also add <block>_typ.lib to ADDITIONAL_LIBS for synthesis, which syn/pnr.mk
# copies from the WC model.
DL_BLOCK_RESULTS = $(foreach block,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(block)/$(FLOW_VARIANT)/$(block))
DL_MACRO_LIBS = $(foreach macro,$(DL_MACROS),$(DL_PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(DL_MACRO_LIBS) $(addsuffix _WC.lib,$(DL_BLOCK_RESULTS))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(DL_MACRO_LIBS) $(addsuffix _BC.lib,$(DL_BLOCK_RESULTS))

# RAMs
# Arrays of more than 256 bits go to register files here, where make synth
# keeps up to 4,096 bits as flops. At reduced size the bank and context RAMs of
# dl_mf, dl_las and dl_soft are 512 to 4,096 bits, and as flops they took
# 161,500 of the 190,000 cells of the dl_mf parent (a 512 x 8 context RAM is
# 21,548 cells of flops and muxes, or 12 register files of 102 um2).
export VERILOG_DEFINES += -D DL_RAM_FLOP_BITS=256

# Floorplan and placement
# A unit with many ports needs a longer die edge than its cells give at 40%,
# because the pins sit on the edge at the M4 and M5 track pitch (dl_regs has
# 3,692 ports and 3,432 pin positions at 40%).
# dl_cmpl has 3,267 pins, which at 35% needed a perimeter of 314 um on a die
# of 280 um (PPL-0024).
DL_UTIL_dl_regs = 30
DL_UTIL_dl_cmpl = 25
# dl_dma_rd has 1,350 pins, most of them the 512-bit read data in and out.
# At 40% its detailed routing grew to 12.1 GB with 13,539 violations left in
# the first pass, so its die is grown like that of dl_regs.
DL_UTIL_dl_dma_rd = 30
# dl_mf_row is 97% MAC blocks, so at 40% its die was 386 um wide and its clock
# tree 8 buffers deep. The MACs and the row are packed closer.
DL_UTIL_dl_mf_mac = 55
DL_UTIL_dl_mf_row = 65
# The dl_mf parent is 98% blocks and register files (330,645 of 337,293 um2),
# and at 40% its die came to 924 um a side for 49,000 cells, so it is packed
# like dl_mf_row.
DL_UTIL_dl_mf = 65
export CORE_UTILIZATION = $(or $(DL_UTIL_$(DL_UNIT)),40)
export MACRO_PLACE_HALO = 2 2
# The macro placer left gaps of a few micrometres between the register files
# and blocks of the dl_mf parent, and 13 cells there could not be placed
# (DPL-0036), so its macros keep 6 um halos and its pins stay off the edges
# beside them (macro_pins.tcl).
ifeq ($(DL_UNIT),dl_mf)
export MACRO_PLACE_HALO = 6 6
export PRE_IO_PLACEMENT_TCL = $(DL_PNR_DIR)/macro_pins.tcl
endif
# The macro placer found no balanced partition for the blocks and register
# files of the dl_soft parent (MPL-0045), so they are placed in bands
# (macro_bands.tcl).
ifeq ($(DL_UNIT),dl_soft)
export MACRO_PLACEMENT_TCL = $(DL_PNR_DIR)/macro_bands.tcl
endif

# Clock tree of parents
# CTS balances the clock pin of a hardened block by the block's internal clock
# latency, so the pin sees the clock early and the block's own flops see it
# with the parent's. The port timing takes the block's sinks at that later
# arrival (clock_insertion.tcl). Where blocks and register files spread over
# the die, the macro tree stops splitting at the default fanout limit of 15,
# so a limit of 4 during CTS (clock_fanout.tcl) and macro clusters of at most
# 10 um across keep it tight. In the dl_las parent the default clusters had
# put three lanes and the pool on one leaf buffer 171 um across. The macro
# placer also packed its 28 register files into one block with no rows
# between them, so detailed placement moved their leaf buffers up to 92 um
# away, and las_macros.tcl leaves rows beside every register file.
ifeq ($(DL_UNIT),dl_las)
export MACRO_PLACEMENT_TCL = $(DL_PNR_DIR)/las_macros.tcl
endif
DL_BLOCK_TREE_DESIGNS = dl_las dl_soft dl_jobq dl_tile dl_mf dl_chan dl_chan_front dl_chan_result
ifneq ($(filter $(DL_UNIT),$(DL_BLOCK_TREE_DESIGNS)),)
export DL_CTS_FANOUT = 4
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_max_diameter 10
endif

# Power grid
# Three levels of grid. A block without blocks of its own takes the platform's
# block grid, which ends in M5 pins, and routes no higher than M5. A block that
# holds such blocks (dl_mf_row) takes the platform's grid for a parent of
# blocks, which reaches them from M6 and ends in M6 pins, and routes no higher
# than M6. A unit whose blocks end in M6 reaches them from M7
# (syn/pnr/pdn_nested.tcl). A grid with rings between core and die needs
# about 2.2 um of the margin.
DL_NESTED = $(strip $(foreach block,$(BLOCKS),$(DL_BLOCKS_$(block))))
ifneq ($(DL_BLOCK),)
ifeq ($(BLOCKS),)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
else
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
export MAX_ROUTING_LAYER = M6
endif
else ifneq ($(DL_NESTED),)
export PDN_TCL = $(DL_PNR_DIR)/pdn_nested.tcl
endif
ifneq ($(BLOCKS),)
export CORE_MARGIN = 3
endif

# Timing-driven global placement takes most of the placement time on this
# machine and is not needed by units that leave hundreds of picoseconds of
# slack after synthesis. Repair after placement and CTS still runs.
export GPL_TIMING_DRIVEN ?= 0

# Port timing
# After CTS the ports are timed against the partition's own tree, with the
# maximum delays grown by the largest spread of the tree within one corner,
# widened by 5% (syn/asap7/constraints.sdc, syn/pnr/port_clock.tcl), and
# sign-off fails a routed tree beyond that. The minimum delays give up
# DL_PORT_TOLERANCE for a reference sink that is not quite the extreme at the
# other corner, or the measured offset where it is larger.
export DL_PORT_TOLERANCE = 10

# Hold repair
# Repair after CTS and global routing aims 10 ps beyond zero, because the
# parasitics extracted after routing differ from the estimates by a few
# picoseconds (dl_cmpl ended at -0.3 ps and dl_regs at -0.02 ps at BC when
# repair aimed at zero).
export HOLD_SLACK_MARGIN ?= 10
export PRE_CTS_TCL = $(DL_PNR_DIR)/port_clock.tcl
export PRE_GLOBAL_ROUTE_TCL = $(DL_PNR_DIR)/repair_hold.tcl
export TMPDIR = /tmp
