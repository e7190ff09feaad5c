# ============================================================================
# config.mk : OpenROAD flow configuration for cmx_top on ASAP7
# ============================================================================
CMX_ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
CMX_DIM       ?= 32
CMX_TOP       ?= cmx_top
CMX_HIER      ?= 0
CMX_BLOCK     ?=
CMX_FILE_LIST ?= rtl/cmx.f

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# A unit run takes the parameters that cmx_top gives the unit at CMX_DIM.
# A block config sets CMX_BLOCK and is run by the flow below its parent, so
# CMX_TOP still names the parent there. The vector unit configuration sets
# the file list, the nickname and the unit parameters before it includes
# this file.
export PLATFORM      = asap7
CMX_SOURCES         := $(addprefix $(CMX_ROOT)/,$(shell cat $(CMX_ROOT)/$(CMX_FILE_LIST)))
export VERILOG_FILES = $(CMX_SOURCES)
export SDC_FILE      = $(CMX_ROOT)/syn/constraint.sdc

cmx_unit_params ?= $(if $(filter cmx_rd_mux,$(1)),NumReq 2 MaxOutstanding cmx_pkg::cmx_cfg($(CMX_DIM)).rd_outstanding,Cfg cmx_pkg::cmx_cfg($(CMX_DIM)))

ifeq ($(CMX_TOP),cmx_top)
CMX_NICKNAME             ?= cmx_dim$(CMX_DIM)$(if $(filter 1,$(CMX_HIER)),_hier)
export VERILOG_TOP_PARAMS = Dim $(CMX_DIM)
else
CMX_NICKNAME             ?= $(CMX_TOP)_dim$(CMX_DIM)
endif

ifeq ($(CMX_BLOCK),)
export DESIGN_NAME        = $(CMX_TOP)
export DESIGN_NICKNAME    = $(CMX_NICKNAME)
ifneq ($(CMX_TOP),cmx_top)
export VERILOG_TOP_PARAMS = $(call cmx_unit_params,$(CMX_TOP))
endif
else
export DESIGN_NAME        = $(CMX_BLOCK)
export DESIGN_NICKNAME    = $(CMX_NICKNAME)_$(CMX_BLOCK)
export VERILOG_TOP_PARAMS = $(call cmx_unit_params,$(CMX_BLOCK))
endif

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# The slang front end gives every instance its own module, so a kept
# hierarchy would still map 1,024 PEs one by one. The hierarchical run leaves
# cmx_pe and cmx_post_lane as black boxes, each is mapped once in a unit run,
# and the three netlists are linked for timing. Every other module is kept,
# because the size estimate behind SYNTH_MINIMUM_KEEP_SIZE stops on a black
# box.
ifeq ($(CMX_HIER),1)
export SYNTH_HIERARCHICAL      = 1
export SYNTH_BLACKBOXES        = cmx_pe cmx_post_lane
export SYNTH_MINIMUM_KEEP_SIZE =
endif

# ----------------------------------------------------------------------------
# Memories
# ----------------------------------------------------------------------------
# cmx_ram_1r1w places register-file macros for every array past 4,096 bits:
# the status table (two fakeregfile_64x64) and the B row FIFO at Dim 32 (six
# fakeregfile_32x46). The synthesis front end takes each macro named in
# ADDITIONAL_LIBS as a black box and ignores its simulation model. The
# operand slots of cmx_stage_a (32,768 bits at Dim 32) are byte shift
# registers, which synthesis does not infer as a memory. The limit stops
# synthesis if a larger inferred array falls back to flops.
export ADDITIONAL_LEFS       = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
                               $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                               $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS       = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
                               $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                               $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO      = 2 2
export GDS_ALLOW_EMPTY       = fake.*
export SYNTH_MEMORY_MAX_BITS = 32768

# ----------------------------------------------------------------------------
# Hardened blocks
# ----------------------------------------------------------------------------
# The array, the post-processing stage and the statistics and output stages
# of the vector unit place their repeated unit as a macro. A block stays
# below M6, where its parent runs the power stripes that reach the block
# pins.
#
# CTS of both parents keeps the clock insertion delay inside their blocks.
# Without it the PE clock pins of cmx_pe_array arrive about 500 ps after
# the registers that drive them, which fails hold on flush, and the lane
# inputs of cmx_post fail hold by more than hold repair can buffer.
#
# Hold repair of cmx_post keeps 35 ps of margin, because detailed routing
# can take up to 29 ps of BC hold slack at the lane inputs after a repair
# to zero, and a margin of 40 ps or more runs into the repair buffer limit.
# The two lane parents of the vector unit have the same structure and keep
# the same margin.
#
# Slew repair of cmx_pe_array and cmx_post aims 20% below the library
# limit, because the hold buffers and detailed routes after the last repair
# add more than 10% to the slew of the nets that fan out across the unit to
# its hardened blocks.
#
# The parent is read without the RTL of its block, so slang elaborates the
# instances against the liberty cell of the block. The cell has no Cfg
# parameter, and the override is let through as a warning. With the RTL
# read, slang keeps every parameter of the black box, and Yosys stops on
# them.
ifeq ($(CMX_BLOCK),)
CMX_BLOCKS_cmx_pe_array       = cmx_pe
CMX_BLOCKS_cmx_post           = cmx_post_lane
CMX_BLOCKS_cmx_vec_stats      = cmx_vec_stats_lane
CMX_BLOCKS_cmx_vec_out        = cmx_vec_out_lane
CMX_HOLD_MARGIN_cmx_post      = 35
CMX_HOLD_MARGIN_cmx_vec_stats = 35
CMX_HOLD_MARGIN_cmx_vec_out   = 35
CMX_SLEW_MARGIN_cmx_pe_array  = 20
CMX_SLEW_MARGIN_cmx_post      = 20
ifneq ($(CMX_BLOCKS_$(CMX_TOP)),)
export BLOCKS            = $(CMX_BLOCKS_$(CMX_TOP))
export VERILOG_FILES     = $(filter-out $(addprefix %/,$(addsuffix .sv,$(BLOCKS))),$(CMX_SOURCES))
export SYNTH_SLANG_ARGS  = -Wno-undefined-param-override
export PDN_TCL           = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
export CTS_ARGS          = -sink_clustering_enable -repair_clock_nets
ifneq ($(CMX_HOLD_MARGIN_$(CMX_TOP)),)
export HOLD_SLACK_MARGIN = $(CMX_HOLD_MARGIN_$(CMX_TOP))
endif
ifneq ($(CMX_SLEW_MARGIN_$(CMX_TOP)),)
export SLEW_MARGIN       = $(CMX_SLEW_MARGIN_$(CMX_TOP))
endif
export GDS_ALLOW_EMPTY  := $(if $(GDS_ALLOW_EMPTY),$(GDS_ALLOW_EMPTY)|)$(strip $(BLOCKS))
endif
else
export PDN_TCL           = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif

# The PE blocks of the array are placed as a grid at a fixed pitch, with
# every block pin on the side of the neighbour it connects to. The pitch in
# cmx_pe_array_grid.tcl is the block size plus the channels, so the two die
# sizes below and the grid file change together.
ifeq ($(CMX_TOP)/$(CMX_BLOCK),cmx_pe_array/)
export DIE_AREA            = 0 0 311.04 345.6
export CORE_AREA           = 2.16 2.16 308.88 343.44
export MACRO_PLACEMENT_TCL = $(CMX_ROOT)/syn/cmx_pe_array_grid.tcl
export IO_CONSTRAINTS      = $(CMX_ROOT)/syn/cmx_pe_array_pins.tcl
endif
ifeq ($(CMX_TOP)/$(CMX_BLOCK),cmx_pe_array/cmx_pe)
export DIE_AREA            = 0 0 32.4 32.4
export CORE_AREA           = 1.08 1.08 31.32 31.32
export IO_CONSTRAINTS      = $(CMX_ROOT)/syn/cmx_pe/pins.tcl
endif

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# With CORNERS set, the abstract of a block is written as one model per
# corner (cmx_pe_WC.lib, cmx_pe_BC.lib). The flow lists the block under
# its typical name, so each corner swaps in its own model here.
cmx_block_libs = $(foreach block,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(block)/$(FLOW_VARIANT)/$(block)_$(1).lib)
cmx_cell_libs  = $(filter-out $(call cmx_block_libs,typ),$(ADDITIONAL_LIBS))

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(cmx_cell_libs) $(call cmx_block_libs,WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(cmx_cell_libs) $(call cmx_block_libs,BC)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  = $(if $(DIE_AREA),,45)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# ----------------------------------------------------------------------------
# Host
# ----------------------------------------------------------------------------
export NUM_CORES ?= $(shell nproc)
export TMPDIR     = /tmp
