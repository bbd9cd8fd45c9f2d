#!/usr/bin/env python3
# Gate-level checks of the layout build

import argparse
import concurrent.futures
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

# Liberty groups of the ASAP7 RVT cells at the typical corner. The cell functions are the
# same at every corner.
LIBERTY_GROUPS = ["AO", "INVBUF", "OA", "SIMPLE", "SEQ"]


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


def liberty_files(flow_home):
    """One typical-corner Liberty file of each ASAP7 RVT cell group."""
    folder = os.path.join(flow_home, "platforms", "asap7", "lib", "NLDM")
    files = []
    for group in LIBERTY_GROUPS:
        found = sorted(glob.glob(os.path.join(folder, f"asap7sc7p5t_{group}_RVT_TT_nldm_*.lib*")))
        if len(found) != 1:
            say(f"FAIL: {len(found)} typical RVT Liberty files of group {group} in {folder}")
            return None
        files.append(found[0])
    return files


def netlist_list(synth):
    """Netlists of the layout build as make pnr leaves them, the top's first.

    Each folder's netlists.txt names its files by absolute path. A name is read relative to
    the folder of its list, so that a copied synthesis folder can be checked.
    """
    lists = [os.path.join(synth, "layout", "netlists.txt")] + \
        sorted(glob.glob(os.path.join(synth, "layout_rks_*", "netlists.txt")))
    if not all(os.path.exists(path) for path in lists) or len(lists) == 1:
        say(f"FAIL: no layout build netlists in {synth}; run make pnr first")
        return None
    netlists = []
    for path in lists:
        folder = os.path.dirname(path)
        marker = f"/{os.path.basename(folder)}/"
        with open(path) as handle:
            for line in handle:
                name = line.strip()
                if not name:
                    continue
                if marker in name:
                    name = os.path.join(folder, name.split(marker, 1)[1])
                netlists.append(name)
    missing = [path for path in netlists if not os.path.exists(path)]
    if missing:
        say(f"FAIL: missing netlist {missing[0]}")
        return None
    say(f"INFO: {len(netlists)} netlists of the layout build in {synth}")
    return netlists


def joined_netlist(netlists, out):
    """All netlists in one file, for Icarus."""
    netlist = os.path.join(out, "rks_top_layout.v")
    with open(netlist, "w") as target:
        for path in netlists:
            with open(path) as source:
                shutil.copyfileobj(source, target)
    return netlist


def measured(cmd, log, timeout=None, cwd=None):
    """Run a command under GNU time; returns the result, seconds and peak resident MB."""
    peak_file = log + ".peak"
    start = time.time()
    result = top.run(["/usr/bin/time", "-f", "%M", "-o", peak_file] + cmd, log=log,
                     timeout=timeout, cwd=cwd)
    seconds = time.time() - start
    peak = 0
    try:
        with open(peak_file) as handle:
            peak = int(handle.read().split()[-1]) // 1024
    except (OSError, ValueError, IndexError):
        say(f"INFO: no peak memory figure in {peak_file}")
    return result, seconds, peak


def tail(result, lines=15):
    return "\n".join(result.stdout.splitlines()[-lines:])


def flat_netlist(netlist, libraries, out):
    """One netlist file flattened down to the Liberty functions of its cells.

    Yosys builds each cell from its Liberty function and flip-flop group, flattens the cells
    into the unit, folds the tied set and reset inputs and removes the dead inverted output
    of each flip-flop. Instances of other units and parts are kept, and every ASAP7 cell must
    be gone. Returns the flat file, seconds, peak MB and the cell count before flattening.
    """
    with open(netlist) as handle:
        match = re.search(r"^module\s+(\w+)", handle.read(), re.M)
    if not match:
        say(f"FAIL: no module in {netlist}")
        return None
    module = match.group(1)
    folder = os.path.join(out, "flat")
    flat = os.path.join(folder, f"{module}.v")
    script = os.path.join(folder, f"{module}.ys")
    log = os.path.join(folder, f"{module}.log")
    text = "".join(f"read_liberty -ignore_miss_func {library}\n" for library in libraries) + \
        "opt_clean\n" \
        f"read_verilog {netlist}\n" \
        f"hierarchy -top {module}\n" \
        f"tee -q -o {flat}.cells select -count t:*_ASAP7_75t_R\n" \
        "flatten -noscopeinfo\n" \
        "opt_clean\n" \
        "opt -fast -nodffe -nosdff\n" \
        "opt_clean -purge\n" \
        f"hierarchy -top {module}\n" \
        "select -assert-none t:*_ASAP7_75t_R\n" \
        f"write_verilog -noattr {flat}\n"

    # Reuse a flat file written by the same script from the same netlist
    seconds = 0.0
    reuse = os.path.exists(script) and os.path.exists(flat) and \
        os.path.getmtime(flat) > os.path.getmtime(netlist)
    if reuse:
        with open(script) as handle:
            reuse = handle.read() == text
    if not reuse:
        with open(script, "w") as handle:
            handle.write(text)
        if os.path.exists(flat):
            os.remove(flat)
        env = dict(os.environ, TMPDIR="/tmp", TERM="xterm")
        start = time.time()
        result = subprocess.run(["/usr/bin/time", "-f", "%M", "-o", log + ".peak", "yosys",
                                 "-q", "-l", log, "-s", script],
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                env=env)
        seconds = time.time() - start
        if result.returncode != 0 or not os.path.exists(flat):
            say(f"FAIL: yosys on {module}:\n" + tail(result))
            return None
    try:
        with open(flat + ".cells") as handle:
            cells = int(re.search(r"(\d+) objects", handle.read()).group(1))
        with open(log + ".peak") as handle:
            peak = int(handle.read().split()[-1]) // 1024
    except (OSError, ValueError, AttributeError, IndexError):
        say(f"FAIL: no cell count or peak memory of {module}")
        return None
    return flat, seconds, peak, cells


def flat_netlists(netlists, libraries, out, jobs):
    """Every netlist file flattened in its own Yosys run, jobs at a time."""
    os.makedirs(os.path.join(out, "flat"), exist_ok=True)
    say(f"INFO: flattening {len(netlists)} netlists to their Liberty cell functions in Yosys")
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        results = list(pool.map(lambda path: flat_netlist(path, libraries, out), netlists))
    if None in results:
        return None
    cells = sum(result[3] for result in results)
    peak = max(result[2] for result in results)
    say(f"INFO: flattened {cells} cells in {time.time() - start:.0f} s with {jobs} jobs, "
        f"largest Yosys run {peak} MB")
    return [result[0] for result in results]


def build_top(netlists, library, out, jobs):
    """Verilator build of the top-level testbench around the flat netlists (or the RTL)."""
    mdir = os.path.join(out, "obj_top")
    cmd = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
           "-Wno-lint", "-Wno-style", "--x-initial", "unique", "--x-assign", "unique",
           "-CFLAGS", "-std=c++17", "--Mdir", mdir, "-o", "Vtb_top", "--top-module",
           "tb_top", f"+define+{BUILD_DEFINE}", f"-I{os.path.join(ROOT, 'rtl')}",
           f"-I{top.TOP}"]
    if netlists:
        cmd += ["+define+RKS_GATE", os.path.join(ROOT, "rtl", "rks_pkg.sv")] + netlists
    else:
        cmd += ["-f", os.path.join(ROOT, "rtl", "rks_layout.f")]
    cmd += [os.path.join(top.TOP, source) for source in top.TB_SOURCES] + [library]
    if os.path.exists(mdir):
        shutil.rmtree(mdir)
    say("INFO: verilating the testbench around " +
        ("the flat netlists" if netlists else "the RTL"))
    result, seconds, peak = measured(cmd, os.path.join(out, "verilate.log"), cwd=ROOT)
    if result.returncode != 0:
        say("FAIL: verilator:\n" + tail(result))
        return None
    say(f"INFO: verilated in {seconds:.0f} s, peak {peak} MB")

    # Compile the netlist's C++ without optimization. At -O1 gcc takes about five times as
    # long over it, which the short simulation does not win back.
    level = "-O0" if netlists else "-O1"
    result, seconds, peak = measured(["make", "-s", f"-j{jobs}", "-C", mdir, "-f", "Vtb_top.mk",
                                      f"OPT_FAST={level}", "Vtb_top"],
                                     os.path.join(out, "compile.log"))
    if result.returncode != 0:
        say("FAIL: C++ compile:\n" + tail(result))
        return None
    say(f"INFO: compiled at {level} in {seconds:.0f} s with {jobs} jobs, "
        f"largest process {peak} MB")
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
        result, seconds, peak = measured(cmd, log, timeout=TEST_TIMEOUT)
    except subprocess.TimeoutExpired:
        say(f"FAIL: {TEST_NAME}: wall-clock time-out after {TEST_TIMEOUT} s")
        return False
    lines = result.stdout.splitlines()
    commits = 0
    for line in lines:
        if line.startswith(("INFO: thread", "ERROR")) or "Assertion failed" in line:
            say(f"  {line}")
        match = re.match(r"INFO: thread \d+: (\d+) commits", line)
        if match:
            commits += int(match.group(1))
    verdict = [line for line in lines if line.startswith(("PASS:", "FAIL:"))]
    say(f"INFO: {TEST_NAME} ran {seconds:.0f} s, peak {peak} MB, {commits} commits compared "
        f"with the reference model, log in {log}")
    if result.returncode != 0 or len(verdict) != 1:
        say(f"FAIL: {TEST_NAME}: no single verdict (exit code {result.returncode})")
        return False
    if commits == 0:
        say(f"FAIL: {TEST_NAME}: no commit count in the log")
        return False
    say(f"{verdict[0].split(':')[0]}: {TEST_NAME}: {verdict[0].split(':', 1)[1].strip()}")
    return verdict[0].startswith("PASS")


def reset_check(netlist, models, out):
    """Icarus run of the netlist and the cell models from unknown state through reset."""
    binary = os.path.join(out, "reset_x.vvp")
    cmd = ["iverilog", "-g2012", f"-D{BUILD_DEFINE}", f"-I{os.path.join(ROOT, 'rtl')}",
           "-o", binary, os.path.join(ROOT, "rtl", "rks_pkg.sv"), netlist] + models + \
          [os.path.join(GATE, "tb_reset_x.sv")]
    say("INFO: compiling the reset check in Icarus")
    result, seconds, peak = measured(cmd, os.path.join(out, "reset_x_build.log"))
    if result.returncode != 0:
        say("FAIL: iverilog:\n" + tail(result))
        return False
    say(f"INFO: compiled in {seconds:.0f} s, peak {peak} MB")
    try:
        result, seconds, peak = measured(["vvp", "-n", binary], os.path.join(out, "reset_x.log"),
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
    say(f"INFO: reset check ran {seconds:.0f} s, peak {peak} MB")
    return ok


def cell_check(netlists, libraries, models, out):
    """Liberty function of every cell type in the netlist against the flow's cell model.

    Both descriptions of each cell are simulated side by side in Icarus: a combinational
    cell over every input combination, a flip-flop over a fixed random sequence that
    changes one input at a time.
    """
    folder = os.path.join(out, "cells")
    os.makedirs(folder, exist_ok=True)
    types = set()
    for path in netlists:
        with open(path) as handle:
            types |= set(re.findall(r"^\s+(\w+_ASAP7_75t_R)\s", handle.read(), re.M))
    types = sorted(types)
    say(f"INFO: comparing the Liberty functions of {len(types)} cell types with their models")

    # Write the Liberty cells of the netlist under their own names
    liberty_cells = os.path.join(folder, "liberty_cells.v")
    script = "".join(f"read_liberty -ignore_miss_func {library}\n" for library in libraries)
    script += "opt_clean\n" + "".join(f"rename {cell} liberty_{cell}\n" for cell in types)
    script += f"select liberty_*\nwrite_verilog -noattr -selected {liberty_cells}\n"
    with open(os.path.join(folder, "liberty_cells.ys"), "w") as handle:
        handle.write(script)
    result = top.run(["yosys", "-q", "-s", os.path.join(folder, "liberty_cells.ys")],
                     log=os.path.join(folder, "yosys.log"))
    if result.returncode != 0:
        say("FAIL: yosys:\n" + tail(result))
        return False
    with open(liberty_cells) as handle:
        text = handle.read()

    # Instantiate both descriptions of each cell on one input vector
    lines = ["`timescale 1ns / 10ps", "module tb_cells;", "  int unsigned checks = 0;",
             "  int unsigned errors = 0;"]
    tests = []
    for index, cell in enumerate(types):
        body = re.search(rf"^module liberty_{cell}\(.*?^endmodule", text, re.M | re.S)
        if not body:
            say(f"FAIL: no Liberty function of {cell}")
            return False
        inputs = re.findall(r"^\s+input (\w+);", body.group(0), re.M)
        outputs = re.findall(r"^\s+output (\w+);", body.group(0), re.M)
        width = max(1, len(inputs))
        lines.append(f"  reg [{width - 1}:0] in_{index};")
        pins = [f".{pin}(in_{index}[{bit}])" for bit, pin in enumerate(inputs)]
        for side in ("model", "liberty"):
            lines.append(f"  wire [{len(outputs) - 1}:0] {side}_{index};")
            ports = pins + [f".{pin}({side}_{index}[{bit}])" for bit, pin in enumerate(outputs)]
            name = cell if side == "model" else f"liberty_{cell}"
            lines.append(f"  {name} u_{side}_{index} ({', '.join(ports)});")
        compare = (f"checks++; if (model_{index} !== liberty_{index}) begin errors++; "
                   f"$display(\"FAIL: {cell}: inputs %b, model %b, Liberty %b\", in_{index}, "
                   f"model_{index}, liberty_{index}); end")
        if "CLK" in inputs:
            tests.append(f"    in_{index} = '0; #1; {compare}\n"
                         f"    repeat (400) begin in_{index}[$urandom % {len(inputs)}] ^= 1'b1; "
                         f"#1; {compare} end")
        else:
            tests.append(f"    for (int value = 0; value < {2 ** len(inputs)}; value++) begin "
                         f"in_{index} = value; #1; {compare} end")
    lines += ["  initial begin"] + tests + [
        '    if (errors == 0) $display("PASS: cell functions: %0d checks", checks);',
        '    else $display("FAIL: cell functions: %0d of %0d checks failed", errors, checks);',
        "    $finish;", "  end", "endmodule"]
    bench = os.path.join(folder, "tb_cells.sv")
    with open(bench, "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # Run both descriptions in Icarus
    binary = os.path.join(folder, "tb_cells.vvp")
    result = top.run(["iverilog", "-g2012", "-o", binary, bench, liberty_cells] + models,
                     log=os.path.join(folder, "build.log"))
    if result.returncode != 0:
        say("FAIL: iverilog:\n" + tail(result))
        return False
    result = top.run(["vvp", "-n", binary], log=os.path.join(folder, "run.log"))
    lines = result.stdout.splitlines()
    for line in lines[:20]:
        if line.startswith("FAIL"):
            say(line)
    verdict = [line for line in lines if re.match(r"(PASS|FAIL): cell functions", line)]
    if result.returncode != 0 or len(verdict) != 1:
        say(f"FAIL: cell functions: no verdict (exit code {result.returncode})")
        return False
    say(verdict[0])
    return verdict[0].startswith("PASS")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--synth", default=SYNTH,
                        help="synthesis folder holding layout/ and layout_rks_*/ of make pnr")
    parser.add_argument("--rtl", action="store_true",
                        help="run the top-level test on the RTL instead of the netlist")
    parser.add_argument("--check", choices=["all", "cells", "top", "reset"], default="all")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "gate"))
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)

    # Check the tools and inputs
    flow_home = os.environ.get("FLOW_HOME", "")
    missing = [tool for tool in [top.CC, "gcc", "ar", "make", "yosys", "verilator", "iverilog",
                                 "vvp", "/usr/bin/time"] if shutil.which(tool) is None]
    for tool in missing:
        say(f"FAIL: missing tool {tool}")
    models = libraries = None
    if os.path.isfile(os.path.join(flow_home, "Makefile")):
        models = cell_models(flow_home)
        libraries = liberty_files(flow_home)
    else:
        say("FAIL: FLOW_HOME does not point at the OpenROAD flow scripts")
    netlists = None if args.rtl else netlist_list(os.path.abspath(args.synth))
    if missing or models is None or libraries is None or not (args.rtl or netlists):
        say("0 passed, 1 failed")
        return 1

    passed = failed = 0
    if args.check in ("all", "cells"):
        if args.rtl:
            say("FAIL: the cell check runs on the netlist only")
            failed += 1
        elif cell_check(netlists, libraries, models, out):
            passed += 1
        else:
            failed += 1

    if args.check in ("all", "reset"):
        if args.rtl:
            say("FAIL: the reset check runs on the netlist only")
            failed += 1
        elif reset_check(joined_netlist(netlists, out), models, out):
            passed += 1
        else:
            failed += 1

    if args.check in ("all", "top"):
        top.SLOTS = top.Slots(max(1, args.jobs))
        images = top.build_programs(os.path.join(out, "prog"))
        model = top.build_model(os.path.join(out, "lib"))
        binary = None
        if images is not None and model is not None:
            flat = None
            if not args.rtl:
                flat = flat_netlists(netlists, libraries, out, args.jobs)
            if args.rtl or flat:
                binary = build_top(flat, model[0], out, args.jobs)
        if binary and run_top(binary, images, args.seed, out):
            passed += 1
        else:
            failed += 1

    say(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
