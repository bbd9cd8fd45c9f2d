#!/usr/bin/env bash
# Synthesize and time one Rakvere-SMT unit, or the top with its units as black boxes
set -euo pipefail

# Usage: synth.sh [BUILD [TOP [FLOW_VARIABLE=VALUE ...]]]
# A unit's parts and the unit itself run NUM_CORES at a time (2 unless set).
build=${1:-full}
top=${2:-rks_top}
shift $(( $# < 2 ? $# : 2 ))
extra=("$@")
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
name=$build
[ "$top" = rks_top ] || name=${build}_$top
out=$root/build/syn/$name
figures=$out/results.txt
cores=${NUM_CORES:-2}
start=$(date +%s)

fail() {
  echo "synth: FAIL: $*"
  exit 1
}

# Record one figure and print it
figure() {
  [ -n "$2" ] || fail "no value for $1"
  echo "$1 $2" >>"$figures"
  echo "synth: $1 = $2"
}

# Flow folders of one design, the unit itself or one of its parts
results() {
  echo "$out/results/asap7/${build}_$1/base"
}
reports() {
  echo "$out/reports/asap7/${build}_$1/base"
}
logs() {
  echo "$out/logs/asap7/${build}_$1/base"
}

# Check the tools
[ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not point at the OpenROAD flow scripts"
for tool in make yosys openroad sta python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
[ -f "$root/rtl/rks_$build.f" ] || fail "no file list for build $build"
[[ $cores =~ ^[1-9][0-9]*$ ]] || fail "NUM_CORES must be a positive number"

# Avoid the ABC hang seen with a long TMPDIR and a dumb terminal
export TMPDIR=/tmp
[ "${TERM:-dumb}" != dumb ] || export TERM=xterm

# Copy the sources so that edits during a long run do not mix in
echo "synth: $build build, top $top, output in $out"
rm -rf "$out"
mkdir -p "$out/src" "$out/timing"
cp -r "$root/rtl" "$out/src/"

flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$out" RKS_BUILD="$build" RKS_TOP="$top" RKS_ROOT="$out/src" \
    NUM_CORES=1 "$@" "${extra[@]}"
}

# Read the design and split off its parts. The database step of the flow is
# left out, because it needs a LEF view of every cell and the top run has the
# units as black boxes.
echo "synth: reading the design, log in $out/flow.log"
flow RKS_PART_LIST="$out/parts.txt" "$(results "$top")/1_1_yosys_canonicalize.rtlil" \
  >"$out/flow.log" 2>&1 || {
  tail -20 "$out/flow.log"
  fail "reading the design failed"
}
[ -f "$out/parts.txt" ] || : >"$out/parts.txt"
mapfile -t parts < <(awk '{ print $1 }' "$out/parts.txt")
declare -A instances=(["$top"]=1)
while read -r part count; do
  instances[$part]=$count
done <"$out/parts.txt"
echo "synth: ${#parts[@]} parts: $(awk '{ printf " %s (%d instances)", $1, $2 }' "$out/parts.txt")"

# Map one design: the unit itself, or one part in two steps because the part
# becomes the top only after the unit is read
map() {
  local design=$1 began log
  began=$(date +%s)
  if [ "$design" = "$top" ]; then
    log=$out/flow.log
    flow "$(results "$top")/1_2_yosys.v" >>"$log" 2>&1 || {
      echo "synth: FAIL $design, log in $log"
      tail -5 "$log"
      return 1
    }
  else
    log=$out/flow_$design.log
    { flow RKS_PART="$design" "$(results "$design")/1_1_yosys_canonicalize.rtlil" &&
      flow RKS_PART="$design" DESIGN_NAME="$design" "$(results "$design")/1_2_yosys.v"; } \
      >"$log" 2>&1 || {
      echo "synth: FAIL part $design, log in $log"
      tail -5 "$log"
      return 1
    }
  fi
  echo "synth: mapped $design in $(( ($(date +%s) - began + 59) / 60 )) min"
}

# Map the unit and its parts, NUM_CORES at a time
echo "synth: mapping ${#parts[@]} parts and $top, $cores at a time"
running=0
failed=0
for design in "$top" "${parts[@]}"; do
  while (( running >= cores )); do
    wait -n || failed=1
    running=$(( running - 1 ))
  done
  map "$design" &
  running=$(( running + 1 ))
done
while (( running > 0 )); do
  wait -n || failed=1
  running=$(( running - 1 ))
done
(( failed == 0 )) || fail "mapping failed, see the messages above"
figure synth_minutes "$(( ($(date +%s) - start + 59) / 60 ))"

# Cell count, area and flow checks of one design, leaving out black boxes,
# with the number of its instances in the unit
measure() {
  local design=$1 stat check peak
  stat=$(reports "$design")/synth_stat.txt
  check=$(reports "$design")/synth_check.txt
  [ -s "$stat" ] || fail "missing $stat"
  [ -s "$check" ] || fail "missing $check"
  [ "$(grep -c '^=== ' "$stat")" = 1 ] || fail "expected one flat module in $stat"
  [ -s "$(results "$design")/mem.json" ] || fail "missing mem.json of $design"
  ls "$(logs "$design")"/1_1_*.log "$(logs "$design")"/1_2_*.log >/dev/null ||
    fail "missing flow logs of $design"
  peak=$(sed -n 's/.*Peak memory: \([0-9]*\)KB.*/\1/p' "$(logs "$design")/1_2_yosys.log")
  [ -n "$peak" ] || fail "no peak memory in the log of $design"
  awk -v design="$design" -v peak="$peak" -v count="${instances[$design]}" '
    /^ +[0-9]+ +[0-9.E+]+ cells$/ { cells = $1 }
    /^ +[0-9]+ +- +rks_[a-z0-9_]+$/ { boxes += $1 }
    $3 ~ /^(DFF|ASYNC_DFF|SDF)/ { flops += $1 }
    $3 ~ /^(DHL|DLL)/ { latches += $1 }
    /^   Chip area for module/ { area = $6 }
    END {
      if (cells == "" || area == "") exit 1
      printf "%s %d %s %d %d %d %d\n", design, cells - boxes, area, flops, latches, int(peak / 1024), count
    }
  ' "$stat" >>"$out/designs.txt" || fail "cannot read the cell count or area in $stat"
  sed -n 's/.*Found and reported \([0-9]*\) problems.*/\1/p' "$check" >>"$out/problems.txt"
  grep -c -i 'logic loop' "$check" >>"$out/loops.txt" || true
  python3 -c '
import json, sys
design = json.load(open(sys.argv[1]))
print(sum(cell["type"].startswith("$mem") for module in design["modules"].values()
          for cell in module.get("cells", {}).values()))' "$(results "$design")/mem.json" >>"$out/memories.txt"
  grep -h -i 'warning' "$(logs "$design")"/1_*.log >>"$out/warning_lines.txt" || true
}
rm -f "$out"/{designs,problems,loops,memories,warning_lines}.txt
for design in "$top" "${parts[@]}"; do
  measure "$design"
done
[ "$(wc -l <"$out/problems.txt")" = $(( ${#parts[@]} + 1 )) ] || fail "a check report has no problem count"
# Sum a column of a file, each line weighted by another column when one is
# named (the instance count of designs.txt)
sum() {
  awk -v column="$2" -v weight="${3:-0}" '
    { n += $column * (weight ? $weight : 1) }
    END { if (column == 3) printf "%.6f\n", n; else printf "%d\n", n }' "$1"
}
figure synth_peak_mb "$(awk '$6 > n { n = $6 } END { print n + 0 }' "$out/designs.txt")"
figure parts "${#parts[@]}"
figure total_cells "$(sum "$out/designs.txt" 2 7)"
figure total_area_um2 "$(sum "$out/designs.txt" 3 7)"
figure flops "$(sum "$out/designs.txt" 4 7)"
figure latches "$(sum "$out/designs.txt" 5 7)"
figure check_problems "$(sum "$out/problems.txt" 1)"
figure logic_loops "$(sum "$out/loops.txt" 1)"
figure memories "$(sum "$out/memories.txt" 1)"
sed 's/[0-9][0-9]*/N/g' "$out/warning_lines.txt" | sort | uniq -c | sort -rn >"$out/warnings.txt"
figure flow_warnings "$(awk '{ n += $1 } END { print n + 0 }' "$out/warnings.txt")"
{
  printf '%-36s %10s %14s %8s %8s %10s\n' design cells "area (um2)" flops "peak MB" instances
  awk '{ printf "%-36s %10d %14.1f %8d %8d %10d\n", $1, $2, $3, $4, $6, $7 }' "$out/designs.txt"
} >"$out/designs.rpt"
sed 's/^/synth:   /' "$out/designs.rpt"

# List the netlists of the unit for link.sh, the unit first
for design in "$top" "${parts[@]}"; do
  echo "$(results "$design")/1_2_yosys.v"
done >"$out/netlists.txt"

# The flow drops initial values silently, so look for them before it does
args=$(sed -e 's/^+incdir+/-I /' -e 's/^+define+/-D /' "$out/src/rtl/rks_$build.f" | tr '\n' ' ')
for unit in $(flow -s print-SYNTH_BLACKBOXES | sed -n 's/^SYNTH_BLACKBOXES: //p'); do
  args="$args --blackboxed-module $unit"
done
(cd "$out/src" && yosys -q -l "$out/init.log" -p "
  read_slang -D SYNTHESIS --ignore-assertions $args --top $top;
  tee -o $out/init.txt select -count a:init") >/dev/null || fail "initial value check did not run"
figure initial_values "$(sed -n 's/^\([0-9]*\) objects\.$/\1/p' "$out/init.txt")"

# Leave the top to link.sh, which times it with the unit netlists
if [ "$top" = rks_top ]; then
  figure status complete
  exit 0
fi

# Time the unit with its parts at the slow corner for setup and the fast corner for hold
echo "synth: timing with OpenSTA, log in $out/sta.log"
libs() {
  flow -s "print-$1" | sed -n "s/^$1: //p"
}
RKS_REPORTS=$out/timing RKS_NETLISTS="$(tr '\n' ' ' <"$out/netlists.txt")" RKS_TOP=$top \
  RKS_SDC=$root/syn/rks.sdc RKS_WC_LIBS=$(libs WC_LIB_FILES) RKS_BC_LIBS=$(libs BC_LIB_FILES) \
  sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$out/sta.log" 2>&1 || {
  tail -20 "$out/sta.log"
  fail "OpenSTA failed"
}
if grep -q 'STA-0198' "$out/sta.log"; then
  grep 'STA-0198' "$out/sta.log" | head -5
  fail "a part was left unlinked"
fi
summary=$out/timing/summary.rpt
[ -s "$summary" ] || fail "missing $summary"
figure setup_wns_ps "$(awk '/^worst slack max/ { print $4 }' "$summary")"
figure setup_tns_ps "$(awk '/^tns max/ { print $3 }' "$summary")"
figure hold_wns_ps "$(awk '/^worst slack min/ { print $4 }' "$summary")"
figure hold_tns_ps "$(awk '/^tns min/ { print $3 }' "$summary")"
figure setup_violations "$(grep -c 'VIOLATED' "$out/timing/setup_violators.rpt" || true)"
figure hold_violations "$(grep -c 'VIOLATED' "$out/timing/hold_violators.rpt" || true)"
figure check_setup_lines "$(grep -c . "$out/timing/check_setup.rpt" || true)"
figure sta_loops "$(grep -c -i 'loop' "$out/timing/check_setup.rpt" || true)"

# Ten worst setup endpoints
[ -s "$out/timing/setup_worst10.rpt" ] || fail "missing setup_worst10.rpt"
echo "synth: ten worst setup endpoints (slow corner)"
sed 's/^/synth:   /' "$out/timing/setup_worst10.rpt"
figure status complete
