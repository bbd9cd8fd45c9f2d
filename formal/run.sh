#!/usr/bin/env bash
# Formal proofs of the formal build
#
# Usage: formal/run.sh [build directory]
# Runs the SymbiYosys jobs side by side, FORMAL_JOBS at a time (default: the
# core count), and prints one line per property. Any failed, undecided,
# timed-out or unreached result fails the run.
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
out=$(realpath -m "${1:-$here/../build/formal}")
limit=${FORMAL_TIMEOUT:-1800}
parallel=${FORMAL_JOBS:-$(nproc)}
export TMPDIR=/tmp

# Jobs as file and task, longest first. Tasks named prove are proofs by
# k-induction, cover tasks must reach every cover point, and every other task
# is a bounded check. FORMAL_SET=deep runs the deeper bounded checks that stay
# outside CI.
if [ "${FORMAL_SET:-ci}" = deep ]; then
  # Leave every task its own limit, the longest being owner deep's hour
  limit=${FORMAL_TIMEOUT:-30000}
  jobs=(
    "owner deep"
    "owner reuse_2" "owner reuse_1" "owner reuse_3" "owner reuse_4" "owner reuse_5"
    "progress bmc"
    "iq lend" "iq short" "iq mul" "iq wait"
    "replay dataflow" "replay wide"
  )
else
  jobs=(
    "progress short"
    "owner bmc"
    "free bmc"
    "rob walk"
    "rob bmc"
    "ckpt walk"
    "free prove"
    "owner cover"
    "rob cover"
    "progress cover"
    "free count"
    "free cover"
    "ckpt prove"
    "ckpt bmc"
    "ckpt cover"
    "iq cover" "iq bmc" "replay bmc" "replay cover" "iq prove"
  )
fi

# Check the tools
missing=0
for tool in sby yosys yosys-abc yices-smt2 bitwuzla python3 timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: missing tool $tool"
    missing=1
  fi
done
[ "$missing" -eq 0 ] || exit 1

mkdir -p "$out"
failed=0

# Start every job, at most $parallel at a time; each leaves its exit code and time
for entry in "${jobs[@]}"; do
  read -r name task <<<"$entry"
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
  echo "formal: starting $name $task"
  rm -f "$out/${name}_$task.rc"
  (
    start=$(date +%s)
    cd "$here" && timeout "$limit" sby -f -d "$out/${name}_$task" "$name.sby" "$task" \
      >"$out/${name}_$task.log" 2>&1
    echo "$? $(($(date +%s) - start))" >"$out/${name}_$task.rc"
    echo "formal: finished $name $task"
  ) &
done
wait

for entry in "${jobs[@]}"; do
  read -r name task <<<"$entry"
  dir="$out/${name}_$task"
  log="$out/${name}_$task.log"
  read -r rc secs <"$out/${name}_$task.rc" || { rc=1; secs=0; }

  # Report every property of the job from the log and the model
  python3 - "$name" "$task" "$rc" "$secs" "$dir" "$log" "$here/$name.sby" <<'PY'
import json, re, sys
name, task, rc, secs, wdir, log, sby = sys.argv[1:]
rc = int(rc)
text = open(log, errors="replace").read()

def option(key):
    for line in open(sby):
        m = re.match(r"\s*%s:\s*%s\s+(\S+)" % (task, key), line)
        if m:
            return m.group(1)
    return "?"

depth = option("depth")
mode = option("mode")
engine = "?"
section = ""
for line in open(sby):
    line = line.strip()
    if line.startswith("["):
        section = line
    elif section == "[engines]" and line:
        m = re.match(r"(\w+):\s*(.*)$", line)
        if not m:
            engine = line
        elif m.group(1) == task:
            engine = m.group(2)
status = "TIMEOUT" if rc == 124 else ("PASS" if rc == 0 and "DONE (PASS" in text else "FAIL")
if "DONE (TIMEOUT" in text:
    status = "TIMEOUT"
bad = 0

# A task is a cover when its generated configuration says so, whatever its name
if not re.search(r"^mode cover$", open(wdir + "/config.sby").read(), re.M):
    asserts = []
    try:
        asserts = [a[0].lstrip("\\") for a in
                   json.load(open(wdir + "/model/design_aiger.ywa"))["asserts"]]
    except (OSError, ValueError, KeyError):
        try:
            for line in open(wdir + "/model/design_smt2.smt2"):
                m = re.match(r"; yosys-smt2-assert \d+ (\S+)", line)
                if m:
                    asserts.append(m.group(1).lstrip("\\"))
        except OSError:
            pass
    if not asserts:
        print("formal: %-8s %-5s no property list (rc %d)" % (name, task, rc))
        bad = 1
    failed = set(re.findall(r"failed assertion \S+?\.\\?(\S+) at", text))
    for a in asserts:
        if status == "PASS" and mode == "prove":
            verdict = "proved (%s)" % engine
        elif status == "PASS":
            verdict = "bounded depth %s" % depth
        elif a in failed:
            verdict = "failed"
            bad = 1
        else:
            verdict = "undecided (%s)" % ("time-out" if status == "TIMEOUT" else "job failed")
            bad = 1
        print("formal: %-8s %-5s %-55s %s, %ss" % (name, task, a, verdict, secs))
else:
    # Take every cover point from the engine's own lines, because the summary
    # lists only the first few. A point is named by its label or its source.
    def point(where):
        return re.sub(r"\.\d+-\S+$", "", where)
    reached = [(point(w), step) for step, w in
               re.findall(r"Reached cover statement in step (\d+) at [^:]+: (\S+)", text)]
    unreached = [point(w) for w in
                 re.findall(r"Unreached cover statement at [^:]+: (\S+)", text)]
    for where, step in reached:
        print("formal: %-8s %-5s cover %-49s reached at step %s, %ss" % (name, task, where, step, secs))
    for where in unreached:
        print("formal: %-8s %-5s cover %-49s unreached" % (name, task, where))
        bad = 1
    if status != "PASS" or not reached:
        print("formal: %-8s %-5s cover job %s (rc %d)" % (name, task, status.lower(), rc))
        bad = 1
sys.exit(bad)
PY
  [ $? -eq 0 ] || { failed=1; echo "formal: $name $task failed, see $log"; }
done

if [ "$failed" -ne 0 ]; then
  echo "formal: FAILED"
  exit 1
fi
echo "formal: passed"
