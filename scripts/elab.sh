#!/usr/bin/env bash
# usage: scripts/elab.sh BUILD NUM_PORTS NUM_PRIOS NUM_CELLS
set -euo pipefail
cd "$(dirname "$0")/.."

build=$1
flist=${BV_FLIST:-rtl/bv.f}
top=${BV_TOP:-bv_top}
out=build/elab/$build
mkdir -p "$out"
rm -f "$out/latches.txt"

# latches are listed per module before flattening, the other checks run flat
yosys -q -l "$out/yosys.log" -p "
  read_slang --keep-hierarchy --top $top -G NUM_PORTS=$2 -G NUM_PRIOS=$3 -G NUM_CELLS=$4 -f $flist
  hierarchy -check -top $top
  proc
  opt_clean
  tee -q -o $out/latches.txt select -list t:\$*latch* t:\$_DLATCH*
  flatten
  opt_clean
  check -assert
"

# the only latch allowed is the enable latch of each bv_clk_gate
awk -F/ -v build="$build" '
  NF == 2 { total++; count[$1]++; if ($1 !~ /^bv_clk_gate([$]|$)/) { print "elab: unintended latch " $0; bad = 1 } }
  END {
    for (module in count) if (module ~ /^bv_clk_gate/ && count[module] != 1) { print "elab: " module " has " count[module] " latches"; bad = 1 }
    if (!bad) print "elab " build ": " total + 0 " latches, all in bv_clk_gate, no loop, undriven or multiply driven net"
    exit bad
  }' "$out/latches.txt"
