#!/usr/bin/env python3
"""Check the testbench's FP arithmetic against Spike on random and special operands."""

import argparse
import ctypes
import os
import random
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TOP = os.path.join(ROOT, "dv", "top")
CASES = os.path.join(ROOT, "dv", "tests", "cases")
CC = "riscv64-unknown-elf-gcc"
CFLAGS = ["-march=rv64imafdc_zicsr_zifencei", "-mabi=lp64", "-nostdlib", "-mcmodel=medany"]
SPIKE = ["spike", "--isa=rv64imafdc", "--priv=m", "-m0x80000000:0x400000", "-l",
         "--log-commits"]

# fp_op_e numbering of rks_pkg
OPS = {"add": 0, "sub": 1, "mul": 2, "madd": 3, "msub": 4, "nmsub": 5, "nmadd": 6, "div": 7,
       "sqrt": 8, "sgnj": 9, "sgnjn": 10, "sgnjx": 11, "min": 12, "max": 13, "eq": 14,
       "lt": 15, "le": 16, "class": 17, "mv_x_f": 18, "mv_f_x": 19, "cvt_f_f": 20,
       "cvt_x_f": 21, "cvt_f_x": 22}

# Encodings: funct7 without the format bit, funct3 (None for the rounding mode), rs2
R_TYPE = {"add": (0x00, None, None), "sub": (0x04, None, None), "mul": (0x08, None, None),
          "div": (0x0c, None, None), "sqrt": (0x2c, None, 0), "sgnj": (0x10, 0, None),
          "sgnjn": (0x10, 1, None), "sgnjx": (0x10, 2, None), "min": (0x14, 0, None),
          "max": (0x14, 1, None), "eq": (0x50, 2, None), "lt": (0x50, 1, None),
          "le": (0x50, 0, None), "class": (0x70, 1, 0), "mv_x_f": (0x70, 0, 0),
          "mv_f_x": (0x78, 0, 0)}
R4_OPCODE = {"madd": 0x43, "msub": 0x47, "nmsub": 0x4b, "nmadd": 0x4f}
INT_DEST = {"eq", "lt", "le", "class", "mv_x_f", "cvt_x_f"}
INT_SOURCE = {"mv_f_x", "cvt_f_x"}
ROUNDING = {"add", "sub", "mul", "div", "sqrt", "madd", "msub", "nmsub", "nmadd", "cvt_f_f",
            "cvt_x_f", "cvt_f_x"}
FFLAGS_READ = 0x00101e73   # csrrw t3, fflags, zero

F_RD, X_RD = 4, 5


def encode(name, dbl, rm, word, usign):
    """Instruction word of one case: rd f4 or x5, sources f1 f2 f3 or x5."""
    fmt = 1 if dbl else 0
    rs1 = X_RD if name in INT_SOURCE else 1
    rd = X_RD if name in INT_DEST else F_RD
    if name in R4_OPCODE:
        return (3 << 27) | (fmt << 25) | (2 << 20) | (rs1 << 15) | (rm << 12) | (rd << 7) | \
            R4_OPCODE[name]
    if name == "cvt_f_f":
        funct7, rs2 = 0x20 | fmt, 0 if dbl else 1
    elif name in ("cvt_x_f", "cvt_f_x"):
        funct7 = (0x60 if name == "cvt_x_f" else 0x68) | fmt
        rs2 = (0 if word else 2) | (1 if usign else 0)
    else:
        base, funct3, rs2 = R_TYPE[name]
        funct7 = base | fmt
        rs2 = 2 if rs2 is None else rs2
        rm = rm if funct3 is None else funct3
    return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (rm << 12) | (rd << 7) | 0x53


def special(dbl, rng):
    """Boundary values of one format."""
    if dbl:
        values = [0, 1, 0x000fffffffffffff, 0x0010000000000000, 0x7fefffffffffffff,
                  0x7ff0000000000000, 0x7ff8000000000000, 0x7ff0000000000001,
                  0x7ff4000000000000, 0x3ff0000000000000, 0x3fe0000000000000,
                  0x3ff8000000000000, 0x43e0000000000000, 0x41e0000000000000,
                  0x41f0000000000000, 0x43f0000000000000, 0x3fdfffffffffffff]
        return rng.choice(values) | (rng.getrandbits(1) << 63)
    values = [0, 1, 0x007fffff, 0x00800000, 0x7f7fffff, 0x7f800000, 0x7fc00000, 0x7f800001,
              0x7fa00000, 0x3f800000, 0x3f000000, 0x3fc00000, 0x5f000000, 0x4f000000,
              0x4f800000, 0x5f800000, 0x3effffff]
    return rng.choice(values) | (rng.getrandbits(1) << 31)


def structured(dbl, rng, near=None):
    """Random value with runs of ones and zeros, exponent near a given one at times."""
    mbits, ebits = (52, 11) if dbl else (23, 8)
    emax = (1 << ebits) - 1
    mant = 0
    pos = 0
    while pos < mbits:
        run = rng.randint(1, mbits)
        if rng.getrandbits(1):
            mant |= ((1 << run) - 1) << pos
        pos += run
    mant &= (1 << mbits) - 1
    if rng.random() < 0.3:
        mant = rng.getrandbits(mbits)
    if near is not None and rng.random() < 0.7:
        exp = min(emax - 1, max(0, near + rng.randint(-mbits - 3, mbits + 3)))
    else:
        exp = rng.choice([0, 1, 2, emax - 2, emax - 1, rng.randint(0, emax - 1),
                          (emax >> 1) + rng.randint(-40, 40)])
    return (rng.getrandbits(1) << (ebits + mbits)) | (exp << mbits) | mant


def operand(dbl, rng, near=None):
    pick = rng.random()
    if pick < 0.2:
        value = special(dbl, rng)
    else:
        value = structured(dbl, rng, near)
    return value


def boxed(dbl, value, rng):
    if dbl:
        return value
    if rng.random() < 0.02:
        return (rng.getrandbits(32) << 32) | value
    return 0xffffffff00000000 | value


def integer(rng):
    pick = rng.random()
    if pick < 0.3:
        return rng.choice([0, 1, 0xffffffffffffffff, 0x7fffffff, 0x80000000, 0xffffffff,
                           0x7fffffffffffffff, 0x8000000000000000, 0x0000000100000001,
                           (1 << 53) + 1, (1 << 24) + 1, (1 << 25) + 3, 0xfffffffffffffffe])
    bits = rng.choice([8, 24, 25, 32, 53, 54, 63, 64])
    value = rng.getrandbits(bits)
    return value if rng.getrandbits(1) else (-value) & 0xffffffffffffffff


def make_cases(seed, count):
    rng = random.Random(seed)
    names = list(OPS)
    cases = []
    for _ in range(count):
        name = rng.choice(names)
        dbl = rng.getrandbits(1)
        rm = rng.randint(0, 4)
        word = rng.getrandbits(1)
        usign = rng.getrandbits(1)
        if name in ("cvt_f_x", "mv_f_x"):
            a = integer(rng)
            cases.append((name, dbl, rm, word, usign, a, 0, 0))
            continue
        src_dbl = (not dbl) if name == "cvt_f_f" else dbl
        av = operand(src_dbl, rng)
        ebits, mbits = (11, 52) if src_dbl else (8, 23)
        near = (av >> mbits) & ((1 << ebits) - 1)
        bv = operand(src_dbl, rng, near)
        cv = operand(src_dbl, rng, near + rng.randint(-3, 3))
        if name in ("mul", "madd", "nmsub", "div", "add", "cvt_f_f") and rng.random() < 0.3:
            # Results near the smallest normal, where tininess after rounding decides UF
            bias = 1023 if src_dbl else 127
            ones = (1 << mbits) - 1
            av = (rng.getrandbits(1) << (ebits + mbits)) | \
                ((bias + rng.choice([0, 1, -1])) << mbits) | (ones ^ rng.getrandbits(3))
            bv = (rng.getrandbits(1) << (ebits + mbits)) | (rng.choice([0, 1, 2]) << mbits) | \
                rng.choice([0, ones, ones ^ 1, 1 << (mbits - 1), rng.getrandbits(mbits)])
            if name == "div":
                av, bv = bv, av
            cv = (rng.getrandbits(1) << (ebits + mbits)) | rng.choice([0, 1, ones, 1 << mbits])
        if name == "cvt_x_f" and rng.random() < 0.5:
            # Values near the integer range limits and halves
            limit = rng.choice([31, 32, 63, 64, 0, 1])
            bias = 1023 if src_dbl else 127
            av = (rng.getrandbits(1) << (ebits + mbits)) | ((bias + limit) << mbits) | \
                (rng.getrandbits(mbits) if rng.random() < 0.5 else 0)
        cases.append((name, dbl, rm, word, usign, boxed(src_dbl, av, rng),
                      boxed(src_dbl, bv, rng), boxed(src_dbl, cv, rng)))
    return cases


def program(cases, path):
    lines = ["  .section .text", "  .globl main", "main:", "  li t0, 0x6000",
             "  csrs mstatus, t0", "  la a0, cases"]
    data = ["  .section .data", "  .align 3", "cases:"]
    for name, dbl, rm, word, usign, a, b, c in cases:
        if name in INT_SOURCE:
            lines.append("  ld t0, 0(a0)")
        else:
            lines += ["  fld f1, 0(a0)", "  fld f2, 8(a0)", "  fld f3, 16(a0)"]
        lines += [f"  .word {encode(name, dbl, rm, word, usign):#010x}",
                  f"  .word {FFLAGS_READ:#010x}", "  addi a0, a0, 24"]
        data.append(f"  .dword {a:#x}, {b:#x}, {c:#x}")
    lines += ["  li a0, 0", "  ret"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines + data) + "\n")


COMMIT = re.compile(r"^core\s+\d+: \d 0x[0-9a-f]+ \((0x[0-9a-f]+)\)(.*)$")


def spike_results(log):
    """Destination value and fflags of each case, from the commit log."""
    results = []
    previous = None
    for line in log.splitlines():
        match = COMMIT.match(line)
        if not match:
            continue
        insn = int(match.group(1), 16)
        tokens = match.group(2).split()
        if insn == FFLAGS_READ:
            if previous is None:
                raise ValueError("fflags read without an FP instruction before it")
            flags = int(tokens[tokens.index("x28") + 1], 16)
            results.append((previous, flags))
            previous = None
            continue
        value = None
        for i, token in enumerate(tokens):
            if token in (f"f{F_RD}", f"x{X_RD}"):
                value = int(tokens[i + 1], 16)
        previous = value
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--batches", type=int, default=4)
    parser.add_argument("--cases", type=int, default=6000, help="cases per batch")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    library = os.path.join(args.out, "librks_fpu.so")
    result = subprocess.run(["gcc", "-O2", "-Wall", "-Wextra", "-std=c11", "-shared", "-fPIC",
                             os.path.join(TOP, "rks_fpu.c"), "-o", library],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        print(f"FAIL: compile rks_fpu.c:\n{result.stdout}")
        return 1
    fpu = ctypes.CDLL(library)
    fpu.rks_fpu_dpi.argtypes = [ctypes.c_int] * 5 + [ctypes.c_longlong] * 3 + \
        [ctypes.POINTER(ctypes.c_longlong)]
    fpu.rks_fpu_dpi.restype = ctypes.c_int

    total = wrong = 0
    for batch in range(args.batches):
        seed = args.seed * 1000 + batch
        cases = make_cases(seed, args.cases)
        source = os.path.join(args.out, f"fpu_{seed}.S")
        elf = os.path.join(args.out, f"fpu_{seed}.elf")
        program(cases, source)
        result = subprocess.run([CC] + CFLAGS + ["-T", os.path.join(CASES, "link.ld"),
                                                 f"-I{CASES}", os.path.join(CASES, "crt0.S"),
                                                 source, "-o", elf],
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if result.returncode != 0:
            print(f"FAIL: build {source}:\n{result.stdout[-2000:]}")
            return 1
        try:
            run = subprocess.run(SPIKE + [elf], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                 text=True, timeout=600)
        except (FileNotFoundError, subprocess.TimeoutExpired) as error:
            print(f"FAIL: spike: {error}")
            return 1
        if run.returncode != 0:
            print(f"FAIL: spike exit code {run.returncode} on {elf}")
            return 1
        try:
            seen = spike_results(run.stdout)
        except ValueError as error:
            print(f"FAIL: {elf}: {error}")
            return 1
        if len(seen) != len(cases):
            print(f"FAIL: {elf}: {len(seen)} results in the Spike log for {len(cases)} cases")
            return 1

        # Compare every case with the C arithmetic
        for case, (value, flags) in zip(cases, seen):
            name, dbl, rm, word, usign, a, b, c = case
            mine = ctypes.c_longlong()
            my_flags = fpu.rks_fpu_dpi(OPS[name], dbl, rm, word, usign,
                                       ctypes.c_longlong(a - (1 << 64) if a >> 63 else a),
                                       ctypes.c_longlong(b - (1 << 64) if b >> 63 else b),
                                       ctypes.c_longlong(c - (1 << 64) if c >> 63 else c),
                                       ctypes.byref(mine))
            my_value = mine.value & 0xffffffffffffffff
            total += 1
            if value is None or my_value != value or my_flags != flags:
                wrong += 1
                if wrong <= 20:
                    spike_text = "no write" if value is None else f"{value:#018x}"
                    print(f"FAIL: {name} dbl {dbl} rm {rm} word {word} usign {usign} "
                          f"a {a:#018x} b {b:#018x} c {c:#018x}: Spike {spike_text} "
                          f"flags {flags:#04x}, model {my_value:#018x} flags {my_flags:#04x}")
        print(f"INFO: batch {batch} (seed {seed}): {len(cases)} cases compared", flush=True)

    print(f"{'PASS' if wrong == 0 else 'FAIL'}: FP arithmetic against Spike, {total} cases, "
          f"{wrong} wrong")
    return 1 if wrong else 0


if __name__ == "__main__":
    sys.exit(main())
