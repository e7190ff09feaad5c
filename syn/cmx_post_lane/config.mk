# ============================================================================
# config.mk : cmx_post_lane hardened as a block of its parent
# ============================================================================
CMX_BLOCK = cmx_post_lane
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
