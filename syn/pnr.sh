#!/usr/bin/env bash
# Place and route the Rakvere-SMT layout build unit by unit
set -euo pipefail

# Usage: pnr.sh [UNIT ...]
# Every unit of the layout build (all of RKS_UNITS unless named) is laid out
# alone, flat with its parts, RKS_PNR_JOBS units at a time (1 unless set) on
# NUM_CORES cores each (2 unless set), smallest first. RKS_PNR_SYN names a
# synthesis folder to read the unit netlists from instead of build/syn, and
# then nothing is synthesized. RKS_PNR_DIR moves the output from build/pnr. A
# second run resumes every unit after its last completed step.
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
out=${RKS_PNR_DIR:-$root/build/pnr}
syn=${RKS_PNR_SYN:-$root/build/syn}
cores=${NUM_CORES:-2}
jobs=${RKS_PNR_JOBS:-1}
start=$(date +%s)

fail() {
  echo "pnr: FAIL: $*"
  exit 1
}

# Check the tools
[ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not point at the OpenROAD flow scripts"
for tool in make yosys openroad sta klayout python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
[[ $cores =~ ^[1-9][0-9]*$ ]] || fail "NUM_CORES must be a positive number"
[[ $jobs =~ ^[1-9][0-9]*$ ]] || fail "RKS_PNR_JOBS must be a positive number"

# Avoid the ABC hang seen with a long TMPDIR and a dumb terminal
export TMPDIR=/tmp
[ "${TERM:-dumb}" != dumb ] || export TERM=xterm

# Read a variable of the layout build's flow configuration
setting() {
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" RKS_BUILD=layout \
    "print-$1" | sed -n "s/^$1: //p"
}

all_units=$(setting RKS_UNITS)
[ -n "$all_units" ] || fail "no unit list in the config"
units=${*:-$all_units}

# Synthesize the layout build unit by unit as make synth does, unless its
# netlists are newer than every RTL file or come from another folder
if [ -n "${RKS_PNR_SYN:-}" ]; then
  echo "pnr: reading the unit netlists in $syn"
elif [ ! -s "$syn/layout/summary.txt" ] ||
  [ -n "$(find "$root/rtl" -newer "$syn/layout/summary.txt" -print -quit)" ]; then
  echo "pnr: synthesizing the layout build unit by unit"
  NUM_CORES=1 RKS_SYN_JOBS=$cores "$root/syn/build.sh" layout || fail "synthesis failed"
else
  echo "pnr: reusing the unit netlists in $syn"
fi

# Check every unit's synthesis and order the units by cell count
sized=()
for unit in $units; do
  figures=$syn/layout_rks_$unit/results.txt
  [ -f "$figures" ] && grep -q '^status complete$' "$figures" ||
    fail "the synthesis of rks_$unit did not complete, see $figures"
  sized+=("$(awk '$1 == "total_cells" { print $2 }' "$figures") $unit")
done
order=$(printf '%s\n' "${sized[@]}" | sort -n | awk '{ print $2 }')

# Write each unit's port budgets from the linked timing of the whole layout
# build, so that a unit run sees at its ports the slack of the linked design
budgets=$out/budgets
if [ ! -s "$budgets/done.txt" ] || [ "$syn/layout/summary.txt" -nt "$budgets/done.txt" ]; then
  linked=()
  for dir in "$syn/layout" $(printf "$syn/layout_rks_%s " $all_units); do
    [ -s "$dir/netlists.txt" ] || fail "no netlist list in $dir"
    while read -r netlist; do
      [ -s "$netlist" ] || fail "missing netlist $netlist"
      linked+=("$netlist")
    done <"$dir/netlists.txt"
  done
  echo "pnr: writing the port budgets from ${#linked[@]} linked netlists"
  rm -rf "$budgets"
  mkdir -p "$out"
  RKS_BUDGETS=$budgets RKS_NETLISTS="${linked[*]}" RKS_SDC=$root/syn/rks.sdc \
    RKS_WC_LIBS=$(setting WC_LIB_FILES) RKS_BC_LIBS=$(setting BC_LIB_FILES) \
    sta -no_init -no_splash -exit "$root/syn/budget.tcl" >"$out/budgets.log" 2>&1 || {
    tail -5 "$out/budgets.log"
    fail "the port budgets could not be written, see $out/budgets.log"
  }
  date >"$budgets/done.txt"
fi
for unit in $units; do
  [ -s "$budgets/rks_$unit.sdc" ] || fail "no port budgets for rks_$unit in $budgets"
done

# Lay out one unit from its netlists and its own copy of the sources
layout() {
  local unit=$1 dir=$syn/layout_rks_$1 work=$out/rks_$1 began netlists
  began=$(date +%s)
  [ -s "$dir/netlists.txt" ] || { echo "pnr: FAIL rks_$unit, no netlist list in $dir"; return 1; }
  netlists=$(paste -s -d ' ' "$dir/netlists.txt")
  mkdir -p "$work"
  echo "pnr: start rks_$unit, log in $work/flow.log"
  if make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
    RKS_BUILD=layout RKS_TOP="rks_$unit" RKS_ROOT="$dir/src" NUM_CORES="$cores" \
    RKS_BUDGET_SDC="$budgets/rks_$unit.sdc" SYNTH_NETLIST_FILES="$netlists" finish >>"$work/flow.log" 2>&1; then
    echo "pnr: done rks_$unit in $(( ($(date +%s) - began + 59) / 60 )) min"
  else
    echo "pnr: FAIL rks_$unit after $(( ($(date +%s) - began + 59) / 60 )) min, see $work/flow.log"
    tail -5 "$work/flow.log"
    return 1
  fi
}
export -f layout
export root out syn cores budgets FLOW_HOME

# Run the units, smallest first
mkdir -p "$out"
echo "pnr: $(echo $order | wc -w) units, $jobs at a time on $cores cores each"
failed=0
echo "$order" | xargs -P "$jobs" -n 1 bash -c 'layout "$1"' layout || failed=1
echo "pnr: wall time $(( ($(date +%s) - start + 59) / 60 )) min"

# Read the figures of every unit and judge them
# shellcheck disable=SC2086
python3 "$root/syn/pnr_figures.py" "$out" $order | tee "$out/figures.txt" || failed=1
(( failed == 0 )) || fail "see the messages above"
echo "pnr: PASS"
