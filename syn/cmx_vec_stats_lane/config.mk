# ============================================================================
# config.mk : cmx_vec_stats_lane hardened as a block of its parent
# ============================================================================
CMX_BLOCK = cmx_vec_stats_lane
include $(dir $(lastword $(MAKEFILE_LIST)))../cmx_vec/config.mk
