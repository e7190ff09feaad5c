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

fail() {
  echo "flow.sh: $*" >&2
  exit 1
}

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || fail "FLOW_HOME does not hold the OpenROAD flow"
for tool in make yosys openroad sta; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done

orfs() {
  local dim=$1
  shift
  TMPDIR=/tmp make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$config" \
    CMX_DIM="$dim" WORK_HOME="$out" "$@"
}

flow_var() {
  orfs "$1" "print-$2" | sed -n "s/^$2: //p"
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
cat >"$out/sta_synth.tcl" <<'EOF'
foreach lib $env(CMX_LIBS) { read_liberty $lib }
read_verilog $env(CMX_NETLIST)
link_design cmx_top
read_sdc $env(CMX_SDC)
set sta_recovery_removal_checks_enabled 0

set area 0.0
set cells [get_cells *]
foreach cell $cells {
  set area [expr {$area + [get_property [get_lib_cells -of_objects $cell] area]}]
}
puts [format "cells %d" [llength $cells]]
puts [format "area_um2 %.1f" $area]
report_wns -max
report_tns -max
puts "failing_endpoints [sta::endpoint_violation_count max]"
report_checks -path_delay max -group_path_count 20 -format end
report_checks -path_delay max -group_path_count 20 -fields {fanout} -digits 1
EOF

cat >"$out/sta_layout.tcl" <<'EOF'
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
EOF

# ----------------------------------------------------------------------------
# Synthesis and timing at the slow corner
# ----------------------------------------------------------------------------
synth() {
  local dim results report
  for dim in 8 32; do
    results=$out/results/asap7/cmx_dim$dim/base
    report=$out/timing_dim$dim.rpt
    echo "flow.sh: synthesis Dim=$dim, log $out/make_dim$dim.log"
    orfs "$dim" synth >"$out/make_dim$dim.log" 2>&1 || fail "synthesis Dim=$dim failed, see $out/make_dim$dim.log"
    require "$results/1_2_yosys.v"

    CMX_LIBS=$(flow_var "$dim" WC_LIB_FILES) CMX_NETLIST=$results/1_2_yosys.v CMX_SDC=$root/syn/constraint.sdc \
      sta -no_init -no_splash -exit "$out/sta_synth.tcl" >"$report" 2>&1 || fail "sta Dim=$dim failed, see $report"
    for key in '^cells [0-9]+' '^area_um2 ' '^wns max ' '^tns max ' '^failing_endpoints ' '^Startpoint: '; do
      require_line "$report" "$key"
    done
    echo "flow.sh: Dim=$dim $(grep -E '^(cells|area_um2|wns max|tns max|failing_endpoints) ' "$report" | paste -sd ' ')"
  done
}

# ----------------------------------------------------------------------------
# Place and route of Dim 8, timed at both corners
# ----------------------------------------------------------------------------
pnr() {
  local dim=8 cores results logs drc corner report
  cores=$(($(nproc) < 4 ? $(nproc) : 4))
  results=$out/results/asap7/cmx_dim$dim/base
  logs=$out/logs/asap7/cmx_dim$dim/base

  echo "flow.sh: place and route Dim=$dim on $cores cores, log $out/make_pnr.log"
  orfs "$dim" NUM_CORES="$cores" finish >"$out/make_pnr.log" 2>&1 || fail "layout failed, see $out/make_pnr.log"
  for file in "$results/6_final.odb" "$results/6_final.sdc" "$results/6_final.spef"; do
    require "$file"
  done
  drc=$(grep -o 'Number of violations = [0-9]*' "$logs/5_2_route.log" | tail -n 1 || true)
  [[ $drc == "Number of violations = 0" ]] || fail "router DRC: '${drc:-no count}' in $logs/5_2_route.log"

  for corner in WC BC; do
    report=$out/layout_$corner.rpt
    CMX_LIBS=$(flow_var "$dim" "${corner}_LIB_FILES") CMX_ODB=$results/6_final.odb CMX_SDC=$results/6_final.sdc \
      CMX_SPEF=$results/6_final.spef CMX_CORNER=$corner \
      openroad -no_init -no_splash -exit "$out/sta_layout.tcl" >"$report" 2>&1 || fail "timing at $corner failed, see $report"
    for key in '^routed 1$' '^wns max 0' '^wns min 0' '^tns max 0' '^tns min 0'; do
      require_line "$report" "$key"
    done
    echo "flow.sh: $corner $(grep -E '^(routed|wns|tns) ' "$report" | paste -sd ' ')"
  done
  echo "flow.sh: routed with no DRC violation and no negative slack"
}

case $mode in
  synth) synth ;;
  pnr) pnr ;;
  *) fail "unknown mode $mode" ;;
esac
