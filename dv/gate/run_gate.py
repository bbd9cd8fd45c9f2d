#!/usr/bin/env python3
# Gate-level checks of the layout build

import argparse
import glob
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
GATE = os.path.join(ROOT, "dv", "gate")
sys.path.insert(0, os.path.join(ROOT, "dv", "top"))
import run as top  # noqa: E402

BUILD_DEFINE = "RKS_BUILD_LAYOUT"
SYNTH = os.path.join(ROOT, "build", "syn")

# One program on each thread, integer on thread 0 and FP on thread 1
TEST_NAME = "gate_two"
TEST_PROGRAMS = ["ilp", "fp_kernels"]
TEST_TIMEOUT = 4 * 3600


def say(text):
    top.say(text)


def cell_models(flow_home):
    """ASAP7 RVT cell models of the flow, and its empty physical-only cells."""
    stdcell = os.path.join(flow_home, "platforms", "asap7", "verilog", "stdcell")
    models = sorted(glob.glob(os.path.join(stdcell, "*RVT*.v")))
    empty = os.path.join(stdcell, "empty.v")
    if not models or not os.path.exists(empty):
        say(f"FAIL: no ASAP7 cell models in {stdcell}")
        return None
    return models + [empty]


def synthesized_netlist(out):
    """One file of the layout build's netlists from make pnr, the top's first."""
    lists = [os.path.join(SYNTH, "layout", "netlists.txt")] + \
        sorted(glob.glob(os.path.join(SYNTH, "layout_rks_*", "netlists.txt")))
    if not all(os.path.exists(path) for path in lists) or len(lists) == 1:
        say(f"FAIL: no layout build netlists in {SYNTH}; run make pnr first")
        return None
    netlists = []
    for path in lists:
        with open(path) as handle:
            netlists += [line.strip() for line in handle if line.strip()]
    missing = [path for path in netlists if not os.path.exists(path)]
    if missing:
        say(f"FAIL: missing netlist {missing[0]}")
        return None
    netlist = os.path.join(out, "rks_top_layout.v")
    with open(netlist, "w") as target:
        for path in netlists:
            with open(path) as source:
                shutil.copyfileobj(source, target)
    say(f"INFO: {len(netlists)} netlists of the layout build in {netlist}")
    return netlist


def timed(cmd, log, timeout=None, cwd=None):
    start = time.time()
    result = top.run(cmd, log=log, timeout=timeout, cwd=cwd)
    return result, time.time() - start


def build_top(netlist, models, library, out, jobs):
    """Verilator build of the top-level testbench around the netlist (or the RTL)."""
    mdir = os.path.join(out, "obj_top")
    cmd = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
           "-Wno-lint", "-Wno-style", "--x-initial", "unique", "--x-assign", "unique",
           "-CFLAGS", "-O1 -std=c++17", "--Mdir", mdir, "-o", "Vtb_top", "--top-module",
           "tb_top", f"+define+{BUILD_DEFINE}", f"-I{os.path.join(ROOT, 'rtl')}",
           f"-I{top.TOP}"]
    if netlist:
        cmd += ["+define+RKS_GATE", os.path.join(ROOT, "rtl", "rks_pkg.sv"), netlist]
        cmd += models
    else:
        cmd += ["-f", os.path.join(ROOT, "rtl", "rks_layout.f")]
    cmd += [os.path.join(top.TOP, source) for source in top.TB_SOURCES] + [library]
    if os.path.exists(mdir):
        shutil.rmtree(mdir)
    say(f"INFO: verilating the testbench around {netlist or 'the RTL'}")
    result, seconds = timed(cmd, os.path.join(out, "verilate.log"), cwd=ROOT)
    if result.returncode != 0:
        say("FAIL: verilator:\n" + "\n".join(result.stdout.splitlines()[-15:]))
        return None
    say(f"INFO: verilated in {seconds:.0f} s")
    result, seconds = timed(["make", "-s", f"-j{jobs}", "-C", mdir, "-f", "Vtb_top.mk",
                             "Vtb_top"], os.path.join(out, "compile.log"))
    if result.returncode != 0:
        say("FAIL: C++ compile:\n" + "\n".join(result.stdout.splitlines()[-15:]))
        return None
    say(f"INFO: compiled in {seconds:.0f} s")
    return os.path.join(mdir, "Vtb_top")


def run_top(binary, images, seed, out):
    """Run the test program on every thread, checked commit by commit by the model."""
    cmd = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+seed={seed}",
           f"+test={TEST_NAME}_layout"]
    for thread, program in enumerate(TEST_PROGRAMS):
        cmd.append(f"+prog{thread}={images[program][thread]}")
    log = os.path.join(out, f"{TEST_NAME}.log")
    say(f"INFO: running {TEST_NAME}: " + ", ".join(
        f"thread {t} {p}" for t, p in enumerate(TEST_PROGRAMS)))
    try:
        result, seconds = timed(cmd, log, timeout=TEST_TIMEOUT)
    except subprocess.TimeoutExpired:
        say(f"FAIL: {TEST_NAME}: wall-clock time-out after {TEST_TIMEOUT} s")
        return False
    lines = result.stdout.splitlines()
    for line in lines:
        if line.startswith(("INFO: thread", "ERROR")) or "Assertion failed" in line:
            say(f"  {line}")
    verdict = [line for line in lines if line.startswith(("PASS:", "FAIL:"))]
    say(f"INFO: {TEST_NAME} ran {seconds:.0f} s, log in {log}")
    if result.returncode != 0 or len(verdict) != 1:
        say(f"FAIL: {TEST_NAME}: no single verdict (exit code {result.returncode})")
        return False
    say(f"{verdict[0].split(':')[0]}: {TEST_NAME}: {verdict[0].split(':', 1)[1].strip()}")
    return verdict[0].startswith("PASS")


def reset_check(netlist, models, out):
    """Icarus run of the netlist from unknown state through reset."""
    binary = os.path.join(out, "reset_x.vvp")
    cmd = ["iverilog", "-g2012", f"-D{BUILD_DEFINE}", f"-I{os.path.join(ROOT, 'rtl')}",
           "-o", binary, os.path.join(ROOT, "rtl", "rks_pkg.sv"), netlist] + models + \
          [os.path.join(GATE, "tb_reset_x.sv")]
    say("INFO: compiling the reset check in Icarus")
    result, seconds = timed(cmd, os.path.join(out, "reset_x_build.log"))
    if result.returncode != 0:
        say("FAIL: iverilog:\n" + "\n".join(result.stdout.splitlines()[-15:]))
        return False
    say(f"INFO: compiled in {seconds:.0f} s")
    try:
        result, seconds = timed(["vvp", "-n", binary], os.path.join(out, "reset_x.log"),
                                timeout=3600)
    except subprocess.TimeoutExpired:
        say("FAIL: reset from X: wall-clock time-out")
        return False
    lines = result.stdout.splitlines()
    for line in lines:
        if line.startswith(("INFO", "FAIL", "PASS")):
            say(line)
    verdict = [line for line in lines if re.match(r"(PASS|FAIL): reset from X", line)]
    if not verdict:
        say(f"FAIL: reset from X: no verdict (exit code {result.returncode})")
    ok = result.returncode == 0 and len(verdict) == 1 and verdict[0].startswith("PASS")
    say(f"INFO: reset check ran {seconds:.0f} s")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist",
                        help="netlist to check instead of the synthesized layout build")
    parser.add_argument("--rtl", action="store_true",
                        help="run the top-level test on the RTL instead of the netlist")
    parser.add_argument("--check", choices=["all", "top", "reset"], default="all")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "gate"))
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)

    # Check the tools and inputs
    flow_home = os.environ.get("FLOW_HOME", "")
    missing = [tool for tool in [top.CC, "gcc", "ar", "verilator", "iverilog", "vvp"]
               if shutil.which(tool) is None]
    for tool in missing:
        say(f"FAIL: missing tool {tool}")
    if not os.path.isfile(os.path.join(flow_home, "Makefile")):
        say("FAIL: FLOW_HOME does not point at the OpenROAD flow scripts")
    models = cell_models(flow_home) if flow_home else None
    netlist = None
    if not args.rtl:
        netlist = os.path.abspath(args.netlist) if args.netlist else synthesized_netlist(out)
    if missing or models is None or not (args.rtl or (netlist and os.path.exists(netlist))):
        say("0 passed, 1 failed")
        return 1

    passed = failed = 0
    if args.check in ("all", "reset"):
        if args.rtl:
            say("FAIL: the reset check runs on the netlist only")
            failed += 1
        elif reset_check(netlist, models, out):
            passed += 1
        else:
            failed += 1

    if args.check in ("all", "top"):
        top.SLOTS = top.Slots(max(1, args.jobs))
        images = top.build_programs(os.path.join(out, "prog"))
        models_lib = top.build_model(os.path.join(out, "lib"))
        binary = None
        if images is not None and models_lib is not None:
            binary = build_top(netlist, models, models_lib[0], out, args.jobs)
        if binary and run_top(binary, images, args.seed, out):
            passed += 1
        else:
            failed += 1

    say(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
