#!/usr/bin/env bash
# Synthesize and time one Rakvere-SMT build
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

# Run the stock flow to the synthesized database
echo "synth: running yosys through the flow, log in $out/flow.log"
start=$(date +%s)
"${flow[@]}" synth >"$out/flow.log" 2>&1 || {
  tail -20 "$out/flow.log"
  fail "flow synthesis failed"
}
figure synth_minutes "$(( ($(date +%s) - start + 59) / 60 ))"

# Area and cell count per unit, from the hierarchy table of the statistics
stat=$reports/synth_stat.txt
[ -s "$stat" ] || fail "missing $stat"
awk -v top="$top" '
  /^ +[0-9]+ +[0-9.E+]+ cells$/ && !(top in count) { count[top] = $1 }
  /^   Chip area for module/ {
    name = $5; gsub(/[\\\047:]/, "", name); sub(/\$.*/, "", name); area[name] = $6
  }
  /^   Chip area for top module/ { area[top] = $7 }
  /=== design hierarchy ===/ { in_table = 1; next }
  in_table && /^ +[0-9]+ +[0-9.E+]+ +[^ ]+$/ {
    name = $3; sub(/\$.*/, "", name); sub(/^\\/, "", name); count[name] = $1
    if (name != top) order[++rows] = name
    next
  }
  in_table && /^ *$/ && rows > 0 { in_table = 0 }
  END {
    printf "%-12s %9d %12.1f\n", top, count[top], area[top]
    for (i = 1; i <= rows; i++) {
      printf "%-12s %9d %12.1f\n", order[i], count[order[i]], area[order[i]]
    }
  }
' "$stat" >"$out/area.txt"
grep -q "^$top  *[1-9][0-9]*  *[0-9]" "$out/area.txt" || fail "no cell count or area for $top in $stat"
echo "synth: unit, cells, area (um2)"
sed 's/^/synth:   /' "$out/area.txt"
total_area=$(awk -v top="$top" '$1 == top { print $3 }' "$out/area.txt")
figure total_cells "$(awk -v top="$top" '$1 == top { print $2 }' "$out/area.txt")"
figure total_area_um2 "$total_area"

# Share of rks_alloc against the requirement of at most 3%
if [ "$top" = rks_top ]; then
  alloc_area=$(awk '$1 == "rks_alloc" { print $3 }' "$out/area.txt")
  figure alloc_area_um2 "$alloc_area"
  figure alloc_share_pct "$(awk -v a="$alloc_area" -v t="$total_area" 'BEGIN { printf "%.2f", 100 * a / t }')"
  figure alloc_target "$(awk -v a="$alloc_area" -v t="$total_area" 'BEGIN { print (a <= 0.03 * t) ? "met" : "missed" }')"
fi

# Flops and latches over the whole design
cell_sum() {
  awk -v pattern="$1" -v hierarchy="$(grep -c '=== design hierarchy ===' "$stat")" '
    /=== design hierarchy ===/ { in_top = 1 }
    (in_top || hierarchy == 0) && $3 ~ pattern { n += $1 }
    END { print n + 0 }
  ' "$stat"
}
figure flops "$(cell_sum '^(DFF|ASYNC_DFF|SDF)')"
figure latches "$(cell_sum '^(DHL|DLL)')"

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
(cd "$out/src" && yosys -q -l "$out/init.log" -p "
  read_slang -D SYNTHESIS --ignore-assertions $args --top $top;
  tee -o $out/init.txt select -count a:init") >/dev/null || fail "initial value check did not run"
figure initial_values "$(sed -n 's/^\([0-9]*\) objects\.$/\1/p' "$out/init.txt")"

# Time the netlist at the slow corner for setup and the fast corner for hold
echo "synth: timing with OpenSTA, log in $out/sta.log"
libs() {
  "${flow[@]}" -s "print-$1" | sed -n "s/^$1: //p"
}
RKS_REPORTS=$out/timing RKS_NETLIST=$results/1_2_yosys.v RKS_TOP=$top \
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
echo "synth: figures written to $figures"
