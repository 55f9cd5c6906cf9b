#!/usr/bin/env bash
# usage: syn/run_synth.sh synth|pnr BUILD NUM_PORTS NUM_PRIOS NUM_CELLS [UNIT]
# BV_TOP_PARAMS, when set, replaces the three parameters for a unit that takes fewer
set -euo pipefail
cd "$(dirname "$0")/.."

stage=$1
build=$2
unit=${6:-top}
if [ "$unit" != top ]; then
  export DESIGN_NAME=bv_$unit BV_FLIST=rtl/$unit.f
  build=$build-$unit
elif [ "${BV_TOP:-bv_top}" != bv_top ]; then
  export DESIGN_NAME=$BV_TOP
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
  "VERILOG_TOP_PARAMS=${BV_TOP_PARAMS:-NUM_PORTS $3 NUM_PRIOS $4 NUM_CELLS $5}")

# unit cell counts: the flow's synthesis script again, with SYNTH_KEEP_MODULES on the units and
# its own folders, so the timed flat netlist is left alone. module names carry a $, which make
# would expand, so they are looked up and set inside yosys.
case ${DESIGN_NAME:-bv_top} in
  bv_top) units=(u_lanes u_commit u_csr u_pfc u_ecn u_stat u_pwr) ;;
  bv_sched_top)
    units=(u_csr u_backlog u_shaper u_pause)
    for ((port = 0; port < $3; port++)); do units+=("g_port[$port].u_arb"); done
    ;;
  *) units=() ;;
esac

unit_report() {
  local out=$work/units/$build
  rm -rf "$out"
  mkdir -p "$out/results" "$out/reports" "$out/objects"
  cat > "$work/unit_cells.tcl" << 'EOF'
yosys -import
set out $::env(BV_UNIT_DIR)
set top $::env(DESIGN_NAME)
read_rtlil $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil
hierarchy -check -top $top

# unit modules by instance name
set keep {}
set map [open $out/units.txt w]
foreach unit $::env(BV_UNITS) {
  set module [string trim [tee -q -s result.string select -list-mod $top/$unit %M]]
  if { $module eq "" || [llength [split $module "\n"]] != 1 } {
    error "no single module for instance $unit of $top"
  }
  lappend keep $module
  puts $map "$unit $module"
}
puts $map "$top $top"
close $map
design -reset

# flow synthesis with the units kept
file copy -force $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil $out/results/
set ::env(RESULTS_DIR) $out/results
set ::env(REPORTS_DIR) $out/reports
set ::env(OBJECTS_DIR) $out/objects
set ::env(SYNTH_KEEP_MODULES) $keep
source $::env(SCRIPTS_DIR)/synth.tcl
tee -q -o $out/unit_stat.json stat -json {*}$lib_args
EOF
  cat > "$work/unit_cells.py" << 'EOF'
import json
import re
import sys

out, flat_report = sys.argv[1:]
names = [line.split() for line in open(out + "/units.txt").read().splitlines() if line.strip()]
units, top = names[:-1], names[-1][0]

# the liberty reader logs ahead of the json
text = open(out + "/unit_stat.json").read()
start = text.find("\n{")
if start < 0:
    sys.exit("no json in %s/unit_stat.json" % out)
modules = json.loads(text[start:])["modules"]

# stat's text report gives the area of each module without its submodules
AREA = re.compile(r"Chip area for module '\\(.+)': ([\d.]+)")


def areas(path):
    return {name: float(value) for name, value in AREA.findall(open(path).read())}


local = areas(out + "/reports/synth_stat.txt")
rows = []
for unit, module in units + [[top + " own logic", top]]:
    stat = modules["\\" + module]
    submodules = len(units) if module == top else 0
    if stat["num_submodules"] != submodules:
        sys.exit("%s holds %d submodules, expected %d" % (module, stat["num_submodules"], submodules))
    if module not in local:
        sys.exit("no area of %s in %s/reports/synth_stat.txt" % (module, out))
    rows.append((unit, stat["num_cells"], local[module]))

# the whole is read from the flow's report of the flat netlist that is timed
match = re.search(r"^\s*(\d+)\s+[-+.\dEe]+\s+cells\s*$", open(flat_report).read(), re.M)
flat_area = areas(flat_report).get(top)
if not match or flat_area is None:
    sys.exit("no cell count or area of %s in %s" % (top, flat_report))

print("%-20s %9s %12s" % ("unit", "cells", "area um^2"))
for unit, cells, area in rows:
    print("%-20s %9d %12.1f" % (unit, cells, area))
print("%-20s %9d %12.1f" % ("sum with units kept", sum(row[1] for row in rows), sum(row[2] for row in rows)))
print("%-20s %9d %12.1f" % ("flat netlist", int(match.group(1)), flat_area))
EOF
  echo "synth $build: unit cell counts, log $out/yosys.log"
  if ! BV_UNIT_DIR=$out BV_UNITS="${units[*]}" "${flow[@]}" run-yosys \
    RUN_YOSYS_ARGS="-c $work/unit_cells.tcl" > "$out/yosys.log" 2>&1; then
    tail -20 "$out/yosys.log" >&2
    echo "synth $build: the unit synthesis failed" >&2
    return 1
  fi
  if ! python3 "$work/unit_cells.py" "$out" "$reports/synth_stat.txt" > "$reports/synth_units.rpt"; then
    echo "synth $build: no unit report" >&2
    return 1
  fi
  cat "$reports/synth_units.rpt"
  grep -q '^flat netlist' "$reports/synth_units.rpt"
}

case $stage in
  synth)
    "${flow[@]}" synth

    # a unit takes the synchronized reset through its rst_n port, which is just as
    # unbuffered before placement
    if [ "$unit" = top ]; then
      reset_source='reset synchronizer' reset_query='[get_cells -quiet u_rst_sync.*]'
    else
      reset_source='reset port rst_n' reset_query='[get_ports -quiet rst_n]'
    fi
    cat > "$reports/synth_report.tcl" << EOF
source \$::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# the reset tree is unbuffered before placement, so only data pins are timed
set sta_recovery_removal_checks_enabled 0

# the synchronized reset also drives the reset term of every clock enable, through
# one net of thousands of loads that gets its buffer tree only at placement, so
# its paths are reported apart and left to the layout
set reset_from $reset_query
if {![llength \$reset_from]} { error "no $reset_source in the netlist" }
set reset_setup [worst_slack -max -corner WC]
report_checks -corner WC -path_delay max -from \$reset_from -format full_clock_expanded > $reports/synth_reset_wc.rpt
set_false_path -from \$reset_from

report_checks -corner WC -path_delay max -group_path_count 10 -format full_clock_expanded > $reports/synth_setup_wc.rpt
report_design_area
set setup [worst_slack -max -corner WC]
set flops [llength [all_registers -clock clk_core]]
puts "synth $build: worst setup slack [format %.1f \$setup] ps at WC, [llength [get_cells *]] cells, \$flops of them registers on clk_core"
puts "synth $build: with the unbuffered paths from the $reset_source, [format %.1f \$reset_setup] ps"
if {\$setup >= 0 && \$flops > 0} { close [open $reports/synth.pass w] }
EOF
    "${flow[@]}" run RUN_SCRIPT="$reports/synth_report.tcl" RUN_LOG_NAME_STEM=synth_report
    if [ "$unit" = top ]; then
      unit_report || rm -f "$reports/synth.pass"
    fi
    ;;
  pnr)
    "${flow[@]}" finish
    cat > "$reports/pnr_report.tcl" << EOF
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
    "${flow[@]}" run RUN_SCRIPT="$reports/pnr_report.tcl" RUN_LOG_NAME_STEM=pnr_report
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
