#!/bin/sh
# synthesize bv_commit at the default build and time it at the slow corner
set -e
root=$(cd "$(dirname "$0")/../.." && pwd)
work=${WORK:-$root/build/commit}
mkdir -p "$work"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/commit/config.mk" \
  WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}" synth
COMMIT_NETLIST="$work/results/asap7/bv_commit/base/1_2_yosys.v" \
  COMMIT_SDC="$root/syn/commit/constraint.sdc" \
  sta -exit "$root/syn/commit/sta.tcl" | tee "$work/sta_wc.txt"
