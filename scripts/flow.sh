#!/usr/bin/env bash
# ============================================================================
# flow.sh : ASAP7 synthesis, timing and layout runs
# ============================================================================
# Usage: flow.sh synth|pnr OUT
# synth reads SYNTH_TOPS (default cmx_top cmx_vec_top). pnr reads UNITS
# (default every unit of both blocks), PNR_PARALLEL (units at a time, 1)
# and PNR_CORES (cores per unit, at most 4).
set -euo pipefail

mode=${1:?usage: flow.sh synth|pnr OUT}
mkdir -p "${2:?usage: flow.sh synth|pnr OUT}"
out=$(cd "$2" && pwd)
root=$(cd "$(dirname "$0")/.." && pwd)
config=$root/syn/config.mk
hier_units=(cmx_pe cmx_post_lane)
vec_units=(cmx_vec_stats_lane cmx_vec_out_lane)
layout_units=(cmx_csr cmx_seq cmx_desc_check cmx_rd_mux cmx_agen_a cmx_agen_b cmx_stage_a cmx_stage_b
  cmx_feed cmx_pe cmx_pe_array cmx_post cmx_post_lane cmx_writer)
vec_layout_units=(cmx_vec_stats cmx_vec_out cmx_vec_seq cmx_vec_desc_check cmx_vec_agen cmx_vec_unpack
  cmx_vec_rowmath cmx_vec_params cmx_vec_writer cmx_vec_rsp_fifo)
layout_dim=8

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
  TMPDIR=/tmp env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$out" "$@"
}

flow_var() {
  local name=$1
  shift
  orfs "$@" "print-$name" | sed -n "s/^$name: //p"
}

results() {
  echo "$out/results/asap7/$1/base"
}

logs() {
  echo "$out/logs/asap7/$1/base"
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
# Each script is written under a private name and then renamed, because
# another flow.sh run in the same OUT may be reading it.
cat >"$out/sta_synth.tcl.$$" <<'TCL'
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

# Largest fanout, found as the worst violator of a zero fanout limit
set_max_fanout 0 [current_design]
set fanout_report [with_output_to_variable fanout_text { report_check_types -max_fanout }]
set driver ""
foreach line [split $fanout_text "\n"] {
  if {[regexp {^(\S+)\s+0\s+([0-9]+)\s+-} $line -> driver fanout]} { break }
}
if {$driver eq ""} { error "no fanout check in the report" }
if {[llength [get_ports -quiet $driver]]} {
  set net $driver
} else {
  set net [get_full_name [get_nets -of_objects [get_pins $driver]]]
}
puts "max_fanout $fanout net $net driver $driver"

report_checks -path_delay max -group_path_count 20 -format end
report_checks -path_delay max -group_path_count 20 -fields {fanout} -digits 1
TCL

mv "$out/sta_synth.tcl.$$" "$out/sta_synth.tcl"

cat >"$out/sta_layout.tcl.$$" <<'TCL'
foreach lib $env(CMX_LIBS) { read_liberty $lib }
read_db $env(CMX_ODB)
read_sdc $env(CMX_SDC)
read_spef $env(CMX_SPEF)
set_propagated_clock [all_clocks]

# Fill cells are left out of the count. A hardened block counts as one cell.
# A cell with signal pins and no liberty model would be left out of timing.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
set unlinked {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {![info exists checked($name)]} {
    set checked($name) 1
    set signal_pins 0
    foreach mterm [$master getMTerms] {
      if {[$mterm getSigType] ni {POWER GROUND}} { incr signal_pins }
    }
    if {$signal_pins && ![llength [get_lib_cells -quiet */$name]]} { lappend unlinked $name }
  }
  if {[$master getType] eq "CORE_SPACER"} { continue }
  incr cells
  if {[$master isBlock]} { incr macros }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]

# Parasitics
# Unused inputs and the dummy clock loads of CTS drive no load and carry
# no parasitics. Every other driver must be annotated.
with_output_to_variable text { report_parasitic_annotation -report_unannotated }
set unannotated {}
set partial 0
foreach line [split $text "\n"] {
  if {[string match "*partially unannotated*" $line]} { set partial 1 }
  if {![regexp {^ (\S+)$} $line -> driver]} { continue }
  set term [$block findITerm $driver]
  if {$term eq "NULL"} { set term [$block findBTerm $driver] }
  if {$term ne "NULL" && !$partial} {
    set net [$term getNet]
    if {$net eq "NULL" || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  }
  lappend unannotated $driver
}

# Port delays
# write_sdc gives each port delay its own command with explicit min and
# max flags, so the constraints are read back in that form.
set sdc_channel [file tempfile sdc_path .sdc]
close $sdc_channel
write_sdc -no_timestamp $sdc_path
set sdc_channel [open $sdc_path]
set port_delays [dict create]
foreach line [split [read $sdc_channel] "\n"] {
  if {![regexp {^set_(input|output)_delay .*\[get_ports \{([^\}]+)\}\]$} $line -> direction port]} { continue }
  set bounds [regexp -all -inline -- {-min|-max} $line]
  if {$bounds eq ""} { set bounds {-min -max} }
  foreach bound $bounds { dict set port_delays $direction $port $bound 1 }
}
close $sdc_channel
file delete $sdc_path
set undelayed {}
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    foreach bound {-min -max} {
      if {![dict exists $port_delays $direction $name $bound]} { lappend undelayed "$name $bound" }
    }
  }
}

# Summary
with_output_to_variable drv { report_check_types -max_slew -max_capacitance -max_fanout -violators }
puts "corner $env(CMX_CORNER)"
puts "routed [design_is_routed -verbose]"
puts "cells $cells"
puts "macros $macros"
puts [format "cell_area_um2 %.1f" $area]
puts [format "die_area_um2 %.1f" $die_area]
puts "clocks [llength [all_clocks]]"
puts [string trim "unlinked_cells [llength $unlinked] $unlinked"]
puts [string trim "unannotated_drivers [llength $unannotated] [lrange $unannotated 0 9]"]
puts [string trim "ports_without_delay [llength $undelayed] [lrange $undelayed 0 9]"]
puts "design_rule_violations [regexp -all {\(VIOLATED\)} $drv]"
puts "constraints_clean [check_setup -verbose]"
puts [format "worst_setup_ps %.1f" [sta::time_sta_ui [sta::worst_slack_cmd max]]]
puts [format "worst_hold_ps %.1f" [sta::time_sta_ui [sta::worst_slack_cmd min]]]
report_wns -max
report_tns -max
report_wns -min
report_tns -min

# Details
puts $drv
report_check_types -max_slew -max_capacitance -max_fanout
report_checks -path_delay max -format end -group_path_count 5
report_checks -path_delay min -format end -group_path_count 5
TCL
mv "$out/sta_layout.tcl.$$" "$out/sta_layout.tcl"

time_netlist() {
  local name=$1 top=$2 report=$out/timing_$1.rpt key
  shift 2
  CMX_LIBS=$(flow_var WC_LIB_FILES) CMX_NETLISTS="$*" CMX_TOP=$top CMX_SDC=$root/syn/constraint.sdc \
    sta -no_init -no_splash -exit "$out/sta_synth.tcl" >"$report" 2>&1 || fail "sta $name failed, see $report"
  for key in '^cells [0-9]+' '^area_um2 ' '^wns max ' '^tns max ' '^failing_endpoints ' '^max_fanout [0-9]+ net ' \
    '^Startpoint: '; do
    require_line "$report" "$key"
  done
  echo "flow.sh: $name $(grep -E '^(cells|area_um2|wns max|tns max|failing_endpoints) ' "$report" | paste -sd ' ')"
  echo "flow.sh: $name $(grep -E '^max_fanout ' "$report")"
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
    orfs CMX_TOP="$unit" CMX_DIM=32 "$(results "${unit}_dim32")/1_2_yosys.v" >"$out/make_$unit.log" 2>&1 ||
      fail "synthesis $unit failed, see $out/make_$unit.log"
    require "$(results "${unit}_dim32")/1_2_yosys.v"
    netlists+=("$(results "${unit}_dim32")/1_2_yosys.v")
  done

  echo "flow.sh: synthesis Dim=32 hierarchical, log $out/make_dim32_hier.log"
  orfs CMX_DIM=32 CMX_HIER=1 "$(results cmx_dim32_hier)/1_2_yosys.v" >"$out/make_dim32_hier.log" 2>&1 ||
    fail "synthesis Dim=32 failed, see $out/make_dim32_hier.log"
  require "$(results cmx_dim32_hier)/1_2_yosys.v"
  top_netlist=$out/cmx_dim32_hier_sta.v
  strip_box_params "cmx_pe|cmx_post_lane" "$(results cmx_dim32_hier)/1_2_yosys.v" >"$top_netlist"
  require "$top_netlist"
  time_netlist dim32_hier cmx_top "${netlists[@]}" "$top_netlist"
}

strip_box_params() {
  awk -v boxes="$1" '
    skip && /^ *\) / { sub(/^ *\) /, ""); print type " " $0; skip = 0; next }
    skip { next }
    $0 ~ "^ *(" boxes ") #\\($" { type = $0; sub(/ #\($/, "", type); skip = 1; next }
    { print }' "$2"
}

# cmx_vec_top is synthesized in the same way, with its two lane modules as
# black boxes. orfs and flow_var read the configuration from config, which
# is set to the vector unit configuration for this function only.
synth_vec() {
  local config=$root/syn/cmx_vec/config.mk unit netlists=() top_netlist

  for unit in "${vec_units[@]}"; do
    echo "flow.sh: synthesis $unit, log $out/make_$unit.log"
    orfs CMX_TOP="$unit" "$(results "$unit")/1_2_yosys.v" >"$out/make_$unit.log" 2>&1 ||
      fail "synthesis $unit failed, see $out/make_$unit.log"
    require "$(results "$unit")/1_2_yosys.v"
    netlists+=("$(results "$unit")/1_2_yosys.v")
  done

  echo "flow.sh: synthesis cmx_vec_top hierarchical, log $out/make_vec_hier.log"
  orfs "$(results cmx_vec_hier)/1_2_yosys.v" >"$out/make_vec_hier.log" 2>&1 ||
    fail "synthesis cmx_vec_top failed, see $out/make_vec_hier.log"
  require "$(results cmx_vec_hier)/1_2_yosys.v"
  top_netlist=$out/cmx_vec_hier_sta.v
  strip_box_params "cmx_vec_stats_lane|cmx_vec_out_lane" "$(results cmx_vec_hier)/1_2_yosys.v" >"$top_netlist"
  require "$top_netlist"
  time_netlist vec_hier cmx_vec_top "${netlists[@]}" "$top_netlist"
}

# ----------------------------------------------------------------------------
# Place and route of the units, timed at both corners
# ----------------------------------------------------------------------------
# Each unit runs under its own DESIGN_NICKNAME, so units can run side by
# side in one WORK_HOME. A block is laid out first under its parent and
# checked like a unit. A unit of the vector unit is run from the vector
# unit configuration, which includes the one configuration.
unit_config() {
  if [[ " ${vec_layout_units[*]} " == *" $1 "* ]]; then
    echo "$root/syn/cmx_vec/config.mk"
  else
    echo "$root/syn/config.mk"
  fi
}

unit_blocks() {
  flow_var BLOCKS CMX_TOP="$1" CMX_DIM=$layout_dim
}

reports() {
  echo "$out/reports/asap7/$1/base"
}

# A unit that fails before its check must not leave the reports of an
# earlier run behind for the summary.
clear_reports() {
  rm -f "$out/layout_$1_WC.rpt" "$out/layout_$1_BC.rpt" "$out/layout_$1_drc.txt"
}

check_layout() {
  local name=$1 nickname=$2 results logs markers drc marker_count corner report libs key
  shift 2
  results=$(results "$nickname")
  logs=$(logs "$nickname")
  markers=$(reports "$nickname")/5_route_drc.rpt

  for file in "$results/6_final.odb" "$results/6_final.sdc" "$results/6_final.spef"; do
    require "$file"
  done
  require "$logs/5_2_route.log"
  [[ -f $markers ]] || fail "missing $markers"

  # The count of the last router iteration must match the markers that the
  # router writes with it.
  drc=$(grep -o 'Number of violations = [0-9]*' "$logs/5_2_route.log" | tail -n 1 || true)
  [[ -n $drc ]] || fail "no violation count in $logs/5_2_route.log"
  drc=${drc##* }
  marker_count=$(grep -c '^violation type:' "$markers" || true)
  echo "$drc" >"$out/layout_${name}_drc.txt"
  [[ $drc == "$marker_count" ]] ||
    fail "$name router DRC: $drc in $logs/5_2_route.log but $marker_count in $markers"
  ((drc == 0)) || fail "$name router DRC: $drc violations in $logs/5_2_route.log"

  for corner in WC BC; do
    libs=$(flow_var "${corner}_LIB_FILES" "$@") && [[ -n $libs ]] || fail "no ${corner}_LIB_FILES for $name"
    report=$out/layout_${name}_$corner.rpt
    CMX_LIBS=$libs CMX_ODB=$results/6_final.odb CMX_SDC=$results/6_final.sdc CMX_SPEF=$results/6_final.spef \
      CMX_CORNER=$corner openroad -no_init -no_splash -exit "$out/sta_layout.tcl" >"$report" 2>&1 ||
      fail "timing of $name at $corner failed, see $report"
  done

  # The platform libraries raise STA-1212 when they are read. No other
  # warning is let through.
  for corner in WC BC; do
    report=$out/layout_${name}_$corner.rpt
    if grep -Pq '^(\[(WARNING|ERROR) (?!STA-1212\])|Warning: |Error: )' "$report"; then
      fail "$name at $corner: warning or error in $report"
    fi
    for key in '^routed 1$' '^cells [0-9]+$' '^clocks [1-9][0-9]*$' '^unlinked_cells 0$' \
      '^unannotated_drivers 0$' '^ports_without_delay 0$' '^design_rule_violations 0$' '^constraints_clean 1$' \
      '^worst_setup_ps [0-9]{1,5}\.[0-9]$' '^worst_hold_ps [0-9]{1,5}\.[0-9]$' \
      '^wns max 0' '^wns min 0' '^tns max 0' '^tns min 0'; do
      require_line "$report" "$key"
    done
    echo "flow.sh: $name $corner $(grep -E '^(routed|cells|worst_setup_ps|worst_hold_ps) ' "$report" | paste -sd ' ')"
  done
}

# Each abstract must be written after the layout of its block, and the
# parent laid out after the abstract that it is timed with.
check_abstracts() {
  local unit=$1 nickname=$2 block results file
  for block in $(unit_blocks "$unit"); do
    results=$(results "${nickname}_$block")
    for file in "$results/$block.lef" "$results/${block}_WC.lib" "$results/${block}_BC.lib"; do
      [[ $file -nt $results/6_final.odb && ! $file -nt $(results "$nickname")/6_final.odb ]] ||
        fail "$file is older than the layout of $block or newer than the layout of $unit"
    done
  done
}

pnr_unit() {
  local unit=$1 cores=$2 config nickname block block_nickname results

  config=$(unit_config "$unit")
  nickname=$(flow_var DESIGN_NICKNAME CMX_TOP="$unit" CMX_DIM=$layout_dim)
  [[ -n $nickname ]] || fail "no nickname for $unit"

  for block in $(unit_blocks "$unit"); do
    clear_reports "$unit.$block"
  done
  clear_reports "$unit"

  for block in $(unit_blocks "$unit"); do
    block_nickname=${nickname}_$block
    results=$(results "$block_nickname")
    echo "flow.sh: place and route block $block of $unit, log $out/make_pnr_${unit}_$block.log"
    orfs DESIGN_CONFIG="$root/syn/$block/config.mk" CMX_TOP="$unit" CMX_DIM=$layout_dim NUM_CORES="$cores" \
      finish >"$out/make_pnr_${unit}_$block.log" 2>&1 ||
      fail "layout of block $block of $unit failed, see $out/make_pnr_${unit}_$block.log"

    # The abstract target always rewrites the models, which would start the
    # parent again from synthesis, so it runs only after a new layout.
    if [[ ! -s $results/$block.lef || $results/6_final.odb -nt $results/$block.lef ]]; then
      orfs DESIGN_CONFIG="$root/syn/$block/config.mk" CMX_TOP="$unit" CMX_DIM=$layout_dim NUM_CORES="$cores" \
        generate_abstract >>"$out/make_pnr_${unit}_$block.log" 2>&1 ||
        fail "abstract of block $block of $unit failed, see $out/make_pnr_${unit}_$block.log"

      # The parent lists the block model under its typical name and reads
      # it for synthesis only, where the slow model is the one to use.
      cp -p "$results/${block}_WC.lib" "$results/${block}_typ.lib"
    fi
    for file in "$results/$block.lef" "$results/${block}_WC.lib" "$results/${block}_BC.lib" \
      "$results/${block}_typ.lib"; do
      require "$file"
    done
    check_layout "$unit.$block" "$block_nickname" DESIGN_CONFIG="$root/syn/$block/config.mk" CMX_TOP="$unit" \
      CMX_DIM=$layout_dim
  done

  echo "flow.sh: place and route $unit on $cores cores, log $out/make_pnr_$unit.log"
  orfs CMX_TOP="$unit" CMX_DIM=$layout_dim NUM_CORES="$cores" finish >"$out/make_pnr_$unit.log" 2>&1 ||
    fail "layout of $unit failed, see $out/make_pnr_$unit.log"
  check_abstracts "$unit" "$nickname"
  check_layout "$unit" "$nickname" CMX_TOP="$unit" CMX_DIM=$layout_dim
  echo "flow.sh: $unit routed with no DRC violation and no negative slack"
}

pnr() {
  local units=(${UNITS:-${layout_units[@]} ${vec_layout_units[@]}}) parallel=${PNR_PARALLEL:-1} cores unit
  local running=0 failed=0 rows=() config

  cores=${PNR_CORES:-$(($(nproc) < 4 ? $(nproc) : 4))}
  for unit in "${units[@]}"; do
    [[ " ${layout_units[*]} ${vec_layout_units[*]} " == *" $unit "* ]] || fail "unknown unit $unit"
  done
  [[ ${#units[@]} -gt 0 ]] || fail "no unit selected"

  for unit in "${units[@]}"; do
    if ((running >= parallel)); then
      wait -n || failed=1
      running=$((running - 1))
    fi
    pnr_unit "$unit" "$cores" &
    running=$((running + 1))
  done
  while ((running > 0)); do
    wait -n || failed=1
    running=$((running - 1))
  done

  for unit in "${units[@]}"; do
    config=$(unit_config "$unit")
    for block in $(unit_blocks "$unit"); do
      rows+=("$unit.$block")
    done
    rows+=("$unit")
  done
  python3 "$root/scripts/layout_report.py" "$out" "${rows[@]}" || failed=1
  ((failed == 0)) || fail "at least one unit failed, see the messages above"
}

case $mode in
  synth)
    for top in ${SYNTH_TOPS:-cmx_top cmx_vec_top}; do
      case $top in
        cmx_top) synth ;;
        cmx_vec_top) synth_vec ;;
        *) fail "unknown top $top" ;;
      esac
    done
    ;;
  pnr) pnr ;;
  *) fail "unknown mode $mode" ;;
esac
