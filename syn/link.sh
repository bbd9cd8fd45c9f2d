#!/usr/bin/env bash
# Time one Rakvere-SMT build with its unit netlists linked
set -euo pipefail

# Usage: link.sh [BUILD]
build=${1:-full}
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
out=$root/build/syn/$build
timing=$out/linked
summary=$out/summary.txt

fail() {
  echo "link: FAIL: $*"
  exit 1
}

# Check the tools and read the unit list and libraries from the config
[ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not point at the OpenROAD flow scripts"
command -v sta >/dev/null || fail "sta not found"
setting() {
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out" \
    RKS_BUILD="$build" "print-$1" | sed -n "s/^$1: //p"
}
units=$(setting RKS_UNITS)
[ -n "$units" ] || fail "no unit list in the config"

# Collect the netlists of the top and of every unit with its parts, and their
# cell count and area
rm -rf "$timing" "$summary"
mkdir -p "$timing"
netlists=()
for top in rks_top $(printf 'rks_%s ' $units); do
  dir=$root/build/syn/$build
  [ "$top" = rks_top ] || dir=${dir}_$top
  figures=$dir/results.txt
  grep -q '^status complete$' "$figures" || fail "the $top run did not complete, see $figures"
  [ -s "$dir/netlists.txt" ] || fail "no netlist list of $top in $dir"
  while read -r netlist; do
    [ -s "$netlist" ] || fail "missing netlist $netlist of $top"
    netlists+=("$netlist")
  done <"$dir/netlists.txt"
  awk -v top="$top" '
    $1 == "total_cells" { cells = $2 }
    $1 == "total_area_um2" { area = $2 }
    END { if (cells != "" && area != "") print top, cells, area }
  ' "$figures" >>"$timing/units.txt"
  grep -q "^$top " "$timing/units.txt" || fail "no cell count or area for $top in $figures"
done

# Time the linked design at the slow corner for setup and the fast corner for hold
echo "link: timing the $build build from ${#netlists[@]} netlists, log in $timing/sta.log"
start=$(date +%s)
RKS_REPORTS=$timing RKS_NETLISTS="${netlists[*]}" RKS_TOP=rks_top RKS_SDC=$root/syn/rks.sdc \
  RKS_WC_LIBS=$(setting WC_LIB_FILES) RKS_BC_LIBS=$(setting BC_LIB_FILES) \
  /usr/bin/time -o "$timing/sta.time" -f '%M' \
  sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$timing/sta.log" 2>&1 || {
  tail -20 "$timing/sta.log"
  fail "OpenSTA failed"
}
minutes=$(( ($(date +%s) - start + 59) / 60 ))
if grep -q 'STA-0198' "$timing/sta.log"; then
  grep 'STA-0198' "$timing/sta.log" | head -5
  fail "a unit was left unlinked"
fi
for report in summary setup_worst10 hold_worst10 setup_violators hold_violators check_setup; do
  [ -f "$timing/$report.rpt" ] || fail "missing $report.rpt"
done

# Read the slack figures
value() {
  local figure
  figure=$(awk -v key="$1" 'index($0, key) == 1 { print $NF }' "$timing/summary.rpt")
  [[ $figure =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || fail "cannot read '$1' in $timing/summary.rpt"
  echo "$figure"
}
setup_wns=$(value 'worst slack max')
setup_tns=$(value 'tns max')
hold_wns=$(value 'worst slack min')
hold_tns=$(value 'tns min')
verdict() {
  awk -v slack="$1" 'BEGIN { print (slack >= 0) ? "met" : "missed" }'
}

# Name the start and end unit of the ten worst setup paths
awk '
  function unit(name) {
    if (name !~ /\//) {
      return "port"
    }
    return (name ~ /^u_[a-z]+\//) ? "rks_" substr(name, 3, index(name, "/") - 3) : "rks_top"
  }
  /^Startpoint|^-+$|^ *$/ { next }
  {
    line = $0
    gsub(/\([^)]*\)/, "", line)
    if (split(line, field, " ") != 3 || field[3] !~ /^-?[0-9.]+$/) {
      print "unparsed: " $0
      exit 1
    }
    printf "%9.1f  %-10s %-10s %s -> %s\n", field[3], unit(field[1]), unit(field[2]), field[1], field[2]
    paths++
  }
  END { if (paths == 0) print "unparsed: no paths" }
' "$timing/setup_worst10.rpt" >"$timing/paths.txt" || true
if grep -q '^unparsed' "$timing/paths.txt"; then
  fail "$(grep '^unparsed' "$timing/paths.txt" | head -1) in $timing/setup_worst10.rpt"
fi

# Write the summary
total_cells=$(awk '{ n += $2 } END { print n }' "$timing/units.txt")
total_area=$(awk '{ a += $3 } END { printf "%.1f", a }' "$timing/units.txt")
alloc_share=$(awk -v total="$total_area" '$1 == "rks_alloc" { printf "%.2f", 100 * $3 / total }' "$timing/units.txt")
{
  echo "Rakvere-SMT $build build, units linked at rks_top"
  echo
  printf '%-28s %12s  %s\n' "setup WNS, slow corner (ps)" "$setup_wns" "$(verdict "$setup_wns") (400 MHz)"
  printf '%-28s %12s\n' "setup TNS, slow corner (ps)" "$setup_tns"
  printf '%-28s %12s\n' "setup endpoints violated" "$(grep -c VIOLATED "$timing/setup_violators.rpt" || true)"
  printf '%-28s %12s  %s\n' "hold WNS, fast corner (ps)" "$hold_wns" "$(verdict "$hold_wns")"
  printf '%-28s %12s\n' "hold TNS, fast corner (ps)" "$hold_tns"
  printf '%-28s %12s\n' "hold endpoints violated" "$(grep -c VIOLATED "$timing/hold_violators.rpt" || true)"
  printf '%-28s %12s\n' "check_setup lines" "$(grep -c . "$timing/check_setup.rpt" || true)"
  printf '%-28s %12s\n' "total cells" "$total_cells"
  printf '%-28s %12s\n' "total area (um2)" "$total_area"
  if [ "$build" = full ]; then
    printf '%-28s %12s  %s\n' "rks_alloc share of area (%)" "$alloc_share" \
      "$(awk -v share="$alloc_share" 'BEGIN { print (share <= 3) ? "met" : "missed" }') (at most 3%)"
  else
    printf '%-28s %12s  %s\n' "rks_alloc share of area (%)" "$alloc_share" "(the limit applies to the full build)"
  fi
  printf '%-28s %12s\n' "OpenSTA peak memory (MB)" "$(awk '{ print int($1 / 1024) }' "$timing/sta.time")"
  printf '%-28s %12s\n' "OpenSTA minutes" "$minutes"
  echo
  printf '%-12s %10s %12s %7s\n' unit cells "area (um2)" "area %"
  awk -v total="$total_area" '{ printf "%-12s %10d %12.1f %7.2f\n", $1, $2, $3, 100 * $3 / total }' "$timing/units.txt"
  echo
  echo "Ten worst setup paths, slow corner: slack (ps), start and end unit or port, path"
  cat "$timing/paths.txt"
} >"$summary"
sed 's/^/link: /' "$summary"
echo "link: summary written to $summary"
