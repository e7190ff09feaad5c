#!/usr/bin/env bash
# ============================================================================
# mutants_draw.sh : draw one-line RTL faults into the mutant table
# ============================================================================
# Usage: mutants_draw.sh TABLE [COUNT]
# Lines are drawn with shuf from a fixed seed, half from control modules and
# half from datapath modules. Rows already in TABLE are kept, new ones appended.
set -euo pipefail

table=${1:?table}
count=${2:-30}
seed=${MUTANT_SEED:-coot-mxe-mutants}

control="cmx_seq cmx_csr cmx_rd_mux cmx_agen_a cmx_agen_b cmx_feed cmx_writer cmx_fifo"
datapath="cmx_desc_check cmx_stage_a cmx_stage_b cmx_screen cmx_screen_count cmx_pe cmx_pe_array cmx_post cmx_post_lane"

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

existing=0
[ -f "$table" ] && existing=$(grep -c '^[0-9]' "$table" || true)
need=$(( count - existing ))
if [ "$need" -le 0 ]; then
  echo "mutants_draw: table already holds $existing rows"
  exit 0
fi

{
  candidates $control   | shuf --random-source=<(random_source) | awk '{print $0 "\tcontrol"}' | head -n $(( (need + 1) / 2 * 3 ))
  candidates $datapath  | shuf --random-source=<(random_source) | awk '{print $0 "\tdatapath"}' | head -n $(( (need + 1) / 2 * 3 ))
} > "${table}.draw"

python3 "$(dirname "$0")/mutants_apply.py" draw "$table" "${table}.draw" "$need"
rm -f "${table}.draw"
