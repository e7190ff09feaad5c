# ============================================================================
# config.mk : cmx_pe hardened as a block of its parent
# ============================================================================
CMX_BLOCK = cmx_pe
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
