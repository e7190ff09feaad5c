#!/usr/bin/env bash
# ============================================================================
# mutants_draw.sh : draw one-line RTL faults into the mutant table
# ============================================================================
# Usage: [MUTANT_BLOCK=mxe|vec] mutants_draw.sh TABLE [COUNT]
# Lines are drawn with shuf from a fixed seed, half from control modules and
# half from datapath modules of one block (the matrix engine by default).
# Rows already in TABLE are kept, new ones appended until the block holds
# COUNT rows.
set -euo pipefail

table=${1:?table}
count=${2:-30}
seed=${MUTANT_SEED:-coot-mxe-mutants}
block=${MUTANT_BLOCK:-mxe}

# The command ring is common to both blocks and counts with the matrix engine
case $block in
  mxe)
    control="cmx_seq cmx_csr cmx_rd_mux cmx_agen_a cmx_agen_b cmx_feed cmx_writer cmx_fifo cmx_cmd_ring"
    datapath="cmx_desc_check cmx_stage_a cmx_stage_b cmx_screen cmx_screen_count cmx_pe cmx_pe_array cmx_post cmx_post_lane"
    ;;
  vec)
    control="cmx_vec_seq cmx_vec_agen cmx_vec_desc_check cmx_vec_writer cmx_vec_top"
    datapath="cmx_vec_unpack cmx_vec_stats cmx_vec_stats_lane cmx_vec_rowmath cmx_vec_params cmx_vec_out
              cmx_vec_out_lane cmx_fp_add cmx_fp_mul cmx_fp_exp2 cmx_fp_recip cmx_fp_rsqrt cmx_fp_decode
              cmx_fp_encode cmx_fp_ceil cmx_fp_to_fixed cmx_fp_from_fixed cmx_fp_imul cmx_fp_newton_round
              cmx_ram_1p"
    ;;
  *)
    echo "mutants_draw: unknown block $block (mxe or vec)"
    exit 2
    ;;
esac

# Candidate lines: logic before the assertion section, no comments
candidates() {
  for module in "$@"; do
    awk -v file="rtl/$module.sv" '
      /^`ifndef SYNTHESIS/ { stop = 1 }
      stop { next }
      /^[[:space:]]*\/\// { next }
      /(==|!=|&&|\|\||[^<>=!] [<>]=? [^=]|[^ ] \+ |[^ ] - |1.b[01]|\(!)/ { print file ":" NR }
    ' "rtl/$module.sv"
  done
}

random_source() { yes "$seed"; }

# Every candidate in drawn order; the apply script takes what each class of
# the block still needs
{
  candidates $control  | shuf --random-source=<(random_source) | awk '{print $0 "\tcontrol"}'
  candidates $datapath | shuf --random-source=<(random_source) | awk '{print $0 "\tdatapath"}'
} > "${table}.draw"

python3 "$(dirname "$0")/mutants_apply.py" draw "$table" "${table}.draw" "$count" "$control" "$datapath"
rm -f "${table}.draw"
