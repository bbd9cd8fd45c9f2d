#!/usr/bin/env bash
# Place and route the Rakvere-SMT layout build
set -euo pipefail

# Usage: pnr.sh [FLOW_VARIABLE=VALUE ...]
# NUM_CORES sets the threads of the flow's steps (3 unless set). A second run
# resumes after the last step that completed; remove build/pnr to start over.
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
out=$root/build/pnr
design=layout_rks_top
cores=${NUM_CORES:-3}
start=$(date +%s)

fail() {
  echo "pnr: FAIL: $*"
  exit 1
}

# Check the tools
[ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not point at the OpenROAD flow scripts"
for tool in make yosys openroad klayout python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
[[ $cores =~ ^[1-9][0-9]*$ ]] || fail "NUM_CORES must be a positive number"

# Avoid the ABC hang seen with a long TMPDIR and a dumb terminal
export TMPDIR=/tmp
[ "${TERM:-dumb}" != dumb ] || export TERM=xterm

# Copy the sources with their times, so that edits during the run do not mix
# in and a resumed run repeats synthesis only when a source changed
mkdir -p "$out/src"
cp -r --preserve=timestamps "$root/rtl" "$out/src/"

# Run the stock flow through the final report
echo "pnr: layout build, $cores cores, flow log in $out/flow.log"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out" \
  RKS_BUILD=layout RKS_ROOT="$out/src" NUM_CORES="$cores" "$@" finish >>"$out/flow.log" 2>&1 || {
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
