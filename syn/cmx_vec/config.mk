# ============================================================================
# config.mk : OpenROAD flow configuration for cmx_vec_top on ASAP7
# ============================================================================
CMX_TOP       ?= cmx_vec_top
CMX_FILE_LIST := rtl/cmx_vec.f

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# The vector unit has one size. A unit run takes the parameters that
# cmx_vec_top gives the unit: read port B's address generator takes the
# parameter load. The response FIFO of a read port is laid out through
# cmx_vec_rsp_fifo, because the flow ignores a type parameter given here.
# The other units and the lanes take their defaults, which are the values
# of cmx_vec_top.
CMX_NICKNAME = $(if $(filter cmx_vec_top,$(CMX_TOP)),cmx_vec_hier,$(CMX_TOP))

cmx_vec_params_cmx_vec_agen = ParamLoad 1
cmx_unit_params             = $(cmx_vec_params_$(1))

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

ifeq ($(CMX_TOP),cmx_vec_rsp_fifo)
export VERILOG_FILES += $(CMX_ROOT)/syn/cmx_vec/cmx_vec_rsp_fifo.sv
endif

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# The 16 statistics lanes and 16 output lanes hold most of the 1.2 million
# cells, so cmx_vec_top is synthesized bottom up like Dim 32 of cmx_top.
ifeq ($(CMX_TOP),cmx_vec_top)
export SYNTH_HIERARCHICAL      = 1
export SYNTH_BLACKBOXES        = cmx_vec_stats_lane cmx_vec_out_lane
export SYNTH_MINIMUM_KEEP_SIZE =
endif

# ----------------------------------------------------------------------------
# Memories
# ----------------------------------------------------------------------------
# gamma and beta sit in one-port fakeram7_256x256 macros behind cmx_ram_1p
export ADDITIONAL_LEFS += $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS += $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
