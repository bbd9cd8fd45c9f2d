#!/usr/bin/env bash
# Elaborate one build in Yosys and fail on latches, loops and bad nets
set -euo pipefail

filelist=$1
log=$2
export TMPDIR=/tmp

command -v yosys >/dev/null || { echo "elab: yosys not found"; exit 1; }

# Turn the Verilator-style file list into read_slang arguments
args=$(sed -e 's/^+incdir+/-I /' -e 's/^+define+/-D /' "$filelist" | tr '\n' ' ')

echo "elab: reading $filelist"
yosys -l "$log" -q -p "
  read_slang -D SYNTHESIS $args --top rks_top;
  hierarchy -check -top rks_top;
  proc;
  flatten;
  opt_clean;
  check -assert -noinit;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  stat
" >/dev/null || { echo "elab: failed, see $log"; grep -iE "error|warning" "$log" | head -20; exit 1; }

# Report the size so that a silent empty design is visible
cells=$(awk '/^ +[0-9]+ +cells$/ {n=$1} END {print n+0}' "$log")
echo "elab: $filelist elaborated, $cells cells before synthesis"
[ "$cells" -gt 0 ] || { echo "elab: no cells"; exit 1; }
