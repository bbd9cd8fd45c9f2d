#!/usr/bin/env python3
"""Mutant table: draw one-line RTL faults and run each against its test."""

import argparse
import csv
import pathlib
import re
import shutil
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants/table.tsv")
FIELDS = ["id", "file", "line", "old", "new", "operator", "kind", "test"]

# Fixed operator list: (kind, pattern, replacement), tried in this order
OPERATORS = [
    ("control", r" == ", " != "),
    ("control", r" != ", " == "),
    ("control", r" && ", " || "),
    ("control", r" \|\| ", " && "),
    ("control", r"1'b1", "1'b0"),
    ("control", r"1'b0", "1'b1"),
    ("control", r" & ~", " & "),
    ("data", r" \+ ", " - "),
    ("data", r" - ", " + "),
    ("data", r" \^ ", " | "),
    ("data", r" < ", " <= "),
    ("data", r" >= ", " > "),
]

SKIP = re.compile(r"^\s*//|RKS_ASSERT|RKS_COVER|localparam|parameter|\$clog2|for \(|^\s*(input|output)\b")


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def first_fault(text, kind):
    for op_kind, pattern, replacement in OPERATORS:
        if op_kind != kind:
            continue
        if re.search(pattern, text):
            return pattern, re.sub(pattern, replacement, text, count=1)
    return None


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    files = sorted(pathlib.Path("rtl").glob(f"{args.unit}.sv")) + \
        sorted(pathlib.Path("rtl").glob(f"{args.unit}_*.sv"))
    if not files:
        sys.exit(f"mutants: no RTL files for {args.unit}")
    for kind, count in (("control", args.control), ("data", args.data)):
        candidates = []
        for path in files:
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if SKIP.search(text) or (str(path), str(number)) in taken:
                    continue
                if first_fault(text, kind):
                    candidates.append(f"{path}:{number}")
        if len(candidates) < count:
            sys.exit(f"mutants: only {len(candidates)} {kind} lines in {args.unit}")
        # Draw the lines with shuf from a fixed random source
        picks = subprocess.run(
            ["bash", "-c", f"shuf -n {count} --random-source=<(yes {args.seed})"],
            input="\n".join(candidates).encode(), capture_output=True, check=True
        ).stdout.decode().split()
        for pick in picks:
            file, number = pick.rsplit(":", 1)
            text = pathlib.Path(file).read_text().splitlines()[int(number) - 1]
            pattern, new = first_fault(text, kind)
            row = {
                "id": f"M{len(rows) + 1:02d}",
                "file": file,
                "line": number,
                "old": text.strip(),
                "new": new.strip(),
                "operator": pattern.replace("\\", "").strip(),
                "kind": kind,
                "test": f"unit-{args.unit}",
            }
            rows.append(row)
            print(f"mutants: drew {row['id']} {file}:{number} ({kind})")
    write_table(rows)


def run(args):
    rows = read_table()
    if not rows:
        sys.exit("mutants: empty table")
    root = pathlib.Path.cwd()
    work = pathlib.Path(args.build) / "mutants"
    results = []
    for row in rows:
        if args.only and row["id"] not in args.only:
            continue
        copy = work / row["id"]
        if copy.exists():
            shutil.rmtree(copy)
        shutil.copytree(root, copy, ignore=shutil.ignore_patterns("build", ".git"))
        target = copy / row["file"]
        lines = target.read_text().splitlines(keepends=True)
        index = int(row["line"]) - 1
        if index >= len(lines) or lines[index].strip() != row["old"]:
            results.append((row["id"], "line gone"))
            print(f"mutants: {row['id']} line gone")
            continue
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        target.write_text("".join(lines))
        print(f"mutants: {row['id']} {row['file']}:{row['line']} -> {row['test']}", flush=True)
        try:
            proc = subprocess.run(
                ["make", "-s", row["test"], "BUILD=build", "JOBS=2"],
                cwd=copy, capture_output=True, text=True, timeout=args.timeout,
            )
            log = proc.stdout + proc.stderr
            built = (copy / "build" / "unit" / row["test"][5:] / "Vtb").exists()
            if not built:
                verdict = "no build"
            elif proc.returncode != 0:
                verdict = "killed"
            else:
                verdict = "survived"
        except subprocess.TimeoutExpired:
            verdict = "time-out"
        results.append((row["id"], verdict))
        print(f"mutants: {row['id']} {verdict}", flush=True)
        shutil.rmtree(copy, ignore_errors=True)
    killed = sum(1 for _, verdict in results if verdict == "killed")
    other = [f"{ident} {verdict}" for ident, verdict in results if verdict != "killed"]
    print(f"mutants: {killed} of {len(results)} killed")
    for line in other:
        print(f"mutants: not killed: {line}")
    print(f"{killed} passed, {len(results) - killed} failed")
    waived = set(args.waive or [])
    if any(ident not in waived for ident, verdict in results if verdict != "killed"):
        sys.exit(1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("--control", type=int, default=2)
    draw_parser.add_argument("--data", type=int, default=1)
    draw_parser.add_argument("--seed", default="20261220")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default="build")
    run_parser.add_argument("--timeout", type=int, default=600)
    run_parser.add_argument("--only", nargs="*")
    run_parser.add_argument("--waive", nargs="*")
    args = parser.parse_args()
    {"draw": draw, "run": run}[args.command](args)


if __name__ == "__main__":
    main()
