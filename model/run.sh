#!/usr/bin/env bash
# Model-check the load-hit speculation rules with rumur
#
# Usage: model/run.sh [work directory]
# Checks both models, then checks that deliberate faults planted in copies of
# them are caught. Exits non-zero on any error, missing tool or surviving fault.

set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
work="${1:-${TMPDIR:-/tmp}/rks_model.$$}"
threads="${MODEL_THREADS:-2}"
limit="${MODEL_TIMEOUT:-300}"
mkdir -p "$work"

for tool in rumur cc timeout sed; do
  command -v "$tool" >/dev/null || { echo "FAIL: missing tool $tool"; exit 1; }
done

# Build and run one model; prints the verifier status line
check() {
  local src="$1" name="$2"
  rumur --threads "$threads" --deadlock-detection off "$src" -o "$work/$name.c" \
    > "$work/$name.gen.log" 2>&1 || { echo "FAIL: rumur rejected $src"; cat "$work/$name.gen.log"; return 2; }
  cc -O2 -mcx16 -o "$work/$name" "$work/$name.c" -lpthread \
    > "$work/$name.cc.log" 2>&1 || { echo "FAIL: cc failed on $name"; cat "$work/$name.cc.log"; return 2; }
  local rc=0
  timeout "$limit" "$work/$name" > "$work/$name.log" 2>&1 || rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "FAIL: $name ran past ${limit}s"
    return 2
  fi
  if grep -q "No error found" "$work/$name.log"; then
    return 0
  fi
  if grep -qE "[0-9]+ error\(s\) found" "$work/$name.log"; then
    return 1
  fi
  echo "FAIL: $name ended without a verdict (exit $rc)"
  return 2
}

# First line that names the violated property
verdict() {
  grep -E "failed|violated|deadlock|does not expect" "$1" | grep -v "^The following" | head -1 | sed 's/^[[:space:]]*//'
}

summary() {
  grep -E "states, .* rules fired" "$1" | tail -1 | sed -e 's/^[[:space:]]*//' -e 's/\.$//'
}

status=0

# Check the models
for model in replay_msg replay_pipe; do
  echo "INFO: checking $model"
  start=$(date +%s)
  rc=0
  check "$here/$model.m" "$model" || rc=$?
  if [ "$rc" -eq 0 ]; then
    echo "INFO: $model: no error, $(summary "$work/$model.log"), $(( $(date +%s) - start ))s"
  else
    [ "$rc" -eq 1 ] && echo "FAIL: $model: $(verdict "$work/$model.log")" 
    status=1
  fi
done

# Deliberate model faults, each applied to a copy and expected to be caught.
# Fields, separated by '#': model, line as written, faulty line, what it breaks
faults=$(cat <<'EOF'
replay_msg#    if sb[p].rdy & sb[p].vec[s] then#    if false then#cancel leaves the scoreboard ready bits of the tree
replay_msg#    ld[l].owes_fill & ld[l].rsp = MSG_NONE & !ld[l].fill#    ld[l].owes_fill & !ld[l].fill#fill delivered before the miss
replay_msg#      if dep[d].state = DP_SPEC & empty(dep[d].vec) then#      if dep[d].state = DP_SPEC & true then#confirm before every bit clears
replay_pipe#        if sb[p].rdy & !meets(sb[p].vec, can) then#        if sb[p].rdy then#dispatch ignores the cancel of its cycle
replay_pipe#      new_rsp_vec[s] := slot[s].busy & slot[s].owner = resp_load & !clr[s];#      new_rsp_vec[s] := slot[s].busy & slot[s].owner = resp_load;#response matched to a slot cleared by a squash in its cycle
replay_pipe#      if meets(avec, can) then#      if false then#selected part not dropped on the cancel of its cycle
replay_pipe#       (may_spec(d) | empty(minus(avec, res))) then#       (may_spec(d) | true) then#non-speculative uop requests with a bit that does not resolve
replay_pipe#      slot[offer].busy := true;#      slot[offer].busy := slot[offer].busy;#slot offered again while allocated
replay_pipe#        dep[d].entry := EN_HELD;#        dep[d].entry := EN_FREE;#entry freed at a speculative select
replay_pipe#        drop[d] := true;#        drop[d] := true; wake[d + 2] := true; wvec[d + 2] := evec[d];#dropped part wakes its consumers
replay_pipe#        dep[d].rdy2 := false;#        dep[d].rdy2 := true;#cancel of one source leaves the other load's source ready
EOF
)

n=0
while IFS='#' read -r model old new what; do
  n=$((n + 1))
  copy="$work/fault$n.m"
  # Apply the fault to a copy by exact line match
  awk -v old="$old" -v new="$new" '{ if ($0 == old && !done) { print new; done = 1 } else print }' \
    "$here/$model.m" > "$copy"
  if cmp -s "$here/$model.m" "$copy"; then
    echo "FAIL: fault $n ($what) not applied, line not found in $model.m"
    status=1
    continue
  fi
  rc=0
  check "$copy" "fault$n" || rc=$?
  case "$rc" in
    1) echo "INFO: fault $n caught ($what): $(verdict "$work/fault$n.log")" ;;
    0) echo "FAIL: fault $n survived ($what)"; status=1 ;;
    *) status=1 ;;
  esac
done <<< "$faults"

if [ "$status" -eq 0 ]; then
  echo "PASS"
else
  echo "FAIL: model check"
fi
exit "$status"
