#!/usr/bin/env python3
# RTL line, branch and cover-point coverage

import argparse
import concurrent.futures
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
# Cover groups of the test plan, bound to rks_top in the coverage build only
COVER_SOURCE = os.path.join(ROOT, "dv", "top", "rks_tb_cov.sv")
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
# Split the generated functions, because the one that registers every point
# otherwise holds tens of thousands of statements and takes gcc most of an hour.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "500"]

# Verilator files if/else arms, ?: arms, else-if chains and case items under
# its line points too, so they are taken apart here by their comment field.
BRANCH_ARMS = ("if", "else", "cond_then", "cond_else")
LINE_ARMS = ("if", "else", "elsif", "case")

# Same flags as the unit rule of the Makefile, plus coverage
UNIT_FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
              "--x-initial", "unique", "--x-assign", "unique",
              "-CFLAGS", "-O1 -std=c++17"] + COVERAGE_FLAGS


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


def unit_of(path, units):
    name = os.path.basename(path)[:-3]
    for unit in sorted(units, key=len, reverse=True):
        if name == unit or name.startswith(unit + "_"):
            return unit
    return "rks_top"


def keep_if_passed(data, ok):
    """Set the data of a failed run aside, so that no report counts it."""
    if ok and os.path.exists(data):
        return data
    if os.path.exists(data):
        os.replace(data, data[:-4] + ".failed")
    return None


def run_unit(unit, out, jobs):
    mdir = os.path.join(out, "unit", unit)
    os.makedirs(mdir, exist_ok=True)
    extra = sorted(glob.glob(os.path.join(ROOT, "dv", "unit", unit, "*.c")) +
                   glob.glob(os.path.join(ROOT, "dv", "unit", unit, "*.cpp")))
    cmd = ["verilator"] + UNIT_FLAGS + ["-j", str(jobs), "--Mdir", mdir, "-o", "Vtb",
                                        "--top-module", f"tb_{unit}",
                                        "-f", f"dv/unit/{unit}/sim.f"] + extra
    say(f"INFO: building {unit}")
    result = top.run(cmd, log=os.path.join(mdir, "build.log"), cwd=ROOT)
    if result.returncode != 0:
        say(f"FAIL: {unit} does not build")
        return None
    say(f"INFO: running {unit}")
    data = os.path.join(mdir, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    try:
        result = top.run(["./Vtb", "+verilator+rand+reset+2", "+verilator+seed+1",
                          f"+verilator+coverage+file+{data}"],
                         log=os.path.join(mdir, "run.log"), cwd=mdir, timeout=900)
    except subprocess.TimeoutExpired:
        say(f"FAIL: {unit}: wall-clock time-out")
        return None
    lines = result.stdout.splitlines()
    bad = [line for line in lines if line.startswith(("FAIL", "ERROR"))
           or "Assertion failed" in line or "%Error" in line]
    ok = any(line.startswith("PASS") for line in lines) and not bad
    say(f"{'PASS' if ok else 'FAIL'}: unit {unit}")
    return keep_if_passed(data, ok)


def run_top(out, builds, jobs, only, reuse):
    top.SLOTS = top.Slots(jobs)
    images = top.build_programs(os.path.join(out, "prog"))
    models = top.build_model(os.path.join(out, "lib"))
    if images is None or models is None:
        return None
    library = models[0]

    # Build the testbench with run.py's own command plus the coverage flags and cover groups
    plain_run = top.run

    def run_with_coverage(cmd, **kwargs):
        if cmd and cmd[0] == "verilator":
            cmd = cmd[:1] + COVERAGE_FLAGS + cmd[1:] + [COVER_SOURCE]
        return plain_run(cmd, **kwargs)

    # Build both testbenches side by side, as run.py does, in the same job slots
    top.run = run_with_coverage
    jobs_list = []
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(builds)) as pool:
            binaries = list(pool.map(lambda build: top.build_tb(build, library, out, None, [],
                                                                reuse), builds))
    finally:
        top.run = plain_run
    if None in binaries:
        return None
    for build, binary in zip(builds, binaries):
        threads = 4 if build == "full" else 2
        for name, test_builds, programs, plusargs in top.TESTS:
            if build in test_builds and (not only or any(part in name
                                                         for part in only.split(","))):
                data = os.path.join(out, f"{name}_{build}.dat")
                jobs_list.append((binary, build, name, programs[:threads],
                                  plusargs + [f"+verilator+coverage+file+{data}"], data))

    # Run the tests on the fixed seed, as run.py does. A known failure of run.py's list
    # leaves its data out without failing the run.
    def one(job):
        binary, build, name, programs, plusargs, data = job
        if os.path.exists(data):
            os.remove(data)
        say(f"INFO: running {name}_{build}")
        ok = top.run_test(binary, build, name, programs, plusargs, images, 1, out)
        kept = keep_if_passed(data, ok)
        if not ok and f"{name}_{build}" in top.KNOWN_FAILING:
            say(f"KNOWN: {name}_{build} fails, listed as a known issue, so its data is left out")
            return ""
        return kept

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        return list(pool.map(one, jobs_list))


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


def summarize(merged, out, rules):
    """Print line, branch and cover-point figures; return True when every target is met."""
    units = [os.path.basename(path) for path in glob.glob(os.path.join(ROOT, "dv", "unit", "*"))]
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
        if not (path.startswith("rtl/") and path.endswith(".sv")):
            continue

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
    ok &= report_cover_properties(user)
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


def report_cover_properties(user):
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
        if label not in labels:
            say(f"FAIL: cover {label} is not an RTL cover property yet")
            ok = False
    for (path, label), count in sorted(rtl.items()):
        # Verilator sums a cover property over its generate indices, so one index can't be told apart
        if "[*]" in label:
            say(f"FAIL: cover {path} {label} {count} summed over every index, per-index hits unknown")
            ok = False
            continue
        say(f"{'PASS' if count else 'FAIL'}: cover {path} {label} {count}")
        ok &= count > 0
    for (path, name), count in sorted(user.items()):
        if not path.startswith("rtl/"):
            say(f"INFO: cover {path} {name} {count} (testbench property, not judged here)")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "cov"))
    parser.add_argument("--build", choices=["full", "mgmt", "both"], default="both")
    parser.add_argument("--part", choices=["units", "top", "all"], default="all",
                        help="run only the unit or the top-level testbenches, then report all")
    parser.add_argument("--only", help="run only the top-level tests whose name contains one of these "
                        "comma-separated words")
    parser.add_argument("--reuse", action="store_true",
                        help="run the top-level tests on the coverage testbench already built")
    parser.add_argument("--report", action="store_true",
                        help="only merge and report the data files already in the output folder")
    args = parser.parse_args()
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    start = time.time()

    # Check tools and the exclusion list before any build
    tools = ["verilator", "verilator_coverage", top.CC, "gcc", "ar"]
    missing = [tool for tool in tools if subprocess.run(["which", tool],
                                                        capture_output=True).returncode]
    if missing:
        say(f"FAIL: missing tools {' '.join(missing)}")
        return 1
    try:
        rules = load_exclusions()
    except (OSError, ValueError) as error:
        say(f"FAIL: {error}")
        return 1

    # Run every unit testbench and the top-level tests
    data = []
    failed = False
    units = sorted(os.path.basename(path) for path in glob.glob(os.path.join(ROOT, "dv/unit/*")))
    if args.report:
        data = sorted(glob.glob(os.path.join(out, "unit", "*", "coverage.dat")) +
                      glob.glob(os.path.join(out, "**", "top", "*_full.dat"), recursive=True) +
                      glob.glob(os.path.join(out, "**", "top", "*_mgmt.dat"), recursive=True))
        for path in sorted(glob.glob(os.path.join(out, "**", "*.failed"), recursive=True)):
            if os.path.basename(path)[:-len(".failed")] in top.KNOWN_FAILING:
                say(f"KNOWN: data of a known failure left out: {os.path.relpath(path, out)}")
                continue
            say(f"FAIL: data of a failed run left out: {os.path.relpath(path, out)}")
            failed = True
    else:
        for unit in units if args.part != "top" else []:
            result = run_unit(unit, out, args.jobs)
            failed |= result is None
            data += [result] if result else []
        builds = ["full", "mgmt"] if args.build == "both" else [args.build]
        if args.part != "units":
            results = run_top(os.path.join(out, "top"), builds, args.jobs, args.only, args.reuse)
            failed |= results is None or None in results
            data += [path for path in results or [] if path]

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
        say(f"FAIL: verilator_coverage merge: {result.stdout.strip()}")
        return 1
    top.run(["verilator_coverage", "--annotate", os.path.join(out, "annotate"),
             "--annotate-min", "1", merged], cwd=ROOT)
    try:
        ok = summarize(merged, out, rules) and not failed
    except (OSError, ValueError, KeyError) as error:
        say(f"FAIL: {error}")
        ok = False
    if failed:
        say("FAIL: a testbench failed, so its coverage is missing")
    say(f"INFO: coverage took {time.time() - start:.0f} s")
    say("PASS: coverage" if ok else "FAIL: coverage")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
