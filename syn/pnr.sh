#!/usr/bin/env bash
# Place and route the Rakvere-SMT layout build
set -euo pipefail

# Usage: pnr.sh [FLOW_VARIABLE=VALUE ...]
# NUM_CORES sets the cores of the whole run (2 unless set). The units are
# synthesized first, as make synth does, NUM_CORES unit runs at a time, unless
# their netlists are newer than every RTL file. A second run resumes the
# layout after its last completed step; remove build/pnr to start it over.
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
out=$root/build/pnr
syn=$root/build/syn
design=layout_rks_top
cores=${NUM_CORES:-2}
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

# Avoid the ABC hang seen with a long TMPDIR and a dumb terminal
export TMPDIR=/tmp
[ "${TERM:-dumb}" != dumb ] || export TERM=xterm

# Synthesize the units and the top of the layout build, and time them linked.
# A flat Yosys run of the whole top needs more memory than the units alone.
if [ ! -s "$syn/layout/summary.txt" ] ||
  [ -n "$(find "$root/rtl" -newer "$syn/layout/summary.txt" -print -quit)" ]; then
  echo "pnr: synthesizing the layout build unit by unit"
  NUM_CORES=1 RKS_SYN_JOBS=$cores "$root/syn/build.sh" layout || fail "synthesis failed"
else
  echo "pnr: reusing the unit netlists in $syn"
fi

# Collect the netlists in the order link.sh reads them, the top first
netlists=()
units=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" RKS_BUILD=layout \
  print-RKS_UNITS | sed -n 's/^RKS_UNITS: //p')
[ -n "$units" ] || fail "no unit list in the config"
for dir in "$syn/layout" $(printf "$syn/layout_rks_%s " $units); do
  [ -s "$dir/netlists.txt" ] || fail "no netlist list in $dir"
  while read -r netlist; do
    [ -s "$netlist" ] || fail "missing netlist $netlist"
    netlists+=("$netlist")
  done <"$dir/netlists.txt"
done
echo "pnr: ${#netlists[@]} netlists"

# Run the stock flow from the netlists through the final report
mkdir -p "$out"
echo "pnr: layout on $cores cores, flow log in $out/flow.log"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out" \
  RKS_BUILD=layout RKS_ROOT="$syn/layout/src" NUM_CORES="$cores" \
  SYNTH_NETLIST_FILES="${netlists[*]}" "$@" finish >>"$out/flow.log" 2>&1 || {
  tail -20 "$out/flow.log"
  fail "the flow stopped, see $out/flow.log"
}
echo "pnr: flow done in $(( ($(date +%s) - start + 59) / 60 )) min"

# Read the figures and judge them
if ! python3 "$root/syn/pnr_figures.py" \
  --reports "$out/reports/asap7/$design/base" \
  --logs "$out/logs/asap7/$design/base" | tee "$out/figures.txt"; then
  fail "see the figures above"
fi
