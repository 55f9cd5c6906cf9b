#!/usr/bin/env bash
# usage: scripts/lint.sh verilator|slang BUILD NUM_PORTS NUM_PRIOS NUM_CELLS
set -euo pipefail
cd "$(dirname "$0")/.."

tool=$1
build=$2
params=(NUM_PORTS="$3" NUM_PRIOS="$4" NUM_CELLS="$5")
flist=${BV_FLIST:-rtl/bv.f}
top=${BV_TOP:-bv_top}
waivers=scripts/lint_waivers.txt
out=build/lint/$tool-$build
mkdir -p "$out"

# waivers are lines of tool, rule, file pattern, message pattern and reason
if awk 'NF > 0 && ($1 !~ /^(verilator|slang)$/ || NF < 5) { print FILENAME ":" FNR ": " $0; bad = 1 } END { exit !bad }' "$waivers"; then
  echo "lint: malformed waiver, each line needs tool, rule, file, match and a reason" >&2
  exit 1
fi

# every waiver sits in the waiver file, where it carries its reason
if grep -rnE 'lint_off|pragma +diagnostic' rtl; then
  echo "lint: inline waivers found, move them to $waivers" >&2
  exit 1
fi

case $tool in
  verilator)
    {
      echo '`verilator_config'
      awk '$1 == "verilator" { printf "lint_off -rule %s -file \"*%s\" -match \"%s\"\n", $2, $3, $4 }' "$waivers"
    } > "$out/waivers.vlt"
    verilator --lint-only -Wall --quiet-stats --top-module "$top" \
      "${params[@]/#/-G}" "$out/waivers.vlt" -f "$flist" 2>&1 | tee "$out/lint.log"
    ;;
  slang)
    mapfile -t off < <(awk '$1 == "slang" { print "-Wno-" $2 }' "$waivers")
    slang -q --top "$top" "${params[@]/#/-G}" -Wextra -Werror "${off[@]}" \
      -f "$flist" 2>&1 | tee "$out/lint.log"
    ;;
  *)
    echo "lint: unknown tool $tool" >&2
    exit 1
    ;;
esac
echo "lint $tool $build: clean"
