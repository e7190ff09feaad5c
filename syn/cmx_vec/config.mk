# ============================================================================
# config.mk : OpenROAD flow configuration for cmx_vec_top on ASAP7
# ============================================================================
CMX_TOP ?= cmx_vec_top
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# The vector unit has one size. A lane run takes the parameter defaults,
# which are the values that cmx_vec_top passes down.
export VERILOG_FILES      = $(addprefix $(CMX_ROOT)/,$(shell cat $(CMX_ROOT)/rtl/cmx_vec.f))
export DESIGN_NAME        = $(CMX_TOP)
export VERILOG_TOP_PARAMS =

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# The 16 statistics lanes and 16 output lanes hold most of the 1.2 million
# cells, so cmx_vec_top is synthesized bottom up like Dim 32 of cmx_top.
ifeq ($(CMX_TOP),cmx_vec_top)
export DESIGN_NICKNAME         = cmx_vec_hier
export SYNTH_HIERARCHICAL      = 1
export SYNTH_BLACKBOXES        = cmx_vec_stats_lane cmx_vec_out_lane
export SYNTH_MINIMUM_KEEP_SIZE =
else
export DESIGN_NICKNAME         = $(CMX_TOP)
endif

# ----------------------------------------------------------------------------
# Memories
# ----------------------------------------------------------------------------
# gamma and beta sit in one-port fakeram7_256x256 macros behind cmx_ram_1p
export ADDITIONAL_LEFS += $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS += $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
