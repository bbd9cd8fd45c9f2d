#!/usr/bin/env bash
# Synthesize and time one Rakvere-SMT unit, or the top with its units as black boxes
set -euo pipefail

# Usage: synth.sh [BUILD [TOP [FLOW_VARIABLE=VALUE ...]]]
build=${1:-full}
top=${2:-rks_top}
shift $(( $# < 2 ? $# : 2 ))
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
name=$build
[ "$top" = rks_top ] || name=${build}_$top
out=$root/build/syn/$name
results=$out/results/asap7/${build}_$top/base
reports=$out/reports/asap7/${build}_$top/base
logs=$out/logs/asap7/${build}_$top/base
figures=$out/results.txt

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

# Check the tools
[ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not point at the OpenROAD flow scripts"
for tool in make yosys openroad sta python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
[ -f "$root/rtl/rks_$build.f" ] || fail "no file list for build $build"

# Avoid the ABC hang seen with a long TMPDIR and a dumb terminal
export TMPDIR=/tmp
[ "${TERM:-dumb}" != dumb ] || export TERM=xterm

# Copy the sources so that edits during a long run do not mix in
echo "synth: $build build, top $top, output in $out"
mkdir -p "$out"
rm -rf "$out/src" "$out/timing" "$results" "$reports" "$logs" "$figures"
mkdir -p "$out/src" "$out/timing"
cp -r "$root/rtl" "$out/src/"

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$out" RKS_BUILD="$build" RKS_TOP="$top" RKS_ROOT="$out/src"
  NUM_CORES="${NUM_CORES:-2}" "$@")

# Run the stock flow to the netlist. The database step is left out, because it
# needs a LEF view of every cell and the units are black boxes in the top run.
echo "synth: running yosys through the flow, log in $out/flow.log"
start=$(date +%s)
"${flow[@]}" "$results/1_2_yosys.v" >"$out/flow.log" 2>&1 || {
  tail -20 "$out/flow.log"
  fail "flow synthesis failed"
}
figure synth_minutes "$(( ($(date +%s) - start + 59) / 60 ))"
figure synth_peak_mb "$(sed -n 's/.*Peak memory: \([0-9]*\)KB.*/\1/p' "$logs/1_2_yosys.log" | awk '{ print int($1 / 1024) }')"

# Cell count and area, leaving out the unit black boxes of the top run
stat=$reports/synth_stat.txt
[ -s "$stat" ] || fail "missing $stat"
[ "$(grep -c '^=== ' "$stat")" = 1 ] || fail "expected one flat module in $stat"
count() {
  awk -v pattern="$1" '
    /^ +[0-9]+ +[0-9.E+]+ cells$/ { cells = $1 }
    /^ +[0-9]+ +- +rks_[a-z]+$/ { boxes += $1 }
    $3 ~ pattern { n += $1 }
    /^   Chip area for module/ { area = $6 }
    END { print (pattern == "cells") ? (cells == "" ? "" : cells - boxes) : (pattern == "area") ? area : n + 0 }
  ' "$stat"
}
figure total_cells "$(count cells)"
figure total_area_um2 "$(count area)"
figure flops "$(count '^(DFF|ASYNC_DFF|SDF)')"
figure latches "$(count '^(DHL|DLL)')"

# Problems found by the flow
check=$reports/synth_check.txt
[ -s "$check" ] || fail "missing $check"
figure check_problems "$(sed -n 's/.*Found and reported \([0-9]*\) problems.*/\1/p' "$check")"
figure logic_loops "$(grep -c -i 'logic loop' "$check" || true)"
[ -s "$results/mem.json" ] || fail "missing $results/mem.json"
figure memories "$(python3 -c '
import json, sys
design = json.load(open(sys.argv[1]))
print(sum(cell["type"].startswith("$mem") for module in design["modules"].values()
          for cell in module.get("cells", {}).values()))' "$results/mem.json")"
ls "$logs"/1_1_*.log "$logs"/1_2_*.log >/dev/null || fail "missing flow logs in $logs"
grep -h -i 'warning' "$logs"/1_*.log | sed 's/[0-9][0-9]*/N/g' | sort | uniq -c | sort -rn >"$out/warnings.txt" || true
figure flow_warnings "$(awk '{ n += $1 } END { print n + 0 }' "$out/warnings.txt")"

# The flow drops initial values silently, so look for them before it does
args=$(sed -e 's/^+incdir+/-I /' -e 's/^+define+/-D /' "$out/src/rtl/rks_$build.f" | tr '\n' ' ')
for unit in $("${flow[@]}" -s print-SYNTH_BLACKBOXES | sed -n 's/^SYNTH_BLACKBOXES: //p'); do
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

# Time the netlist at the slow corner for setup and the fast corner for hold
echo "synth: timing with OpenSTA, log in $out/sta.log"
libs() {
  "${flow[@]}" -s "print-$1" | sed -n "s/^$1: //p"
}
RKS_REPORTS=$out/timing RKS_NETLISTS=$results/1_2_yosys.v RKS_TOP=$top \
  RKS_SDC=$root/syn/rks.sdc RKS_WC_LIBS=$(libs WC_LIB_FILES) RKS_BC_LIBS=$(libs BC_LIB_FILES) \
  sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$out/sta.log" 2>&1 || {
  tail -20 "$out/sta.log"
  fail "OpenSTA failed"
}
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
