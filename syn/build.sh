#!/usr/bin/env bash
# Synthesize Rakvere-SMT builds unit by unit and time them linked
set -euo pipefail

# Usage: build.sh [BUILD ...]
# RKS_SYN_LAUNCH is put in front of every synthesis and timing run, for a
# machine that shares its memory through a lock or a batch queue. RKS_SYN_JOBS
# caps the number of unit runs at a time, and each unit run maps NUM_CORES
# designs (the unit and its parts) at a time.
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
builds=${*:-full mgmt}
launch=${RKS_SYN_LAUNCH:-}
job_gb=${RKS_SYN_JOB_GB:-4}
export NUM_CORES=${NUM_CORES:-2}
logs=$root/build/syn/logs
start=$(date +%s)

fail() {
  echo "synth: FAIL: $*"
  exit 1
}

[ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not point at the OpenROAD flow scripts"
units=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" print-RKS_UNITS |
  sed -n 's/^RKS_UNITS: //p')
[ -n "$units" ] || fail "no unit list in the config"

# Size the pool from the cores and the available memory. Yosys and ABC run one
# thread each, and RKS_SYN_JOB_GB covers the peak of the largest unit run.
cores=$(nproc)
memory_gb=$(awk '/^MemAvailable:/ { print int($2 / 1048576) }' /proc/meminfo)
jobs=$(( cores / NUM_CORES < memory_gb / job_gb ? cores / NUM_CORES : memory_gb / job_gb ))
if [ -n "${RKS_SYN_JOBS:-}" ] && (( RKS_SYN_JOBS < jobs )); then
  jobs=$RKS_SYN_JOBS
fi
(( jobs >= 1 )) || jobs=1
echo "synth: $jobs unit runs at a time, $NUM_CORES designs each ($cores cores, $memory_gb GB available, $job_gb GB a run)"

# Run one unit or top, reporting its start and end
run() {
  local name=${1}_$2 began=$(date +%s)
  echo "synth: start $1 $2"
  if $launch "$root/syn/synth.sh" "$1" "$2" >"$logs/$name.log" 2>&1; then
    echo "synth: done $1 $2 in $(( ($(date +%s) - began + 59) / 60 )) min"
  else
    echo "synth: FAIL $1 $2, log in $logs/$name.log"
    tail -3 "$logs/$name.log"
    return 1
  fi
}
export -f run
export root launch logs
rm -rf "$logs"
mkdir -p "$logs"

# Synthesize every unit of a build, largest first, and its top, then link and
# time that build before the next one starts
failed=0
summaries=
for build in $builds; do
  for unit in $units; do
    echo "$build rks_$unit"
  done >"$logs/runs_$build.txt"
  echo "$build rks_top" >>"$logs/runs_$build.txt"
  xargs -P "$jobs" -L 1 bash -c 'run "$@"' run <"$logs/runs_$build.txt" || failed=1
  if $launch "$root/syn/link.sh" "$build"; then
    summaries+=" $root/build/syn/$build/summary.txt"
  else
    failed=1
  fi
done

echo "synth: wall time $(( ($(date +%s) - start + 59) / 60 )) min"
(( failed == 0 )) || fail "see the messages above"
echo "synth: summaries in$summaries"
