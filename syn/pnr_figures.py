#!/usr/bin/env python3
# Layout figures of the Rakvere-SMT units

import argparse
import glob
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
                     r"Peak memory: (\d+)KB")


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path) as handle:
        return handle.read()


def read_json(path):
    try:
        return json.loads(read(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot parse {path}: {error}")


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"cannot read {key} = {value!r} in {path}")
    return value


def final_metrics(logs):
    """Cell count, area and utilization after the final report."""
    path = os.path.join(logs, "6_report.json")
    if not os.path.isfile(path):
        raise ReportError(f"did not finish, no {path}")
    metrics = read_json(path)
    return {
        "cells": metric(metrics, "finish__design__instance__count__stdcell", path),
        "area": metric(metrics, "finish__design__instance__area__stdcell", path),
        "utilization": metric(metrics, "finish__design__instance__utilization", path),
    }


def corner_slack(path, nets):
    """Worst and total negative slack per corner and check, and the routed and
    unrouted nets when the report has them."""
    figures = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        match = (re.fullmatch(r"corner (\w+) (setup|hold)_(ws|tns)_ps (-?\d+\.\d+|-?[Ii]nf)", line) or
                 re.fullmatch(r"(routed|unrouted)_nets (\d+)", line))
        if not match:
            raise ReportError(f"cannot parse line {number} of {path}: {line!r}")
        if line.startswith("corner"):
            figures[match.group(1, 2, 3)] = float(match.group(4))
        else:
            figures[match.group(1)] = int(match.group(2))
    for corner in CORNERS:
        for check in CHECKS:
            for kind in ("ws", "tns"):
                if (corner, check, kind) not in figures:
                    raise ReportError(f"no {check} {kind} of corner {corner} in {path}")
    for key in ("routed", "unrouted") if nets else ():
        if key not in figures:
            raise ReportError(f"no {key} net count in {path}")
    return figures


def drc_count(reports, logs):
    """Violations left by the detailed router, from its report and its metrics."""
    path = os.path.join(reports, "5_route_drc.rpt")
    listed = len(re.findall(r"^\s*violation type:", read(path), re.M))
    metrics_path = os.path.join(logs, "5_2_route.json")
    counted = metric(read_json(metrics_path), "detailedroute__route__drc_errors", metrics_path)
    if counted != listed:
        raise ReportError(f"{path} lists {listed} violations, {metrics_path} counts {counted}")
    return listed


def run_time(logs):
    """Summed elapsed minutes and peak memory of the flow steps."""
    minutes = 0.0
    peak = 0
    for path in sorted(glob.glob(os.path.join(logs, "*.log"))):
        for line in read(path).splitlines():
            match = ELAPSED.search(line)
            if match:
                hours, mins, secs, kilobytes = match.groups()
                minutes += 60 * int(hours or 0) + int(mins) + float(secs) / 60
                peak = max(peak, int(kilobytes))
    if minutes == 0:
        raise ReportError(f"no elapsed time in the logs of {logs}")
    return minutes, peak / 1048576


def design_row(out, design):
    """Figures of a unit (UNIT) or of a part hardened for it (UNIT/PART)."""
    unit, _, part = design.partition("/")
    nickname = f"layout_rks_{unit}" + (f"_{part}" if part else "")
    reports = os.path.join(out, f"rks_{unit}", "reports", "asap7", nickname, "base")
    logs = os.path.join(out, f"rks_{unit}", "logs", "asap7", nickname, "base")
    row = final_metrics(logs)
    row["slack"] = corner_slack(os.path.join(reports, "6_corners.rpt"), True)
    row["synth"] = corner_slack(os.path.join(reports, "1_corners.rpt"), False)
    row["drc"] = drc_count(reports, logs)
    row["minutes"], row["peak_gb"] = run_time(logs)
    return row


def faults_of(row):
    slack = row["slack"]
    faults = []
    for corner in CORNERS:
        for check in CHECKS:
            if slack[(corner, check, "ws")] == float("inf"):
                faults.append(f"no timed {check} path at {corner}")
            elif slack[(corner, check, "ws")] < 0:
                faults.append(f"negative {check} slack at {corner}")
    if row["drc"] != 0:
        faults.append(f"{row['drc']} router DRC violations")
    if slack["unrouted"] != 0:
        faults.append(f"{slack['unrouted']} unrouted nets")
    if slack["routed"] == 0:
        faults.append("no routed net")
    return faults


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", help="folder with one flow folder per unit (rks_UNIT)")
    parser.add_argument("designs", nargs="+", help="UNIT, or UNIT/PART for a hardened part")
    args = parser.parse_args()

    # Print one row per unit and part: slack in ps, setup and hold at both
    # corners, and the setup slack at WC of the synthesized netlist under the
    # same budgets, with what layout lost from it
    columns = ("design", "cells", "area um2", "util %", "WC setup", "WC set TNS", "BC hold",
               "BC hold TNS", "WC hold", "BC setup", "syn setup", "lost", "DRC", "unrouted",
               "min", "GB")
    widths = (36, 8, 10, 7, 9, 12, 8, 11, 8, 9, 9, 8, 5, 9, 6, 5)

    def line(values):
        cells = [f"{values[0]:<{widths[0]}}"]
        cells += [f"{value:>{width}}" for value, width in zip(values[1:], widths[1:])]
        return "pnr: " + " ".join(cells)

    print(line(columns))
    failed = []
    for design in args.designs:
        unit, _, part = design.partition("/")
        name = f"  {part}" if part else f"rks_{unit}"
        try:
            row = design_row(args.out, design)
        except ReportError as error:
            print(f"pnr: FAIL {name.strip()}: {error}")
            failed.append(design)
            continue
        slack = row["slack"]
        synth = row["synth"][("WC", "setup", "ws")]
        final = slack[("WC", "setup", "ws")]
        values = (name, row["cells"], f"{row['area']:.1f}", f"{100 * row['utilization']:.1f}",
                  f"{final:.1f}", f"{slack[('WC', 'setup', 'tns')]:.1f}",
                  f"{slack[('BC', 'hold', 'ws')]:.1f}", f"{slack[('BC', 'hold', 'tns')]:.1f}",
                  f"{slack[('WC', 'hold', 'ws')]:.1f}", f"{slack[('BC', 'setup', 'ws')]:.1f}",
                  f"{synth:.1f}", f"{synth - final:.1f}", row["drc"], slack["unrouted"],
                  f"{row['minutes']:.0f}", f"{row['peak_gb']:.1f}")
        print(line(values))
        for fault in faults_of(row):
            print(f"pnr: FAIL {name.strip()}: {fault}")
            failed.append(design)

    # Judge the build: every unit must finish and meet every criterion
    failed = sorted(set(failed))
    if failed:
        print(f"pnr: {len(failed)} of {len(args.designs)} units and parts fail: {' '.join(failed)}")
        return 1
    print(f"pnr: all {len(args.designs)} units and parts pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
