# ============================================================================
# config.mk : OpenROAD flow configuration for cmx_top on ASAP7
# ============================================================================
CMX_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
CMX_DIM  ?= 32
CMX_TOP  ?= cmx_top
CMX_HIER ?= 0

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# A unit run (CMX_TOP other than cmx_top) takes the default configuration.
# The PE and the post-processing lane do not depend on the array size.
export PLATFORM           = asap7
export DESIGN_NAME        = $(CMX_TOP)
export VERILOG_FILES      = $(addprefix $(CMX_ROOT)/,$(shell cat $(CMX_ROOT)/rtl/cmx.f))
export SDC_FILE           = $(CMX_ROOT)/syn/constraint.sdc

ifeq ($(CMX_TOP),cmx_top)
export VERILOG_TOP_PARAMS = Dim $(CMX_DIM)
ifeq ($(CMX_HIER),1)
export DESIGN_NICKNAME    = cmx_dim$(CMX_DIM)_hier
else
export DESIGN_NICKNAME    = cmx_dim$(CMX_DIM)
endif
else
export DESIGN_NICKNAME    = $(CMX_TOP)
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
# operand slots of cmx_stage_a give up one byte column across all rows each
# cycle and cannot be a RAM, so they stay flops. At 3 x 8,192 bits (Dim 32)
# they are the largest inferred memory, and the limit is set to them so that
# any larger array stops synthesis.
export ADDITIONAL_LEFS       = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
                               $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                               $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS       = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
                               $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                               $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO      = 2 2
export GDS_ALLOW_EMPTY       = fake.*
export SYNTH_MEMORY_MAX_BITS = 24576

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# ----------------------------------------------------------------------------
# Host
# ----------------------------------------------------------------------------
export NUM_CORES ?= $(shell nproc)
export TMPDIR     = /tmp
