#!/usr/bin/env python3
# Layout figures of the Rakvere-SMT layout build

import argparse
import json
import os
import re
import sys

CORNERS = {"WC": "slow", "BC": "fast"}


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path) as handle:
        return handle.read()


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"cannot read {key} = {value!r} in {path}")
    return value


def final_metrics(logs):
    """Cell count, area, utilization and total negative slack after the final report."""
    path = os.path.join(logs, "6_report.json")
    try:
        metrics = json.loads(read(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot parse {path}: {error}")
    return {
        "cells": metric(metrics, "finish__design__instance__count__stdcell", path),
        "area": metric(metrics, "finish__design__instance__area__stdcell", path),
        "utilization": metric(metrics, "finish__design__instance__utilization", path),
        "setup_tns": metric(metrics, "finish__timing__setup__tns", path),
        "hold_tns": metric(metrics, "finish__timing__hold__tns", path),
    }


def corner_slack(reports):
    """Worst setup and hold slack per corner, and routed and unrouted nets."""
    path = os.path.join(reports, "6_corners.rpt")
    figures = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        match = (re.fullmatch(r"corner (\w+) (setup|hold)_ws_ps (-?\d+\.\d+|-?[Ii]nf)", line) or
                 re.fullmatch(r"(routed|unrouted)_nets (\d+)", line))
        if not match:
            raise ReportError(f"cannot parse line {number} of {path}: {line!r}")
        if line.startswith("corner"):
            figures[(match.group(1), match.group(2))] = float(match.group(3))
        else:
            figures[match.group(1)] = int(match.group(2))
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in figures:
                raise ReportError(f"no {check} slack of corner {corner} in {path}")
    for key in ("routed", "unrouted"):
        if key not in figures:
            raise ReportError(f"no {key} net count in {path}")
    return figures


def drc_count(reports, logs):
    """Violations left by the detailed router, from its report and its metrics."""
    path = os.path.join(reports, "5_route_drc.rpt")
    listed = len(re.findall(r"^\s*violation type:", read(path), re.M))
    metrics_path = os.path.join(logs, "5_2_route.json")
    try:
        metrics = json.loads(read(metrics_path))
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot parse {metrics_path}: {error}")
    counted = metric(metrics, "detailedroute__route__drc_errors", metrics_path)
    if counted != listed:
        raise ReportError(f"{path} lists {listed} violations, {metrics_path} counts {counted}")
    return listed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", required=True)
    parser.add_argument("--logs", required=True)
    args = parser.parse_args()

    try:
        final = final_metrics(args.logs)
        slack = corner_slack(args.reports)
        drc = drc_count(args.reports, args.logs)
    except ReportError as error:
        print(f"pnr: FAIL: {error}")
        return 1

    rows = [
        ("cells", f"{final['cells']}"),
        ("cell area (um2)", f"{final['area']:.1f}"),
        ("utilization", f"{100 * final['utilization']:.1f}%"),
    ]
    for corner, name in CORNERS.items():
        rows.append((f"worst setup slack, {name} corner {corner} (ps)",
                     f"{slack[(corner, 'setup')]:.1f}"))
        rows.append((f"worst hold slack, {name} corner {corner} (ps)",
                     f"{slack[(corner, 'hold')]:.1f}"))
    rows += [
        ("setup TNS (ps)", f"{final['setup_tns']:.1f}"),
        ("hold TNS (ps)", f"{final['hold_tns']:.1f}"),
        ("router DRC violations", f"{drc}"),
        ("routed nets", f"{slack['routed']}"),
        ("unrouted nets", f"{slack['unrouted']}"),
    ]
    for name, value in rows:
        print(f"pnr: {name:<42} {value:>12}")

    # Judge the layout: setup at the slow corner, hold at the fast one
    faults = []
    for corner, check in (("WC", "setup"), ("BC", "hold")):
        if slack[(corner, check)] == float("inf"):
            faults.append(f"no timed {check} path at corner {corner}")
    if slack[("WC", "setup")] < 0:
        faults.append("negative setup slack at the slow corner")
    if slack[("BC", "hold")] < 0:
        faults.append("negative hold slack at the fast corner")
    if drc != 0:
        faults.append(f"{drc} router DRC violations")
    if slack["unrouted"] != 0:
        faults.append(f"{slack['unrouted']} unrouted nets")
    if slack["routed"] == 0:
        faults.append("no routed net")
    for fault in faults:
        print(f"pnr: FAIL: {fault}")
    if not faults:
        print("pnr: PASS")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
