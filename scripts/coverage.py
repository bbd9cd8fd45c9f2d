#!/usr/bin/env python3
# RTL line, branch and cover-point coverage

import argparse
import glob
import os
import re
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "top"))
import run as top  # noqa: E402  dv/top/run.py, the top-level test list and runner

# Target of the requirements, in percent of lines and of branches
TARGET = 90.0
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions.txt")
# File lists of the shipped builds, which name the RTL sources that the report counts
FILE_LISTS = [os.path.join(ROOT, "rtl", f"rks_{build}.f") for build in ("full", "mgmt")]
# Cover groups of the test plan, bound to rks_top in the coverage build only
COVER_SOURCE = top.COVER_SOURCE
# Cover points of the test plan that the ports cannot show, by the label of their RTL cover
# property, as listed in the verification document
RTL_COVER = ["c_walk_short", "c_walk_medium", "c_walk_long",
             "c_replay_none", "c_replay_one", "c_replay_many", "c_replay_again",
             "c_ckpt_thread_limit", "c_ckpt_pool_empty",
             "c_shadow_hit_int0", "c_shadow_hit_int1", "c_shadow_hit_mem", "c_shadow_hit_fp",
             "c_shadow_miss_int0", "c_shadow_miss_int1", "c_shadow_miss_mem", "c_shadow_miss_fp",
             "c_corner_suspend_mispredict", "c_corner_miss_squashed", "c_corner_reserve_four",
             "c_corner_exception_no_ckpt", "c_corner_park_repartition",
             "c_starved_mispredict", "c_queue_reserve_full", "c_squash_rn1_regs",
             "c_squash_rn1_reuse"]
# RTL cover properties that no test reaches yet, each listed in the README's known issues.
# They are reported but do not fail the run; one that starts being hit is said so.
KNOWN_MISSED = {}
# Verilator files if/else arms, ?: arms, else-if chains and case items under
# its line points too, so they are taken apart here by their comment field.
BRANCH_ARMS = ("if", "else", "cond_then", "cond_else")
LINE_ARMS = ("if", "else", "elsif", "case")


def say(text):
    print(text, flush=True)


def read_points(path):
    """Return the points of a coverage data file as (keys, count)."""
    points = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            if not line.startswith("C '") or line.count("'") != 2:
                raise ValueError(f"{path}:{number}: unparsed line")
            body, count = line[3:].rsplit("' ", 1)
            keys = {}
            for field in body.split("\x01"):
                if field:
                    name, _, value = field.partition("\x02")
                    keys[name] = value
            points.append((keys, int(count)))
    return points


def rtl_files():
    """Return the RTL sources of the shipped builds, relative to the root, from their file lists."""
    files = []
    for listing in FILE_LISTS:
        with open(listing) as handle:
            for line in handle:
                entry = line.split("//", 1)[0].strip()
                if entry and not entry.startswith(("+", "-")) and entry not in files:
                    files.append(entry)
    return files


def declared_covers(files):
    """Return {label: file} of every RKS_COVER property in the RTL sources."""
    covers = {}
    for path in files:
        with open(os.path.join(ROOT, path)) as handle:
            for label in re.findall(r"`RKS_COVER\(\s*(\w+)", handle.read()):
                covers[label] = path
    return covers


def unit_of(path, units):
    name = os.path.basename(path)[:-3]
    for unit in sorted(units, key=len, reverse=True):
        if name == unit or name.startswith(unit + "_"):
            return unit
    return "rks_top"


def collect(out, partial):
    """Return the data files of the last coverage run of make test, and whether all are there."""
    data = []
    ok = True

    def missing(text):
        nonlocal ok
        if partial:
            say(f"INFO: {text}, left out of this partial report")
        else:
            say(f"FAIL: {text}")
            ok = False

    # Unit benches: one data file each
    units = sorted(os.path.basename(path) for path in glob.glob(os.path.join(ROOT, "dv", "unit", "*")))
    for unit in units:
        path = os.path.join(out, "unit", unit, "coverage.dat")
        if os.path.exists(path):
            data.append(path)
        elif os.path.exists(path[:-4] + ".failed"):
            say(f"FAIL: unit bench {unit} failed, so its data is left out")
            ok = False
        else:
            missing(f"no coverage data of unit bench {unit}")

    # Top-level runs, as the runner listed them with their verdicts
    listing = os.path.join(out, "top", top.COVERAGE_LIST)
    if not os.path.exists(listing):
        missing(f"no list of top-level runs in {os.path.relpath(listing, out)}")
        # Take the data there is, for a look at a run that is still going
        if partial:
            data += sorted(glob.glob(os.path.join(out, "top", "*.dat")))
        return data, ok
    with open(listing) as handle:
        lines = handle.read().splitlines()
    for line in lines:
        if line.startswith("# narrowed:"):
            missing(f"the top-level run was narrowed ({line.split(':', 1)[1].strip()})")
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split()
        if len(fields) != 3 or fields[2] not in ("passed", "failed", "known"):
            say(f"FAIL: unparsed line in the list of top-level runs: {line}")
            ok = False
            continue
        name, test, verdict = fields
        path = os.path.join(out, "top", f"{name}.dat")
        if verdict == "passed":
            if os.path.exists(path):
                data.append(path)
            else:
                say(f"FAIL: {name} passed but wrote no coverage data")
                ok = False
            continue

        # Set a failed run aside only when the runner found its test a known failure and its
        # log shows no failure but the line that the test's entry excuses
        faults = [f"{name} failed, so its data is left out"]
        if verdict == "known" and test in top.KNOWN_FAILING:
            faults, missed = top.log_faults(top.KNOWN_FAILING[test].line, name,
                                            os.path.join(out, "top", f"{name}.log"), False)
            if not faults and missed:
                say(f"KNOWN: {name} of {test} fails, listed as a known issue, so its data is "
                    f"left out")
                continue
            faults = [f"{name} of the known failure {test} fails beyond its excused line"] + \
                faults
        for fault in faults:
            say(f"FAIL: {fault}")
        ok = False
    return data, ok


def load_exclusions():
    """Return [(file, text, arm, reason)] from the exclusion list."""
    rules = []
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 4 or not all(fields):
                raise ValueError(f"exclusion list line {number}: needs file | text | arm | reason")
            rules.append(tuple(fields))
    return rules


def summarize(merged, out, rules, partial):
    """Print line, branch and cover-point figures; return True when every target is met."""
    units = [os.path.basename(path) for path in glob.glob(os.path.join(ROOT, "dv", "unit", "*"))]
    files = rtl_files()
    sources = {}
    points = {}
    user = {}
    bins = {}
    for keys, count in read_points(merged):
        path = keys.get("f", "")
        path = os.path.relpath(path, ROOT) if os.path.isabs(path) else path
        kind = keys.get("t")
        if kind == "covergroup":
            # Sum every bin under its cover group and cover point, skipping ignore bins
            if keys.get("bin_type") in ("ignore", "illegal"):
                continue
            group, point, name = keys["h"].split(".", 2)
            entry = bins.setdefault((group, point), {})
            entry[name] = entry.get(name, 0) + count
            continue
        if kind == "user" or keys.get("page", "").startswith("v_user"):
            name = keys.get("h", "").split(".", 1)[-1]
            for code, text in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
                name = name.replace(code, text)
            user[(path, name)] = user.get((path, name), 0) + count
            continue
        if not path.startswith("rtl/"):
            continue
        if path not in files and not path.endswith(".svh"):
            raise ValueError(f"{path} has coverage points but is in no file list of a shipped build")

        # Count a statement block as a line and every decision arm as a branch
        arm = keys.get("o", "")
        if kind == "line" and arm == "block":
            kind = "line"
        elif (kind == "branch" and arm in BRANCH_ARMS) or (kind == "line" and arm in LINE_ARMS):
            kind = "branch"
        else:
            raise ValueError(f"unknown point {keys.get('t')} {arm} at {path}:{keys.get('l')}")

        # Merge every instance of one source point
        key = (path, int(keys["l"]), keys.get("n", ""), kind, keys.get("o", ""))
        points[key] = points.get(key, 0) + count
        if path not in sources:
            with open(os.path.join(ROOT, path)) as handle:
                sources[path] = handle.read().splitlines()

    # Apply the exclusion list and fail on a rule that matches nothing
    excluded = set()
    ok = True
    for path, text, arm, reason in rules:
        lines = sources.get(path, [])
        hits = [key for key in points if key[0] == path and text in lines[key[1] - 1]
                and arm in ("any", key[4])]
        if not hits:
            say(f"FAIL: exclusion matches no point: {path} | {text} | {arm}")
            ok = False
        hit = sum(points[key] > 0 for key in hits)
        say(f"INFO: excluded {len(hits)} points ({hit} hit) at {path} | {text} | {arm}: {reason}")
        excluded.update(hits)
    missed_log = os.path.join(out, "missed.txt")
    with open(missed_log, "w") as handle:
        for key in sorted(points):
            if points[key] == 0 and key not in excluded:
                path, line = key[0], key[1]
                handle.write(f"{path}:{line}: {key[3]} {key[4]}: {sources[path][line - 1].strip()}\n")

    # Every module of the file lists must have been measured
    for path in files:
        if path in sources:
            continue
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.read()
        if re.search(r"^\s*module\b", text, re.M):
            if partial:
                say(f"INFO: {path} has no coverage points in the data of this partial report")
            else:
                say(f"FAIL: {path} is in a file list but has no coverage points")
                ok = False
        else:
            say(f"INFO: {path} has no coverage points, because it declares no module")

    # Count per file and per unit
    table = {}
    for key, count in points.items():
        if key in excluded:
            continue
        path, kind = key[0], key[3]
        for group in (("file", path), ("unit", unit_of(path, units)), ("total", "total")):
            entry = table.setdefault(group, {"line": [0, 0], "branch": [0, 0]})
            entry[kind][0] += count > 0
            entry[kind][1] += 1

    def row(name, entry):
        cells = []
        passed = True
        for kind in ("line", "branch"):
            hit, total = entry[kind]
            percent = 100.0 * hit / total if total else 100.0
            passed &= percent >= TARGET
            cells.append(f"{hit:6d}/{total:<6d} {percent:6.1f}%")
        return f"{name:28s} {cells[0]}   {cells[1]}", passed

    say(f"{'Source':28s} {'Lines (blocks)':22s}   Branches")
    for level in ("file", "unit", "total"):
        for group in sorted(key for key in table if key[0] == level):
            text, passed = row(group[1], table[group])
            say(text)
            if level == "total" and not passed:
                say(f"FAIL: total line or branch coverage under {TARGET:.0f}%")
                ok = False
        say("")
    say(f"INFO: {len(excluded)} points excluded, missed points listed in {missed_log}")

    ok &= report_cover_groups(bins)
    ok &= report_cover_properties(user, declared_covers(files))
    return ok


def declared_points():
    """Return the cover points declared in the cover-group source as {(group, point)}."""
    declared = set()
    group = None
    with open(COVER_SOURCE) as handle:
        for line in handle:
            match = re.match(r"\s*covergroup\s+(\w+)", line)
            if match:
                group = match.group(1)
                continue
            match = re.match(r"\s*(\w+)\s*:\s*(coverpoint|cross)\b", line)
            if match and group:
                declared.add((group, match.group(1)))
            if re.match(r"\s*endgroup\b", line):
                group = None
    return declared


def report_cover_groups(bins):
    """Print each cover point of the test plan with its bins and hits; True when all are hit."""
    ok = True
    declared = declared_points()
    if not declared:
        say(f"FAIL: no cover point declared in {os.path.relpath(COVER_SOURCE, ROOT)}")
        return False
    say(f"{'Cover point':40s} {'Bins hit':>10s} {'Hits':>12s}")
    points_hit = bins_hit = bins_total = 0
    for key in sorted(declared | set(bins)):
        name = ".".join(key)
        if key not in bins:
            say(f"FAIL: cover point {name} is not in the coverage data")
            ok = False
            continue
        if key not in declared:
            say(f"FAIL: cover point {name} in the coverage data is not declared")
            ok = False
            continue
        entry = bins[key]
        hit = sum(count > 0 for count in entry.values())
        say(f"{name:40s} {hit:4d}/{len(entry):<5d} {sum(entry.values()):12,d}")
        missed = sorted(bin_name for bin_name, count in entry.items() if count == 0)
        if missed:
            say(f"FAIL: cover point {name} missed bins {' '.join(missed)}")
            ok = False
        points_hit += not missed
        bins_hit += hit
        bins_total += len(entry)
    say(f"{'Total':40s} {bins_hit:4d}/{bins_total:<5d} points {points_hit}/{len(declared)}")
    say("")
    return ok


def report_cover_properties(user, declared):
    """Print the RTL cover properties and the testbench's own; True when every RTL one is hit."""
    ok = True

    # Sum each RTL property over its instances and benches by file and label
    rtl = {}
    for (path, name), count in user.items():
        if path.startswith("rtl/"):
            key = (path, name.rsplit(".", 1)[-1])
            rtl[key] = rtl.get(key, 0) + count
    labels = {label for _, label in rtl}
    for label in RTL_COVER:
        if label not in declared:
            say(f"FAIL: cover {label} of the test plan is declared in no RTL file of the file lists")
            ok = False
    for label, path in sorted(declared.items()):
        if label not in labels:
            say(f"FAIL: cover {path} {label} is not in the coverage data")
            ok = False
    for (path, label), count in sorted(rtl.items()):
        # Verilator sums a cover property over its generate indices, so one index can't be told apart
        if "[*]" in label:
            say(f"FAIL: cover {path} {label} {count} summed over every index, per-index hits unknown")
            ok = False
            continue
        reason = KNOWN_MISSED.get(label)
        if reason and not count:
            say(f"KNOWN: cover {path} {label} 0, listed as a known issue: {reason}")
            continue
        if reason:
            say(f"INFO: cover {path} {label} {count} is now hit; remove it from the known misses")
        say(f"{'PASS' if count else 'FAIL'}: cover {path} {label} {count}")
        ok &= count > 0
    for (path, name), count in sorted(user.items()):
        if not path.startswith("rtl/"):
            say(f"INFO: cover {path} {name} {count} (testbench property, not judged here)")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "cov"))
    parser.add_argument("--partial", action="store_true",
                        help="report the data there is, without failing on a missing bench or run")
    args = parser.parse_args()
    out = os.path.abspath(args.out)
    start = time.time()

    # Check tools, the exclusion list and the data before the merge
    if subprocess.run(["which", "verilator_coverage"], capture_output=True).returncode:
        say("FAIL: missing tool verilator_coverage")
        return 1
    try:
        rules = load_exclusions()
    except (OSError, ValueError) as error:
        say(f"FAIL: {error}")
        return 1
    data, complete = collect(out, args.partial)

    # Check every data file line by line, because the merge drops lines it cannot read
    for path in data:
        try:
            read_points(path)
        except (OSError, ValueError) as error:
            say(f"FAIL: {error}")
            return 1

    # Merge with verilator_coverage and annotate the sources
    merged = os.path.join(out, "merged.dat")
    say(f"INFO: merging {len(data)} coverage files")
    result = top.run(["verilator_coverage", "--write", merged] + data)
    if result.returncode != 0 or not data:
        say(f"FAIL: verilator_coverage merge: {result.stdout.strip() or 'no data files'}")
        return 1
    top.run(["verilator_coverage", "--annotate", os.path.join(out, "annotate"),
             "--annotate-min", "1", merged], cwd=ROOT)
    try:
        ok = summarize(merged, out, rules, args.partial) and complete
    except (OSError, ValueError, KeyError) as error:
        say(f"FAIL: {error}")
        ok = False
    if not complete:
        say("FAIL: data of a bench or run is missing, see above")
    elif args.partial:
        say("INFO: partial report, which is no pass of the coverage targets")
        ok = False
    say(f"INFO: coverage report took {time.time() - start:.0f} s")
    say("PASS: coverage" if ok else "FAIL: coverage")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
