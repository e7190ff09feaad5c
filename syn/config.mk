# ============================================================================
# config.mk : OpenROAD flow configuration for cmx_top on ASAP7
# ============================================================================
CMX_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
CMX_DIM  ?= 32

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM           = asap7
export DESIGN_NAME        = cmx_top
export DESIGN_NICKNAME    = cmx_dim$(CMX_DIM)
export VERILOG_FILES      = $(addprefix $(CMX_ROOT)/,$(shell cat $(CMX_ROOT)/rtl/cmx.f))
export VERILOG_TOP_PARAMS = Dim $(CMX_DIM)
export SDC_FILE           = $(CMX_ROOT)/syn/constraint.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Every array is built from flops. The stock flow maps no memory to macros,
# and cmx_ram_1r1w holds a behavioural model, so the 64 x 128-bit status
# table is 8,192 flops. The operand slots of cmx_stage_a (32,768 bits at
# Dim 32) give up one byte column across all rows each cycle and cannot be a
# RAM. The limit is set to that largest array.
export SYNTH_MEMORY_MAX_BITS = 32768

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement (sized for Dim 8)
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
