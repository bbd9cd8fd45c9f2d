#!/usr/bin/env python3
"""Run a program on Spike and check the reference model against its commits."""

import argparse
import re
import subprocess
import sys

COMMIT = re.compile(r"^core\s+\d+: \d 0x([0-9a-f]+) \((0x[0-9a-f]+)\)(.*)$")
TRAP = re.compile(r"^core\s+\d+: exception (?:interrupt #(\d+)|(\w+)), epc 0x([0-9a-f]+)")
TVAL = re.compile(r"^core\s+\d+:\s+tval 0x([0-9a-f]+)")
OTHER = re.compile(r"^core\s+\d+: (0x[0-9a-f]+ \(|>>>>)")

CAUSES = {
    "trap_instruction_address_misaligned": 0,
    "trap_instruction_access_fault": 1,
    "trap_illegal_instruction": 2,
    "trap_breakpoint": 3,
    "trap_load_address_misaligned": 4,
    "trap_load_access_fault": 5,
    "trap_store_address_misaligned": 6,
    "trap_store_access_fault": 7,
    "trap_machine_ecall": 11,
}

SPIKE_MEMORY = "0x80000000:0x400000"

# CSR writes compared after each instruction: fflags, frm, fcsr, mstatus, mie,
# mtvec, mscratch, mepc, mcause, mtval
CHECKED_CSRS = {0x001, 0x002, 0x003, 0x300, 0x304, 0x305, 0x340, 0x341, 0x342, 0x343}


def parse(log_lines):
    """Turn Spike's log into model events; fail on any line not understood."""
    events = []
    started = False
    pending_exc = None
    for number, line in enumerate(log_lines, 1):
        line = line.rstrip("\n")
        match = COMMIT.match(line)
        if match:
            pc = int(match.group(1), 16)
            if pc >= 0x80000000:
                started = True
            if not started:
                continue
            pending_exc = None
            rd, value, st_addr, st_data = 0, 0, 0, 0
            frd, fvalue = 0, 0
            csrs = []
            tokens = match.group(3).split()
            i = 0
            while i < len(tokens):
                tok = tokens[i]
                if re.fullmatch(r"x\d+", tok):
                    rd, value = int(tok[1:]), int(tokens[i + 1], 16)
                    i += 2
                elif re.fullmatch(r"f\d+", tok):
                    # FP destination, sent as its number plus one
                    frd, fvalue = int(tok[1:]) + 1, int(tokens[i + 1], 16)
                    i += 2
                elif tok == "mem":
                    addr = int(tokens[i + 1], 16)
                    i += 2
                    if i < len(tokens) and tokens[i].startswith("0x"):
                        st_addr, st_data = addr, int(tokens[i], 16)
                        i += 1
                elif re.fullmatch(r"c\d+_\w+", tok):
                    number_csr = int(tok[1:].split("_")[0])
                    if number_csr in CHECKED_CSRS:
                        csrs.append(f"{number_csr:x} {int(tokens[i + 1], 16):x}")
                    i += 2
                else:
                    raise ValueError(f"log line {number}: unparsed token {tok!r}: {line}")
            events.append(f"ret {pc:x} {int(match.group(2), 16):x} {rd:x} {value:x} {st_addr:x} "
                          f"{st_data:x} {frd:x} {fvalue:x}")
            events += [f"csr {text}" for text in csrs]
            continue
        match = TRAP.match(line)
        if match:
            if not started:
                continue
            epc = int(match.group(3), 16)
            if match.group(1) is not None:
                events.append(f"irq {int(match.group(1)):x} {epc:x}")
            else:
                name = match.group(2)
                if name not in CAUSES:
                    raise ValueError(f"log line {number}: unknown trap {name}")
                events.append(f"exc {CAUSES[name]:x} {epc:x} 0")
                pending_exc = len(events) - 1
            continue
        match = TVAL.match(line)
        if match:
            if pending_exc is not None:
                parts = events[pending_exc].split()
                parts[3] = match.group(1).lstrip("0") or "0"
                events[pending_exc] = " ".join(parts)
            continue
        if OTHER.match(line) or not line.strip():
            continue
        raise ValueError(f"log line {number}: unparsed: {line}")
    return events


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("elf")
    parser.add_argument("hartid", type=int)
    parser.add_argument("--ref", required=True, help="reference model runner")
    parser.add_argument("--out", required=True, help="prefix of the log and event files")
    parser.add_argument("--spike", default="spike")
    parser.add_argument("--isa", default="rv64imac_zicntr",
                        help="Spike's ISA string; without F the model has no FP, as the"
                             " management build")
    parser.add_argument("--timeout", type=int, default=120)
    args = parser.parse_args()
    has_fp = "f" in args.isa.lower().split("_")[0][4:] or "g" in args.isa.lower()[4:5]

    cmd = [args.spike, f"--isa={args.isa}", "--priv=m", f"--hartids={args.hartid}",
           f"-m{SPIKE_MEMORY}", "-l", "--log-commits", args.elf]
    try:
        run = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                             text=True, timeout=args.timeout)
    except FileNotFoundError:
        print(f"FAIL: {args.elf}: spike not found")
        return 1
    except subprocess.TimeoutExpired:
        print(f"FAIL: {args.elf}: spike timed out after {args.timeout} s")
        return 1
    with open(args.out + ".spike.log", "w") as handle:
        handle.write(run.stdout)
    if run.returncode != 0:
        print(f"FAIL: {args.elf}: spike exit code {run.returncode} (tohost code {run.returncode})")
        return 1

    try:
        events = parse(run.stdout.splitlines())
    except ValueError as error:
        print(f"FAIL: {args.elf}: {error}")
        return 1
    with open(args.out + ".events", "w") as handle:
        handle.write("\n".join(events) + "\n")

    check = subprocess.run([args.ref, args.elf, str(args.hartid), args.out + ".events"] +
                           ([] if has_fp else ["nofp"]),
                           stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    status = check.stdout.strip().splitlines()
    print(f"{status[-1] if status else 'FAIL: no output from the model'} ({args.elf}, hart {args.hartid})")
    return 0 if check.returncode == 0 and status and status[-1].startswith("PASS") else 1


if __name__ == "__main__":
    sys.exit(main())
