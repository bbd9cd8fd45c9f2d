#!/usr/bin/env bash
# Place and route the Rakvere-SMT layout build unit by unit
set -euo pipefail

# Usage: pnr.sh [UNIT ...]
# Every unit of the layout build (all of RKS_UNITS unless named) is laid out
# alone. A unit that fits one run (RKS_PNR_MAX_CELLS in the config) is laid out
# flat with its parts. A larger unit has each of its parts laid out once and
# hardened, and is then laid out around them as macros. A run above that size
# is refused. The runs of all units share RKS_PNR_JOBS slots (2 unless set) on
# NUM_CORES cores each (3 unless set), the longest chain of runs first.
# RKS_PNR_SYN names a synthesis folder to read the unit netlists from
# instead of build/syn, and then nothing is synthesized. RKS_PNR_DIR moves the
# output from build/pnr. A second run resumes every unit and part after its
# last completed step. RKS_PNR_PARTS_ONLY=1 hardens the parts of the
# hierarchical units and leaves out the units themselves, for a unit whose own
# run must wait for memory. Calls with other units may share an output
# folder, and each prints the figures of every unit planned there so far to
# figures.txt.
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
out=${RKS_PNR_DIR:-$root/build/pnr}
syn=${RKS_PNR_SYN:-$root/build/syn}
cores=${NUM_CORES:-3}
jobs=${RKS_PNR_JOBS:-2}
parts_only=${RKS_PNR_PARTS_ONLY:-0}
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
max_cells=$(setting RKS_PNR_MAX_CELLS)
[[ $max_cells =~ ^[1-9][0-9]*$ ]] || fail "no run size limit (RKS_PNR_MAX_CELLS) in the config"
corner=$(setting CORNER)
[ -n "$corner" ] || fail "no mapping corner in the config"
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

# Check every unit's synthesis
for unit in $units; do
  figures=$syn/layout_rks_$unit/results.txt
  [ -f "$figures" ] && grep -q '^status complete$' "$figures" ||
    fail "the synthesis of rks_$unit did not complete, see $figures"
done

# Write the port budgets of every unit and part from the linked timing of the
# whole layout build, so that a layout run sees at its ports the slack of the
# linked design
budgets=$out/budgets
if [ ! -s "$budgets/done.txt" ] || [ "$syn/layout/summary.txt" -nt "$budgets/done.txt" ] ||
  [ "$root/syn/budget.tcl" -nt "$budgets/done.txt" ]; then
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

# Plan every unit: flat when the unit with its parts fits one run, otherwise
# with its parts hardened first, largest first, each of them and the rest of
# the unit within the limit. A unit with a run above the limit is not laid out.
plan=$out/plan.txt
planned_now=()
refused=()
mkdir -p "$out"
for unit in $units; do
  dir=$syn/layout_rks_$unit
  [ -s "$budgets/rks_$unit.sdc" ] || fail "no port budgets for rks_$unit in $budgets"
  total=$(awk '$1 == "total_cells" { print $2 }' "$dir/results.txt")
  if (( total <= max_cells )); then
    planned_now+=("rks_$unit flat")
    continue
  fi
  [ -s "$dir/designs.txt" ] || fail "no design sizes of rks_$unit in $dir/designs.txt"
  mapfile -t parts < <(awk -v unit="rks_$unit" '$1 != unit { print $2, $1 }' "$dir/designs.txt" |
    sort -rn | awk '{ print $2 }')
  over=$(awk -v max="$max_cells" '$2 > max { printf " %s (%d cells)", $1, $2 }' "$dir/designs.txt")
  if (( ${#parts[@]} == 0 )) || [ -n "$over" ]; then
    echo "pnr: FAIL rks_$unit ($total cells) is not laid out: above $max_cells cells in one run:${over:- rks_$unit, which has no parts}"
    refused+=("$unit")
    planned_now+=("rks_$unit refused")
    continue
  fi
  for part in "${parts[@]}"; do
    [ -s "$budgets/$part.sdc" ] || fail "no port budgets for $part in $budgets"
  done
  planned_now+=("rks_$unit blocks ${parts[*]}")
done
printf 'pnr: plan %s\n' "${planned_now[@]}"

# Record the plan of the named units beside those of earlier calls on the
# same folder, because several calls with other units may share it
(
  flock 9
  touch "$plan"
  { grep -v -E "^rks_($(tr ' ' '|' <<<"$units")) " "$plan" || true
    printf '%s\n' "${planned_now[@]}"; } >"$plan.new"
  mv "$plan.new" "$plan"
) 9>"$out/plan.lock"

# Run the flow on one design of a unit's folder
flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$1" \
    RKS_BUILD=layout RKS_ROOT="$2" NUM_CORES="$cores" "${@:3}"
}

# Harden one part of a unit into a macro, with its abstract and a timing model
# per corner
harden() {
  local unit=$1 part=$2 dir=$syn/layout_rks_$1 work=$out/rks_$1 began netlist log
  began=$(date +%s)
  mkdir -p "$work"
  netlist=$(grep "/layout_$part/base/1_2_yosys.v\$" "$dir/netlists.txt") || {
    echo "pnr: FAIL rks_$unit, no netlist of $part in $dir/netlists.txt"
    return 1
  }
  log=$work/flow_$part.log
  echo "pnr: start $part of rks_$unit, log in $log"
  flow "$work" "$dir/src" RKS_TOP="rks_$unit" RKS_PART="$part" RKS_MACRO=1 \
    DESIGN_NAME="$part" DESIGN_NICKNAME="layout_rks_${unit}_$part" \
    RKS_BUDGET_SDC="$budgets/$part.sdc" SYNTH_NETLIST_FILES="$netlist" \
    generate_abstract >>"$log" 2>&1 || {
    echo "pnr: FAIL $part of rks_$unit after $(( ($(date +%s) - began + 59) / 60 )) min, see $log"
    tail -5 "$log"
    return 1
  }

  # The flow's BLOCKS option reads a block's model as <block>_typ.lib,
  # while its abstract step writes one model per corner when CORNERS is
  # set. Link the model of the mapping corner under that name.
  ln -sf "${part}_$corner.lib" "$work/results/asap7/layout_rks_${unit}_$part/base/${part}_typ.lib"
  echo "pnr: hardened $part of rks_$unit in $(( ($(date +%s) - began + 59) / 60 )) min"
}

# Lay out one unit from its netlists and its own copy of the sources, flat
# with its parts or around their hardened macros
layout() {
  local unit=$1 mode=$2 parts="${*:3}" dir work began netlist
  dir=$syn/layout_rks_$unit
  work=$out/rks_$unit
  began=$(date +%s)
  mkdir -p "$work"
  echo "pnr: start rks_$unit ($mode), log in $work/flow.log"
  if [ "$mode" = flat ]; then
    netlist=$(paste -s -d ' ' "$dir/netlists.txt")
  else
    netlist=$(head -1 "$dir/netlists.txt")
  fi
  if flow "$work" "$dir/src" RKS_TOP="rks_$unit" BLOCKS="$parts" \
    RKS_BUDGET_SDC="$budgets/rks_$unit.sdc" SYNTH_NETLIST_FILES="$netlist" finish >>"$work/flow.log" 2>&1; then
    echo "pnr: done rks_$unit in $(( ($(date +%s) - began + 59) / 60 )) min"
  else
    echo "pnr: FAIL rks_$unit after $(( ($(date +%s) - began + 59) / 60 )) min, see $work/flow.log"
    tail -5 "$work/flow.log"
    return 1
  fi
}

# Every flow run of the plan, longest chain first: each part of a unit laid
# out around macros (once, however many instances use it) ranks by its own
# cells and those of its unit, each flat unit by its cells, and each unit
# around macros, which waits for its parts, by its own cells
runs=()
for line in "${planned_now[@]}"; do
  read -r unit mode parts <<<"$line"
  unit=${unit#rks_}
  dir=$syn/layout_rks_$unit
  case $mode in
    flat)
      runs+=("$(awk '$1 == "total_cells" { print $2 }' "$dir/results.txt") flat $unit")
      ;;
    blocks)
      rest=$(awk -v unit="rks_$unit" '$1 == unit { print $2 }' "$dir/designs.txt")
      (( parts_only == 0 )) || rest=0
      for part in $parts; do
        runs+=("$(awk -v part="$part" -v rest="$rest" '$1 == part { print $2 + rest }' "$dir/designs.txt") part $unit $part")
      done
      (( parts_only == 1 )) || runs+=("$rest blocks $unit $parts")
      ;;
  esac
done
mapfile -t runs < <(printf '%s\n' "${runs[@]}" | sed '/^$/d' | sort -k1,1nr)

# Start the largest run that is ready whenever one of RKS_PNR_JOBS slots is
# free. A unit around macros is ready when its parts are hardened, and is
# given up when one of them failed.
status=$out/status
mkdir -p "$status"
failed=0
(( ${#refused[@]} == 0 )) || failed=1
running=0
echo "pnr: ${#runs[@]} runs, $jobs at a time on $cores cores each"
run_one() {
  local kind=$1 unit=$2 name
  shift 2
  name=rks_$unit
  [ "$kind" != part ] || name=$1
  rm -f "$status/$name"
  case $kind in
    part) harden "$unit" "$1" ;;
    flat) layout "$unit" flat ;;
    blocks) layout "$unit" blocks "$@" ;;
  esac && echo pass >"$status/$name" || echo fail >"$status/$name"
}
while (( ${#runs[@]} > 0 || running > 0 )); do
  next=-1
  if (( running < jobs )); then
    for i in "${!runs[@]}"; do
      read -r _ kind unit parts <<<"${runs[$i]}"
      if [ "$kind" = blocks ]; then
        verdicts=$(for part in $parts; do cat "$status/$part" 2>/dev/null || echo wait; done | sort -u)
        if grep -q fail <<<"$verdicts"; then
          echo "pnr: FAIL rks_$unit, a part was not hardened"
          failed=1
          unset 'runs[i]'
          continue
        fi
        [ "$verdicts" = pass ] || continue
      fi
      next=$i
      break
    done
  fi
  if (( next >= 0 )); then
    read -r _ kind unit parts <<<"${runs[$next]}"
    unset 'runs[next]'
    runs=("${runs[@]}")
    run_one "$kind" "$unit" $parts &
    running=$(( running + 1 ))
  elif (( running > 0 )); then
    wait -n || true
    running=$(( running - 1 ))
  else
    printf 'pnr: FAIL never ready: %s\n' "${runs[@]}"
    failed=1
    break
  fi
done
grep -l fail "$status"/* 2>/dev/null | sed 's|.*/|pnr: failed run |' && failed=1
echo "pnr: wall time $(( ($(date +%s) - start + 59) / 60 )) min"

# Read the figures of every unit and part planned in the folder, by this call
# or an earlier one, refused units included, and judge them
rows=()
for unit in $(sed -n 's/^rks_\([a-z0-9]*\) .*/\1/p' "$plan" | while read -r unit; do
  echo "$(awk '$1 == "total_cells" { print $2 }' "$syn/layout_rks_$unit/results.txt") $unit"
done | sort -n | awk '{ print $2 }'); do
  rows+=("$unit")
  for part in $(sed -n "s/^rks_$unit blocks //p" "$plan"); do
    rows+=("$unit/$part")
  done
done
python3 "$root/syn/pnr_figures.py" "$out" "${rows[@]}" | tee "$out/figures.txt" || failed=1
(( failed == 0 )) || fail "see the messages above"
echo "pnr: PASS"
