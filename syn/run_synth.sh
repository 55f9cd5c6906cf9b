#!/usr/bin/env bash
# usage: syn/run_synth.sh synth|pnr BUILD NUM_PORTS NUM_PRIOS NUM_CELLS [UNIT]
set -euo pipefail
cd "$(dirname "$0")/.."

stage=$1
build=$2
unit=${6:-top}
if [ "$unit" != top ]; then
  export DESIGN_NAME=bv_$unit BV_FLIST=rtl/$unit.f
  build=$build-$unit
fi
work=$PWD/build/syn
reports=$work/reports/asap7/belvedere/$build
mkdir -p "$reports"
rm -f "$reports/$stage.pass"

# the flow is a make of its own, and yosys-abc hangs on a long TMPDIR
unset MAKEFLAGS MFLAGS MAKELEVEL
export TMPDIR=/tmp
flow=(make -f "${FLOW_HOME:?}/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
  WORK_HOME="$work" FLOW_VARIANT="$build"
  "VERILOG_TOP_PARAMS=NUM_PORTS $3 NUM_PRIOS $4 NUM_CELLS $5")

case $stage in
  synth)
    "${flow[@]}" synth
    cat > "$work/synth_report.tcl" << EOF
source \$::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# the reset tree is unbuffered before placement, so only data pins are timed
set sta_recovery_removal_checks_enabled 0

report_checks -corner WC -path_delay max -group_path_count 10 -format full_clock_expanded > $reports/synth_setup_wc.rpt
report_design_area > $reports/synth_area.rpt
set setup [worst_slack -max -corner WC]
set flops [llength [all_registers -clock clk_core]]
puts "synth $build: worst setup slack [format %.1f \$setup] ps at WC, [llength [get_cells *]] cells, \$flops of them registers on clk_core"
if {\$setup >= 0 && \$flops > 0} { close [open $reports/synth.pass w] }
EOF
    "${flow[@]}" run RUN_SCRIPT="$work/synth_report.tcl" RUN_LOG_NAME_STEM=synth_report
    ;;
  pnr)
    "${flow[@]}" finish
    cat > "$work/pnr_report.tcl" << EOF
source \$::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef \$::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set pass [design_is_routed]
puts "pnr $build: every net routed [expr {\$pass ? "yes" : "no"}], [llength [get_cells *]] cells"
foreach corner {WC BC} {
  report_checks -corner \$corner -path_delay min_max -format full_clock_expanded > $reports/pnr_\$corner.rpt
  set setup [worst_slack -max -corner \$corner]
  set hold [worst_slack -min -corner \$corner]
  puts "pnr $build: \$corner worst setup slack [format %.1f \$setup] ps, hold [format %.1f \$hold] ps"
  set pass [expr {\$pass && \$setup >= 0 && \$hold >= 0}]
}
if {\$pass} { close [open $reports/pnr.pass w] }
EOF
    "${flow[@]}" run RUN_SCRIPT="$work/pnr_report.tcl" RUN_LOG_NAME_STEM=pnr_report
    drc=$(sed -n 's/.*"detailedroute__route__drc_errors": *\([0-9]*\).*/\1/p' "$work/logs/asap7/belvedere/$build/5_2_route.json")
    echo "pnr $build: router DRC violations ${drc:-missing}"
    [ "$drc" = 0 ] || rm -f "$reports/pnr.pass"
    ;;
  *)
    echo "run_synth: unknown stage $stage" >&2
    exit 1
    ;;
esac

# the report writes its pass mark only when every check above has run and held
if [ ! -f "$reports/$stage.pass" ]; then
  echo "$stage $build: failed" >&2
  exit 1
fi
