#!/usr/bin/env bash
# ============================================================================
# flow.sh : ASAP7 synthesis, timing and layout runs
# ============================================================================
# Usage: flow.sh synth|pnr OUT
set -euo pipefail

mode=${1:?usage: flow.sh synth|pnr OUT}
mkdir -p "${2:?usage: flow.sh synth|pnr OUT}"
out=$(cd "$2" && pwd)
root=$(cd "$(dirname "$0")/.." && pwd)
config=$root/syn/config.mk
layout_units=(cmx_pe cmx_post_lane)
hier_units=(cmx_pe cmx_post_lane)

fail() {
  echo "flow.sh: $*" >&2
  exit 1
}

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || fail "FLOW_HOME does not hold the OpenROAD flow"
for tool in make yosys openroad sta awk; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done

orfs() {
  TMPDIR=/tmp make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$out" "$@"
}

flow_var() {
  orfs "print-$1" | sed -n "s/^$1: //p"
}

results() {
  echo "$out/results/asap7/$1/base"
}

require() {
  [[ -s $1 ]] || fail "missing $1"
}

require_line() {
  grep -Eq "$2" "$1" || fail "no '$2' in $1"
}

# ----------------------------------------------------------------------------
# Timing scripts
# ----------------------------------------------------------------------------
# The synthesized netlist has an unbuffered reset tree, so recovery and
# removal checks are left to the layout run and only data pins are timed.
cat >"$out/sta_synth.tcl" <<'TCL'
foreach lib $env(CMX_LIBS) { read_liberty $lib }
foreach netlist $env(CMX_NETLISTS) { read_verilog $netlist }
link_design $env(CMX_TOP)
read_sdc $env(CMX_SDC)
set sta_recovery_removal_checks_enabled 0

set area 0.0
set iterator [sta::leaf_instance_iterator]
while {[$iterator has_next]} {
  set area [expr {$area + [get_property [[$iterator next] liberty_cell] area]}]
}
$iterator finish
puts [format "cells %d" [sta::network_leaf_instance_count]]
puts [format "area_um2 %.1f" $area]
report_wns -max
report_tns -max
puts "failing_endpoints [sta::endpoint_violation_count max]"
report_checks -path_delay max -group_path_count 20 -format end
report_checks -path_delay max -group_path_count 20 -fields {fanout} -digits 1
TCL

cat >"$out/sta_layout.tcl" <<'TCL'
foreach lib $env(CMX_LIBS) { read_liberty $lib }
read_db $env(CMX_ODB)
read_sdc $env(CMX_SDC)
read_spef $env(CMX_SPEF)
set_propagated_clock [all_clocks]

puts "corner $env(CMX_CORNER)"
puts "routed [design_is_routed]"
report_wns -max
report_tns -max
report_wns -min
report_tns -min
report_checks -path_delay max -format end -group_path_count 5
report_checks -path_delay min -format end -group_path_count 5
TCL

time_netlist() {
  local name=$1 top=$2 report=$out/timing_$1.rpt key
  shift 2
  CMX_LIBS=$(flow_var WC_LIB_FILES) CMX_NETLISTS="$*" CMX_TOP=$top CMX_SDC=$root/syn/constraint.sdc \
    sta -no_init -no_splash -exit "$out/sta_synth.tcl" >"$report" 2>&1 || fail "sta $name failed, see $report"
  for key in '^cells [0-9]+' '^area_um2 ' '^wns max ' '^tns max ' '^failing_endpoints ' '^Startpoint: '; do
    require_line "$report" "$key"
  done
  echo "flow.sh: $name $(grep -E '^(cells|area_um2|wns max|tns max|failing_endpoints) ' "$report" | paste -sd ' ')"
}

# ----------------------------------------------------------------------------
# Synthesis and timing at the slow corner
# ----------------------------------------------------------------------------
# Dim 8 is synthesized flat. Dim 32 is synthesized with cmx_pe and
# cmx_post_lane as black boxes, and each of the two is synthesized once on
# its own. The black-box instances keep their RTL parameters, which the
# OpenSTA reader rejects, so they are removed in the copy that is timed.
synth() {
  local unit netlists=() top_netlist

  echo "flow.sh: synthesis Dim=8 flat, log $out/make_dim8.log"
  orfs CMX_DIM=8 synth >"$out/make_dim8.log" 2>&1 || fail "synthesis Dim=8 failed, see $out/make_dim8.log"
  require "$(results cmx_dim8)/1_2_yosys.v"
  time_netlist dim8 cmx_top "$(results cmx_dim8)/1_2_yosys.v"

  for unit in "${hier_units[@]}"; do
    echo "flow.sh: synthesis $unit, log $out/make_$unit.log"
    orfs CMX_TOP="$unit" "$(results "$unit")/1_2_yosys.v" >"$out/make_$unit.log" 2>&1 ||
      fail "synthesis $unit failed, see $out/make_$unit.log"
    require "$(results "$unit")/1_2_yosys.v"
    netlists+=("$(results "$unit")/1_2_yosys.v")
  done

  echo "flow.sh: synthesis Dim=32 hierarchical, log $out/make_dim32_hier.log"
  orfs CMX_DIM=32 CMX_HIER=1 "$(results cmx_dim32_hier)/1_2_yosys.v" >"$out/make_dim32_hier.log" 2>&1 ||
    fail "synthesis Dim=32 failed, see $out/make_dim32_hier.log"
  require "$(results cmx_dim32_hier)/1_2_yosys.v"
  top_netlist=$out/cmx_dim32_hier_sta.v
  awk '
    skip && /^ *\) / { sub(/^ *\) /, ""); print type " " $0; skip = 0; next }
    skip { next }
    /^ *(cmx_pe|cmx_post_lane) #\($/ { type = $0; sub(/ #\($/, "", type); skip = 1; next }
    { print }' "$(results cmx_dim32_hier)/1_2_yosys.v" >"$top_netlist"
  require "$top_netlist"
  time_netlist dim32_hier cmx_top "${netlists[@]}" "$top_netlist"
}

# ----------------------------------------------------------------------------
# Place and route of the units, timed at both corners
# ----------------------------------------------------------------------------
pnr() {
  local cores unit results logs drc corner report key
  cores=$(($(nproc) < 4 ? $(nproc) : 4))

  for unit in "${layout_units[@]}"; do
    results=$(results "$unit")
    logs=$out/logs/asap7/$unit/base

    echo "flow.sh: place and route $unit on $cores cores, log $out/make_pnr_$unit.log"
    orfs CMX_TOP="$unit" NUM_CORES="$cores" finish >"$out/make_pnr_$unit.log" 2>&1 ||
      fail "layout of $unit failed, see $out/make_pnr_$unit.log"
    for file in "$results/6_final.odb" "$results/6_final.sdc" "$results/6_final.spef"; do
      require "$file"
    done
    drc=$(grep -o 'Number of violations = [0-9]*' "$logs/5_2_route.log" | tail -n 1 || true)
    [[ $drc == "Number of violations = 0" ]] || fail "router DRC: '${drc:-no count}' in $logs/5_2_route.log"

    for corner in WC BC; do
      report=$out/layout_${unit}_$corner.rpt
      CMX_LIBS=$(flow_var "${corner}_LIB_FILES") CMX_ODB=$results/6_final.odb CMX_SDC=$results/6_final.sdc \
        CMX_SPEF=$results/6_final.spef CMX_CORNER=$corner \
        openroad -no_init -no_splash -exit "$out/sta_layout.tcl" >"$report" 2>&1 ||
        fail "timing of $unit at $corner failed, see $report"
      for key in '^routed 1$' '^wns max 0' '^wns min 0' '^tns max 0' '^tns min 0'; do
        require_line "$report" "$key"
      done
      echo "flow.sh: $unit $corner $(grep -E '^(routed|wns|tns) ' "$report" | paste -sd ' ')"
    done
    echo "flow.sh: $unit routed with no DRC violation and no negative slack"
  done
}

case $mode in
  synth) synth ;;
  pnr) pnr ;;
  *) fail "unknown mode $mode" ;;
esac
