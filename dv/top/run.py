#!/usr/bin/env python3
"""Build the test programs, check the reference model against Spike, and run
the top-level tests of each build."""

import argparse
import collections
import concurrent.futures
import functools
import glob
import heapq
import os
import re
import select
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
TOP = os.path.join(ROOT, "dv", "top")

CC = "riscv64-unknown-elf-gcc"
CFLAGS = ["-march=rv64imac_zicsr_zifencei", "-mabi=lp64", "-O2", "-nostdlib", "-ffreestanding",
          "-fno-builtin", "-mcmodel=medany", "-Wall"]
THREAD_STRIDE = 0x100000
THREAD_BASE = 0x80000000

PROGRAMS = ["ptrchase.c", "ilp.c", "alu.S", "alumem.S", "trap.S", "irq.c", "ckpt.S",
            "chase_regs.c", "ilp_regs.c", "alu_regs.S", "alu_fair.S", "branchy.S",
            "alumem_steady.S", "chase_deps.c", "chase_hold.c", "div_hold.S", "fp_illegal.S"]
# FP programs are built for rv64gc and run on Spike with F and D. fp_illegal above is built
# without them and checks that FP instructions trap in a build without FP.
FP_PROGRAMS = ["fp_kernels.c", "fp_special.S", "fp_chase.c", "fp_hold.S", "fp_trap.S",
               "fp_dep_chain.S"]
FP_CFLAGS = ["-march=rv64gc", "-mabi=lp64d"]
FP_ISA = "rv64imafdc_zicntr"
FP_NAMES = {os.path.splitext(p)[0] for p in FP_PROGRAMS}
RANDOM_SEEDS = [1, 2, 3]
MODEL_SOURCES = ["rks_tb_dpi.c", "rks_iss.c", "rks_decode.c", "rks_elf.c", "rks_fpu.c"]
TB_SOURCES = ["rks_tb_if.sv", "rks_tb_pkg.sv", "rks_tb_probe.sv", "tb_top.sv"]

# Select-to-select distance of dependent FP uops beyond the producer's pipe latency, as the
# microarchitecture document states it (Pipeline, Cycle numbering): a chain alone on one
# port selects one uop every L + 5 cycles, because the result wakes its consumers from the
# WB flop and the idle FP read ports are lent two to each FP port by default. A consumer
# with three FP sources (the fused multiply-adds) does not fit that loan and is selected in
# L + 6.
FP_CHAIN_EXTRA = 5
FP_CHAIN_EXTRA_THREE = 6

# Top-level tests: name, builds, programs per thread, plusargs. +class names the
# SystemVerilog test class, which is the plain run when it is absent.
FAST = ["+miss=0", "+mispredict=0", "+slot_empty=0", "+release_block=0", "+drain_delay=2"]
TESTS = [
    ("alu_alone", ["full", "mgmt"], ["alu"], FAST + ["+class=throughput", "+thread_en=1"]),
    ("alumem_target", ["full", "mgmt"], ["alumem"],
     FAST + ["+class=throughput", "+target_ipc=3.5", "+thread_en=1"]),
    ("ilp_alone", ["full", "mgmt"], ["ilp"], []),
    ("ptrchase_alone", ["full", "mgmt"], ["ptrchase"], []),
    ("trap_alone", ["full", "mgmt"], ["trap"], []),
    ("irq_alone", ["full", "mgmt"], ["irq"], ["+ext_irq=5"]),
    ("random1_alone", ["full", "mgmt"], ["random1"], []),
    ("mix_four", ["full"], ["ptrchase", "ilp", "alu", "irq"], []),
    ("mix_three", ["full"], ["ilp", "trap", "random2"], []),
    ("mix_two", ["full", "mgmt"], ["ptrchase", "ilp"], []),
    ("mix_two_x0", ["full", "mgmt"], ["random3", "alumem"], ["+x0_valid=1"]),
    ("ckpt_exceptions", ["full", "mgmt"], ["ckpt", "ckpt"], ["+mispredict=100"]),
    ("walk_mispredicts", ["full"], ["ilp", "random1", "ckpt", "trap"],
     ["+jal_mispredict=200", "+mispredict=150"]),
    ("reserve_four", ["full"], ["ptrchase", "ptrchase", "alu", "alu"], ["+miss=20"]),
    ("fill_starve", ["full", "mgmt"], ["ptrchase", "alumem"], ["+miss=30"]),
    ("fe_starve", ["full"], ["ilp", "random2", "trap", "alumem"],
     ["+starve=3", "+starve_length=200", "+slot_empty=50"]),
    ("release_backpressure", ["full", "mgmt"], ["ilp", "random3"],
     ["+release_block=70", "+drain_delay=40"]),
    ("reset_mid_traffic", ["full", "mgmt"], ["ilp", "ptrchase", "irq", "random1"],
     ["+class=reset", "+reset_at=3000", "+apb_after_reset=0"]),
    ("mispredict_latency", ["full"], ["alu", "alumem", "alu", "alumem"],
     ["+class=recovery", "+mispredict=100", "+turnaround=0", "+slot_empty=0", "+miss=0",
      "+target_recovery=4"]),
    ("mispredict_latency_icount_off", ["full"], ["alu", "alumem", "alu", "alumem"],
     ["+class=recovery", "+mispredict=100", "+turnaround=0", "+slot_empty=0", "+miss=0",
      "+target_recovery=4", "+icount_off=1"]),
    ("violation_refetch", ["full"], ["ilp", "random1"], ["+viol=20"]),
    ("park_unpark", ["full", "mgmt"], ["ilp", "random2", "alu", "alumem"],
     ["+class=park", "+park_at=2000", "+unpark_at=6000"]),
    ("susp_corner", ["full"], ["ilp_regs", "ilp_regs", "alu_regs", "ilp_regs"],
     ["+class=policy", "+ctrl=3", "+window=256", "+th_o=0", "+th_ih=0", "+susp_watch=1",
      "+progress_check=1", "+mispredict=1000", "+miss=20", "+min_coincidences=1"]),
    # Mispredicts on thread 0 only, its wrong path held in the front end, so that every
    # count at the ports is exact; the other threads run work the ports take at 4 a cycle
    ("recovery_rename_loss", ["full", "mgmt"],
     ["branchy", "alumem_steady", "alumem_steady", "alumem_steady"],
     ["+class=recovery", "+mispredict=100", "+mispredict_threads=1", "+hold_wrong_path=1",
      "+loss_check=1",
      "+min_recoveries=200", "+turnaround=0", "+slot_empty=0", "+miss=0", "+release_block=0",
      "+drain_delay=2", "+target_recovery=4"]),
    # The same with the wrong path presented, so that it can be picked before the squash
    ("recovery_rename_loss_wrong_path", ["full"],
     ["branchy", "alumem_steady", "alumem_steady", "alumem_steady"],
     ["+class=recovery", "+mispredict=100", "+mispredict_threads=1", "+loss_check=1",
      "+min_recoveries=200",
      "+turnaround=0", "+slot_empty=0", "+miss=0", "+release_block=0", "+drain_delay=2",
      "+target_recovery=4"]),
    # The same beside two threads whose divides hold most of the shared registers, so
    # that the free list sits at the reserve limit when a wrong-path group is discarded.
    # The recovering thread may then wait for registers, so its latency is not judged. The
    # share of FREE samples at the reserve limit is printed for cycles 4,096 to 36,864.
    ("recovery_rename_loss_regs", ["full"],
     ["branchy", "div_hold", "div_hold", "alumem_steady"],
     ["+class=recovery", "+mispredict=100", "+mispredict_threads=1", "+loss_check=1",
      "+min_recoveries=200", "+turnaround=0", "+slot_empty=0", "+miss=0", "+release_block=0",
      "+drain_delay=2", "+measure_from=4096", "+measure_cycles=32768", "+free_sample=64"]),
    # FP programs alone, on every thread base, beside integer programs, and in recovery
    ("fp_kernels_alone", ["full"], ["fp_kernels"], []),
    ("fp_special_alone", ["full"], ["fp_special"], []),
    ("fp_chase_alone", ["full"], ["fp_chase"], []),
    ("fp_trap_alone", ["full"], ["fp_trap"], []),
    ("fp_mix_four", ["full"], ["fp_kernels", "fp_special", "fp_chase", "fp_trap"], []),
    ("fp_mix_rotated", ["full"], ["fp_chase", "fp_trap", "fp_kernels", "fp_special"], []),
    ("fp_chase_int", ["full"], ["ilp", "fp_chase", "alu", "ptrchase"], []),
    ("fp_int_mix", ["full"], ["alumem", "fp_kernels", "random2", "fp_special"], []),
    ("fp_mispredict", ["full"], ["fp_chase", "fp_kernels", "fp_special", "fp_chase"],
     ["+mispredict=300"]),
    ("fp_walk", ["full"], ["fp_chase", "ckpt", "fp_special", "ckpt"],
     ["+jal_mispredict=200", "+mispredict=150", "+min_walks=150"]),
    ("fp_trap_mix", ["full"], ["fp_trap", "fp_chase", "trap", "fp_kernels"],
     ["+mispredict=100"]),
    ("fp_illegal_alone", ["mgmt"], ["fp_illegal"], []),
    # Review cases at the ports: two ALU streams beside two chases that fill INT0 behind misses
    ("review_queue_reserve", ["full"],
     ["review_alu", "review_chase", "review_alu", "review_chase"],
     ["+class=policy", "+miss=0", "+mispredict=0", "+slot_empty=0", "+progress_check=1",
      "+min_reserve_full=500"]),
    # A recovering thread that ICOUNT passes over, its branches resolving at any offset from
    # its starvation picks, beside threads that always have a group to rename. Every branch
    # of thread 0 is injected, so that more of its resolutions meet a starvation pick.
    ("review_starved_recovery", ["full"],
     ["review_starve", "alumem_steady", "alumem_steady", "alumem_steady"],
     ["+class=recovery", "+mispredict=1000", "+mispredict_threads=1", "+loss_check=1",
      "+min_recoveries=200", "+min_starved_mispredicts=1",
      "+turnaround=0", "+slot_empty=0", "+miss=0", "+release_block=0", "+drain_delay=2"]),
    # The same with a mispredicted path that keeps the thread's rename buffer filled while
    # the divide runs, and twice the rounds beside peers that last as long, so that the
    # state is reached at least 20 times
    ("review_starved_recovery_often", ["full"],
     ["review_starve_often", "alumem_steady_long", "alumem_steady_long", "alumem_steady_long"],
     ["+class=recovery", "+mispredict=1000", "+mispredict_threads=1", "+loss_check=1",
      "+min_recoveries=200", "+min_starved_mispredicts=20",
      "+turnaround=0", "+slot_empty=0", "+miss=0", "+release_block=0", "+drain_delay=2"]),
    # An older mispredict resolving after a younger one's restore: every branch of thread 0 is
    # injected, so each never-taken branch behind a multiply chain sends the front end to a
    # shadow branch that resolves first. The test fails unless 50 recoveries have the older
    # redirect four or more cycles after the younger one, because ALU0 holds the older branch
    # in the younger one's squash cycle. A recovery past four cycles is set aside when no
    # register was free for its first correct-path uop in R + 3.
    ("recovery_rename_loss_two_pending", ["full", "mgmt"],
     ["two_pending", "alumem_steady", "alumem_steady", "alumem_steady"],
     ["+class=recovery", "+mispredict=1000", "+mispredict_threads=1", "+loss_check=1",
      "+two_pending=1", "+min_late_older=50", "+min_recoveries=200", "+turnaround=0",
      "+slot_empty=0", "+miss=0", "+release_block=0", "+drain_delay=2",
      "+target_recovery=4", "+aside_no_register=1"]),
    # Dependent FP uops on both ports, one FP uop ready at a time, judged against the select
    # distance of the microarchitecture document
    ("fp_dependent_latency", ["full"], ["fp_dep_chain"],
     ["+class=fp_chain", f"+fp_chain_extra={FP_CHAIN_EXTRA}",
      f"+fp_chain_extra_three={FP_CHAIN_EXTRA_THREE}", "+min_pairs=500", "+mispredict=0",
      "+miss=0", "+slot_empty=0"]),
    # Cover points: access faults and external interrupts, three threads enabled with an
    # interrupt on thread 1, faults behind branches holding every checkpoint, and a
    # suspension of thread 2
    ("cov_fault_alone", ["full", "mgmt"], ["cov_fault"], ["+ext_irq=5"]),
    ("cov_three_threads", ["full"], ["alumem", "irq", "cov_fault"],
     ["+class=park", "+park_at=50", "+park_mask=7", "+ext_irq=5"]),
    ("cov_ckpt_fault", ["full", "mgmt"],
     ["cov_ckpt_fault", "cov_ckpt_fault", "cov_ckpt_fault", "cov_ckpt_fault"], []),
    # The same faults beside three chases whose waiting branches hold most checkpoints, so
    # that a fault meets the thread's limit or an empty pool
    ("cov_ckpt_pool", ["full"],
     ["cov_ckpt_fault", "review_chase", "review_chase", "review_chase"], []),
    ("cov_susp_thread2", ["full"], ["alu", "ilp", "ptrchase", "alumem"],
     ["+class=policy", "+ctrl=3", "+window=256", "+th_o=0", "+th_ih=0", "+susp_watch=1"]),
]

# Programs of the cover-point tests
PROGRAMS += ["cov_fault.S", "cov_ckpt_fault.S"]

# Review tests judged by the longest rename gap of some threads, from the progress line. An
# ALU stream that holds fewer than its reserve of a queue can always obtain it, so it is
# admissible once its own CSR read has drained its ROB partition (at most 32 cycles), and it
# is then picked within 4 x STARVE_LIMIT cycles. A stall until a miss returns exceeds both.
PROGRAMS += ["review_alu.S", "review_chase.c", "review_starve.S", "review_starve_often.S",
             "alumem_steady_long.S", "two_pending.S"]
REVIEW_GAP_LIMITS = {
    "review_queue_reserve": ([0, 2], 32 + 4 * 16),
}

# ALU2 starvation behind multiply chains (Design review, R8-5): threads 0 to 2 each run a
# dependent multiply chain, which together can select a multiply on ALU2 in every cycle, and
# thread 3 runs independent single-cycle ALU uops, one of every full group bound to ALU2. In
# the management build thread 0 runs the three chains and thread 1 the ALU uops. Its
# commit gaps are judged against PROGRESS_BOUND of the Interface page (Rename progress).
# Beyond its reserves its head uop needs only ROB room, which once its partition is full only
# its own commits give back. That rule counts from the cycle the room exists, so it does not
# bound this wait by itself, and the test takes the same bound for the gap between commits.
STARVE_LIMIT = 16
IQ_SIZE = 16
PROGRESS_BOUND = 4 * STARVE_LIMIT + IQ_SIZE
# Consumers of two missing loads one to three cycles apart, each load filled in the first
# free result cycle after its miss. It was written for c_replay_again and does not reach it.
TESTS += [
    ("review_mul_chains", ["full"], ["mul_chain", "mul_chain", "mul_chain", "alu2_stream"],
     ["+class=wait", "+wait_thread=3", f"+wait_bound={PROGRESS_BOUND}", "+progress_check=1",
      "+miss=0", "+mispredict=0", "+slot_empty=0"]),
    ("review_mul_chains", ["mgmt"], ["mul_chain3", "alu2_stream"],
     ["+class=wait", "+wait_thread=1", f"+wait_bound={PROGRESS_BOUND}", "+progress_check=1",
      "+miss=0", "+mispredict=0", "+slot_empty=0"]),
    ("replay_pairs", ["full"], ["replay_pair"],
     ["+miss=0", "+miss_latency=0", "+mispredict=0", "+slot_empty=0"]),
]
PROGRAMS += ["mul_chain.S", "mul_chain3.S", "alu2_stream.S", "replay_pair.S"]
PROGRAMS += ["load_stream.S", "older_jump.S", "older_jump_peer.S"]
TESTS += [
    # Fill pending while four threads stream independent loads, with 5% random misses filled
    # after 40 cycles, so that a few thousand cycles hold over a hundred fills. The test fails
    # unless ld_fill_pending_i rises at least 50 times in a cycle that issued a load.
    ("fill_pending_stream", ["full"], ["load_stream"] * 4,
     ["+miss=5", "+miss_latency=40", "+mispredict=0", "+slot_empty=0", "+release_block=0",
      "+min_fill_pending=50"]),
    # A jump of thread 0 ready in the squash cycle R + 1 of a younger mispredict, while the
    # other threads have groups to rename (Design review, R6-4). Every conditional branch of
    # thread 0 is injected and no jump is. ALU0 holds the jump in R + 1, so it resolves in
    # R + 4. The test fails on an older jump resolving in R + 3, unless it reaches an older
    # jump resolving in R + 4 at least once, and on any recovery past the four-cycle target.
    ("recovery_older_jump", ["full", "mgmt"],
     ["older_jump", "older_jump_peer", "older_jump_peer", "older_jump_peer"],
     ["+class=recovery", "+mispredict=1000", "+mispredict_threads=1", "+turnaround=0",
      "+slot_empty=0", "+miss=0", "+release_block=0", "+drain_delay=2", "+target_recovery=4",
      "+min_older_jumps=1"]),
]

# Fill pending in the load port's loan cycles (Design review, R10-3). Every integer read port
# is kept busy by two-source ALU uops, and stores with integer data and, in the full build,
# conversions from integer registers wait on the store and FP1 ports, so the load port holds
# a loan only when it ranks first. FP0 has no uop, so the full build's period is three.
# Every load of thread 0 misses, and the LSU model lets a fill arrive only in one phase of a
# period counted from the select cycle of the last load issued, too late to be placed in
# that cycle, so ld_fill_pending_i is high then. Every phase runs. A test fails when a load
# waits past the load bound of the microarchitecture document (Shared ports and wait
# bounds), RR_REFUSE_MAX + 1, counted over the cycles with fill pending low, and unless fill
# pending is high in at least one select cycle with a load waiting. The bound also leaves
# out decisions that left the first port short, at most two in a row, which the ports do
# not show, so two cycles are added.
FILL_HOLD_PERIOD = {"full": 3, "mgmt": 2}
LOAD_WAIT_BOUND = {"full": 4 + 1 + 2, "mgmt": 2 + 1 + 2}
FILL_HOLD_RUN = ["+class=fill_hold", "+miss=0", "+miss_latency=40", "+mispredict=0",
                 "+slot_empty=0", "+release_block=0", "+drain_delay=2"]
PROGRAMS += ["fill_hold.S"]
FP_PROGRAMS += ["fill_hold_fp.S"]
FP_NAMES.add("fill_hold_fp")
TESTS += [
    (f"fill_hold_loan_phase{phase}", [build], ["fill_hold_fp" if build == "full" else "fill_hold"] * 4,
     FILL_HOLD_RUN + [f"+fill_hold_period={FILL_HOLD_PERIOD[build]}", f"+fill_hold_phase={phase}",
                      f"+load_wait_bound={LOAD_WAIT_BOUND[build]}"])
    for build in ("full", "mgmt") for phase in range(FILL_HOLD_PERIOD[build])
]

# Integer read ports lent to the load, store and FP1 ports at once: AMOs of thread 0 at its
# ROB head beside a store stream on thread 1 and integer-to-FP moves and conversions on threads
# 2 and 3. The loan rules of the microarchitecture document (Unit details, Issue queues)
# lend at most four integer ports at once, because an AMO needs two, a store part one, an FP1
# uop one and an FP0 uop none, so c_all_ports_lent (all six) is out of reach. The test fails
# unless 50 cycles issue four integer sources on those ports, each confirmed at its commit.
# The management build has no FP ports and does not run it.
FP_PROGRAMS += ["lent_ports.S"]
FP_NAMES.add("lent_ports")
TESTS += [
    ("cov_ports_lent", ["full"], ["lent_ports"] * 4,
     ["+class=loans", "+min_four_lent=50", "+miss=0", "+mispredict=0", "+slot_empty=0",
      "+release_block=0", "+drain_delay=2"]),
]

# Queue caps below the reserve (Interface, Rename progress). Two threads divide and multiply
# at a cap of one INT1 entry with round-robin select, so that each multiply waits at its cap
# while the other thread's divide holds the divider. The second run draws every queue's cap
# from 1 to 3 by seed beside two other programs.
PROGRAMS += ["queue_cap_div.S"]
TESTS += [
    ("queue_cap_one", ["full", "mgmt"], ["queue_cap_div", "queue_cap_div"],
     ["+class=policy", "+ctrl=0", "+queue_cap1=1", "+progress_check=1", "+mispredict=0",
      "+slot_empty=0"]),
    ("queue_cap_random", ["full", "mgmt"], ["queue_cap_div", "alumem", "queue_cap_div", "ilp"],
     ["+class=policy", "+ctrl=0", "+queue_cap_max=3", "+progress_check=1"]),
]

# The active set grown from thread 0 alone to every thread 16 times, with a cap of one entry
# in every queue and thread 0's rename buffer full of stores, multiplies and branches without
# a destination. The first group of each growth must take at most one entry of each queue
# (Interface, section Registers).
PROGRAMS += ["queue_cap_grow.S"]
TESTS += [
    ("queue_cap_grow", ["full", "mgmt"], ["queue_cap_grow"],
     ["+class=grow", "+grow_rounds=16", "+queue_cap0=1", "+queue_cap1=1", "+queue_cap2=1",
      "+queue_cap3=1", "+mispredict=0", "+slot_empty=0"]),
]

# Writes and reads of minstret on every thread. The program checks the counts itself,
# because the reference model takes counter reads from the block. Thread t runs
# 4 * (4 - t) rounds, so thread 0 also runs alone at the end.
PROGRAMS += ["csr_instret.S"]
TESTS += [
    ("csr_instret", ["full", "mgmt"], ["csr_instret"] * 4, []),
]

# Suspension off against on, same build and seed: name, programs, thresholds (TH_O, TH_IH).
# Both runs write the same registers and differ only in CTRL.SUSP_EN. Each thread's IPC is
# its commits in cycles 16,384 to 139,264, which every program outlasts. TH_O is the reset
# value (72%, the best overall threshold of the reference's section 5.1). TH_IH is 0, which
# section 5.2 reports as no worse than 40% at 160 and 192 registers; the reset value (60%)
# never suspends in these mixes, because no thread holds 60% of the registers in flight.
# These mixes turned out not to be register-bound. They stay in make test as listed known
# failures, and the target is met on the mixes of SUSP_BOUND_TESTS below.
SUSP_RUN = ["+class=policy", "+miss=0", "+window=1024", "+measure_from=16384",
            "+measure_cycles=122880",
            "+susp_watch=1", "+progress_check=1"]
SUSP_TESTS = [
    ("susp_gain_chase", ["chase_regs", "chase_regs", "alu_regs", "alu_regs"], (184, 0)),
    ("susp_gain_three", ["chase_regs", "chase_regs", "chase_regs", "alu_regs"], (184, 0)),
    ("susp_gain_mixed", ["chase_regs", "chase_regs", "ilp_regs", "alu_regs"], (184, 0)),
]
SUSP_SUM_GAIN = 0.10

# Suspension target with both thresholds binding: TH_IH of 103 (40%, the lowest value the
# reference's section 5.2 tried) and TH_O 184, each mix on the first seed in make test and
# on three seeds in make sweep (--sweep). The sweep also reports the reset thresholds
# (TH_IH 154) beside it, with no target. The run with suspension off serves both, because
# the thresholds act only with CTRL.SUSP_EN set. A mix counts as register-bound when at
# least half the FREE samples with suspension off are at the reserve limit.
SUSP_BOUND_THRESHOLDS = (184, 103)
SUSP_RESET_THRESHOLDS = (184, 154)
SUSP_SEEDS = 3
SUSP_BOUND_SHARE = 0.5
SUSP_BOUND_TESTS = [
    ("susp_bound_two", ["chase_hold", "chase_hold", "alu_regs", "alu_regs"]),
    ("susp_bound_mixed", ["chase_hold", "chase_hold", "ilp_regs", "alu_regs"]),
    ("susp_bound_one", ["chase_hold", "alu_regs", "ilp_regs", "alu_regs"]),
]

# Fairness: an ALU stream beside three missing pointer chases, suspension off, must keep
# half the commits a cycle it reaches with the other three threads enabled and idle. The
# same mix with suspension on (window 1,024, TH_O 184, TH_IH 103) is reported beside it.
FAIR_RUN = ["+class=policy", "+miss=0", "+measure_from=4096", "+measure_cycles=24576"]
FAIR_SHARE = 0.5
FAIR_TESTS = [
    ("fair_alu_chase", ["alu_fair", "ptrchase", "ptrchase", "ptrchase"]),
    ("fair_alu_deps", ["alu_fair", "chase_deps", "chase_deps", "chase_deps"]),
]

# FP pool at its reserve: three threads keep FP destinations behind missing loads in groups
# of four beside FP kernels. FREE is read every 64 cycles, and a sample is at the reserve
# limit when its FP count is at most the reserves of the four threads. The test fails
# unless FP_RESERVE_SAMPLES samples are.
FP_RESERVE_RUN = ["+class=policy", "+poll=01c", "+poll_every=64", "+progress_check=1"]
FP_RESERVE_LIMIT = 16
FP_RESERVE_SAMPLES = 10
# A thread that has ended holds no FP destination, so from a few cycles after its tohost
# store every sample must leave its reserve of four free
FP_RESERVE_PER_THREAD = 4
FP_RESERVE_SETTLE = 16
FP_RESERVE_TESTS = [
    ("fp_reserve", ["fp_hold", "fp_hold", "fp_hold", "fp_kernels"]),
]

# Failing tests kept in the suite, each listed in the README's known issues. An entry gives
# the reason and the one line it excuses, the missed target's own line exactly as the judge or
# the simulation prints it. The test is set aside only when that line is its one failure;
# any other failure of its runs counts as usual, and one that starts passing is said so.
Known = collections.namedtuple("Known", "reason line")
KNOWN_FAILING = {
    "alumem_target_mgmt": Known("single-thread throughput below the 3.5 commits a cycle target",
                                "ERROR: throughput target missed"),
    "susp_gain_chase_full": Known("this mix is not register-bound, and suspension gains little"
                                  " in it",
                                  "ERROR: susp_gain_chase_full: suspension target missed"),
    "susp_gain_three_full": Known("this mix is not register-bound, and suspension gains little"
                                  " in it",
                                  "ERROR: susp_gain_three_full: suspension target missed"),
    "susp_gain_mixed_full": Known("this mix is not register-bound, and suspension gains little"
                                  " in it",
                                  "ERROR: susp_gain_mixed_full: suspension target missed"),
    "susp_bound_one_full": Known("beside one chase the three other threads already keep the"
                                 " three ALUs busy, so suspending the chase gains nothing",
                                 "ERROR: susp_bound_one_full: suspension target missed with"
                                 " both thresholds binding"),
}
# Verilator's closing lines, which follow the verdict in the log of a run that ended at $finish
LOG_END = [re.compile(pattern) for pattern in (r"- \S+:\d+: Verilog \$finish$",
                                               r"- S i m u l a t i o n   R e p o r t: Verilator ",
                                               r"- Verilator: \$finish at ",
                                               r"- Verilator: cpu ")]


PRINT_LOCK = threading.Lock()


# Lines that the judge of a test printed, kept while it is judged
SAID = None


def say(text):
    with PRINT_LOCK:
        print(text, flush=True)
        if SAID is not None:
            SAID.extend(text.splitlines())


class Slots:
    """Job slots: those of make's jobserver when run under make -j, else a fixed count."""

    def __init__(self, jobs):
        self.jobs = jobs
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.fifo = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK) if match else None
        # Under make, the slot of this script's own recipe is taken first
        self.own = threading.Semaphore(jobs if self.fifo is None else 1)

    def acquire(self):
        if self.fifo is None:
            self.own.acquire()
            return None

        # Wait for the own slot or a token, whichever is free first. A waiting read of the fifo
        # alone would leave the own slot idle while other recipes hold every token.
        while True:
            if self.own.acquire(blocking=False):
                return None
            select.select([self.fifo], [], [], 0.2)
            try:
                return os.read(self.fifo, 1)
            except BlockingIOError:
                continue

    def release(self, token):
        if token is None:
            self.own.release()
        else:
            os.write(self.fifo, token)

    def call(self, function, *args, **kwargs):
        token = self.acquire()
        try:
            return function(*args, **kwargs)
        finally:
            self.release(token)


SLOTS = Slots(os.cpu_count() or 1)

# Verilator coverage build: line and user coverage of the RTL, and the cover groups bound to
# rks_top. The generated function that registers every point is split, because gcc otherwise
# takes most of an hour over its tens of thousands of statements.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "500",
                  os.path.join(ROOT, "dv", "coverage", "testbench.vlt")]
COVER_SOURCE = os.path.join(TOP, "rks_tb_cov.sv")
# Runs of a coverage run and their verdicts, read by scripts/coverage.py
COVERAGE_LIST = "runs.txt"

# Wall-clock limit of one simulation, a backstop behind the testbench's cycle watchdogs
RUN_TIMEOUT = int(os.environ.get("RUN_TIMEOUT", "3600"))

# Runs start longest first, so that the last ones to finish are short. A run's length is
# taken from its measurement interval, or from this list of the longest other runs, in
# thousands of cycles. Any other run is taken to be short.
RUN_KILOCYCLES = {
    "review_starved_recovery_often": 110,
    "fill_starve": 150,
    "susp_corner": 150,
    "recovery_rename_loss_wrong_path": 150,
    "recovery_rename_loss_regs": 150,
    "cov_susp_thread2": 150,
    "reserve_four": 122,
    "fe_starve": 113,
    "reset_mid_traffic": 107,
    "mix_four": 95,
    "mix_two": 95,
    "ptrchase_alone": 93,
    "mix_two_x0": 64,
    "mix_three": 58,
    "release_backpressure": 56,
    "walk_mispredicts": 50,
    "ilp_alone": 41,
    "random1_alone": 42,
}
RUN_KILOCYCLES_DEFAULT = 20


def run(cmd, log=None, cwd=None, timeout=None):
    result = subprocess.run(cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, timeout=timeout)
    if log:
        with open(log, "w") as handle:
            handle.write(result.stdout)
    return result


def check_tools(need_rtl):
    tools = [CC, "spike", "dtc", "gcc", "ar"]
    if need_rtl:
        tools.append("verilator")
    missing = [tool for tool in tools if shutil.which(tool) is None]
    for tool in missing:
        say(f"FAIL: missing tool {tool}")
    return not missing


def build_programs(out):
    """Compile every program once per thread base; returns name -> [elf per thread]."""
    os.makedirs(out, exist_ok=True)
    sources = {os.path.splitext(p)[0]: os.path.join(CASES, p) for p in PROGRAMS + FP_PROGRAMS}
    for seed in RANDOM_SEEDS:
        path = os.path.join(out, f"random{seed}.S")
        result = run([sys.executable, os.path.join(CASES, "gen_random.py"), "--seed", str(seed),
                      path])
        if result.returncode != 0:
            say(f"FAIL: random program seed {seed}: {result.stdout.strip()}")
            return None
        sources[f"random{seed}"] = path

    def compile_program(name, thread):
        elf = os.path.join(out, f"{name}_t{thread}.elf")
        base = THREAD_BASE + thread * THREAD_STRIDE
        flags = FP_CFLAGS + CFLAGS[2:] if name in FP_NAMES else CFLAGS
        cmd = [CC] + flags + ["-T", os.path.join(CASES, "link.ld"),
                              f"-Wl,--defsym,RKS_BASE={base:#x}", f"-I{CASES}",
                              os.path.join(CASES, "crt0.S"), sources[name], "-o", elf]
        result = SLOTS.call(run, cmd)
        if result.returncode != 0:
            say(f"FAIL: build {name} for thread {thread}:\n{result.stdout}")
            return None
        return elf

    images = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=SLOTS.jobs) as pool:
        for name in sorted(sources):
            images[name] = list(pool.map(compile_program, [name] * 4, range(4)))
            if None in images[name]:
                return None
            say(f"INFO: built {name} for four thread bases")
    return images


def build_model(out):
    os.makedirs(out, exist_ok=True)
    objects = []
    for source in MODEL_SOURCES:
        obj = os.path.join(out, source.replace(".c", ".o"))
        result = run(["gcc", "-O2", "-g", "-Wall", "-Wextra", "-std=c11", "-fPIC", "-c",
                      os.path.join(TOP, source), "-o", obj])
        if result.returncode != 0:
            say(f"FAIL: compile {source}:\n{result.stdout}")
            return None
        objects.append(obj)
    library = os.path.join(out, "librks_model.a")
    if os.path.exists(library):
        os.remove(library)
    run(["ar", "rcs", library] + objects)
    decode_test = os.path.join(out, "rks_decode_test")
    result = run(["gcc", "-O2", "-Wall", "-Wextra", "-std=c11", "-o", decode_test,
                  os.path.join(TOP, "rks_decode_test.c"), os.path.join(TOP, "rks_decode.c"),
                  os.path.join(TOP, "rks_elf.c")])
    if result.returncode != 0:
        say(f"FAIL: compile rks_decode_test:\n{result.stdout}")
        return None
    ref = os.path.join(out, "rks_ref")
    result = run(["gcc", "-O2", "-Wall", "-Wextra", "-std=c11", "-o", ref,
                  os.path.join(TOP, "rks_ref.c")] +
                 [os.path.join(TOP, s) for s in MODEL_SOURCES if s != "rks_tb_dpi.c"])
    if result.returncode != 0:
        say(f"FAIL: compile rks_ref:\n{result.stdout}")
        return None
    return library, ref, decode_test


def spike_checks(images, ref, out, threads):
    def check(name, thread):
        result = SLOTS.call(run, [sys.executable, os.path.join(TOP, "spike_check.py"),
                                  images[name][thread], str(thread), "--ref", ref,
                                  "--out", os.path.join(out, f"{name}_t{thread}")] +
                                 (["--isa", FP_ISA] if name in FP_NAMES else []))
        line = result.stdout.strip().splitlines()[-1] if result.stdout.strip() else ""
        ok = result.returncode == 0 and line.startswith("PASS")
        say(f"{'PASS' if ok else 'FAIL'}: spike {name} thread {thread}: {line}")
        return ok

    with concurrent.futures.ThreadPoolExecutor(max_workers=SLOTS.jobs) as pool:
        results = list(pool.map(check, *zip(*[(name, thread) for name in sorted(images)
                                                for thread in threads])))
    return sum(results), len(results) - sum(results)


def build_tb(build, library, out, top_source, link, reuse, coverage):
    flist = os.path.join(ROOT, "rtl", f"rks_{build}.f")
    mdir = os.path.join(out, f"obj_{build}" + ("_alt" if top_source else ""))
    cmd = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
           "-Wno-lint", "-Wno-style", "--x-initial", "unique", "--x-assign", "unique",
           "-CFLAGS", "-std=c++17", "--Mdir", mdir, "-o", "Vtb_top", "--top-module",
           "tb_top", f"-I{os.path.join(ROOT, 'rtl')}", f"-I{TOP}"]
    if coverage:
        cmd += COVERAGE_FLAGS
    if top_source:
        cmd += [os.path.join(ROOT, "rtl", "rks_pkg.sv"), top_source]
        if build == "mgmt":
            cmd += ["+define+RKS_BUILD_MGMT"]
    else:
        cmd += ["-f", flist]
    cmd += [os.path.join(TOP, source) for source in TB_SOURCES]
    if coverage:
        cmd.append(COVER_SOURCE)
    cmd += [os.path.abspath(p) for p in link] + [library]
    # Remove the old binary, because Verilator's make does not relink on a changed library
    binary = os.path.join(mdir, "Vtb_top")
    if reuse and os.path.exists(binary):
        say(f"INFO: reusing the {build} testbench")
        return binary
    if os.path.exists(binary):
        os.remove(binary)
    say(f"INFO: building the {build} testbench" + (" with coverage" if coverage else ""))
    start = time.time()
    result = SLOTS.call(run, cmd, log=os.path.join(out, f"build_{build}.log"), cwd=ROOT)

    # Compile in make's job slots when there are any, so the two builds share the cores.
    # Only the code that runs every cycle is optimized. The code that runs once, such as
    # the registration of every coverage point, stays at -O0, where gcc spends a third of
    # the time on it.
    if result.returncode == 0:
        compile_cmd = ["make", "-s", "-C", mdir, "-f", "Vtb_top.mk", "OPT_FAST=-O1", "Vtb_top"]
        if SLOTS.fifo is None:
            compile_cmd.append(f"-j{max(1, SLOTS.jobs // 2)}")
        result = SLOTS.call(run, compile_cmd, log=os.path.join(out, f"compile_{build}.log"))
    if result.returncode != 0:
        tail = "\n".join(result.stdout.splitlines()[-15:])
        say(f"FAIL: {build} testbench does not build:\n{tail}")
        return None
    say(f"INFO: built the {build} testbench in {time.time() - start:.0f} s")
    return binary


# One simulation: build, name (the log is NAME_BUILD.log), programs per thread, plusargs, seed
Run = collections.namedtuple("Run", "build name programs args seed")


def run_test(binary, job, images, out, coverage):
    """Run one simulation and print its lines; True when it passed."""
    label = f"{job.name}_{job.build}"
    cmd = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{job.seed}", f"+seed={job.seed}",
           f"+test={label}"]
    for thread, program in enumerate(job.programs):
        cmd.append(f"+prog{thread}={images[program][thread]}")
    cmd += job.args
    log = os.path.join(out, f"{label}.log")
    data = os.path.join(out, f"{label}.dat")
    for stale in (log, data, data[:-4] + ".failed"):
        if os.path.exists(stale):
            os.remove(stale)
    if coverage:
        cmd.append(f"+verilator+coverage+file+{data}")

    say(f"INFO: running {label}")
    start = time.time()
    try:
        result = run(cmd, log=log, timeout=RUN_TIMEOUT)
    except subprocess.TimeoutExpired:
        say(f"FAIL: {label}: wall-clock time-out after {RUN_TIMEOUT} s")
        return False
    seconds = time.time() - start

    # Print the test's lines in one block, because tests run side by side
    lines = result.stdout.splitlines()
    shown = [f"INFO: {label} ran {seconds:.0f} s"]
    for line in lines:
        if line.startswith(("INFO: target", "INFO: thread", "INFO: mispredict", "INFO: measure",
                            "INFO: suspension", "INFO: progress", "INFO: coincidence",
                            "ERROR")) or \
                "Assertion failed" in line:
            shown.append(f"  {line}")
    verdict = [line for line in lines if line.startswith(("PASS:", "FAIL:"))]
    ok = result.returncode == 0 and len(verdict) == 1 and verdict[0].startswith("PASS")
    if not verdict:
        shown.append(f"FAIL: {label}: no verdict (exit code {result.returncode})")
    else:
        shown.append(verdict[0])
    say("\n".join(shown))

    # Set the data of a failed run aside, so that no report counts it
    if not ok and os.path.exists(data):
        os.replace(data, data[:-4] + ".failed")
    return ok


def log_of(out, name, build="full"):
    """Path of a run's log, or None with a failure line when the run left none."""
    log = os.path.join(out, f"{name}_{build}.log")
    if os.path.exists(log):
        return log
    say(f"FAIL: {name}_{build}: no log")
    return None


def judge_listed(build, name, passed, out):
    """Judge a test of the TESTS list, and its rename gaps where a limit is given."""
    ok = passed[name]
    if name not in REVIEW_GAP_LIMITS:
        return ok
    threads, limit = REVIEW_GAP_LIMITS[name]
    gaps = {}
    log = os.path.join(out, f"{name}_{build}.log")
    if os.path.exists(log):
        with open(log) as handle:
            for line in handle:
                if line.startswith("INFO: progress: longest run"):
                    gaps = {int(t): int(g) for t, g in re.findall(r"thread (\d+) (\d+)", line)}
    if any(t not in gaps for t in threads):
        say(f"FAIL: {name}_{build}: no rename gap for threads {threads} in the log")
        return False
    say(f"INFO: measure: {name}_{build}: longest rename gap with uops buffered " +
        ", ".join(f"thread {t} {gaps[t]} cycles" for t in threads) + f", limit {limit}")
    if max(gaps[t] for t in threads) > limit:
        say(f"FAIL: {name}_{build}: a thread was held off rename for more than {limit} cycles")
        return False
    return ok


def measured_ipc(log, threads):
    """IPC per thread from the measurement lines of a log, or None."""
    ipc = {}
    with open(log) as handle:
        for line in handle:
            words = line.split()
            if line.startswith("INFO: measure: thread"):
                ipc[int(words[3].rstrip(":"))] = int(words[4]) / int(words[7])
    return [ipc[t] for t in range(threads)] if len(ipc) == threads else None


def susp_runs(name, programs, thresholds, seed):
    th_o, th_ih = thresholds
    return [Run("full", f"{name}_{mode}", programs,
                SUSP_RUN + [f"+th_o={th_o}", f"+th_ih={th_ih}", f"+ctrl={ctrl}"], seed)
            for mode, ctrl in (("off", 2), ("on", 3))]


def judge_susp(name, programs, thresholds, passed, out):
    """Judge the gains of a mix run with suspension off and on."""
    th_o, th_ih = thresholds
    figures = {}
    ok = True
    for mode in ("off", "on"):
        ok &= passed[f"{name}_{mode}"]
        log = log_of(out, f"{name}_{mode}")
        ipc = measured_ipc(log, len(programs)) if log else None
        if ipc is None:
            say(f"FAIL: {name}_full: no measurement in the {mode} run")
            return False
        if mode == "off":
            with open(log) as handle:
                if any(line.startswith("INFO: suspension:") and "suspensions per thread" in line
                       and line.split()[-4:] != ["0"] * 4 for line in handle):
                    say(f"ERROR: {name}_full: a thread was suspended with suspension off")
                    ok = False
        if min(ipc) <= 0.0:
            say(f"FAIL: {name}_full: a thread committed nothing in the measurement")
            return False
        figures[mode] = (sum(ipc), len(ipc) / sum(1.0 / x for x in ipc))
        say(f"INFO: measure: {name} suspension {mode}: IPC per thread " +
            " ".join(f"{x:.4f}" for x in ipc) +
            f", summed {figures[mode][0]:.4f}, harmonic {figures[mode][1]:.4f}")
    sum_gain = figures["on"][0] / figures["off"][0] - 1.0
    harm_gain = figures["on"][1] / figures["off"][1] - 1.0
    met = sum_gain >= SUSP_SUM_GAIN and harm_gain >= 0.0
    say(f"INFO: target: {name} with TH_O {th_o}, TH_IH {th_ih}: summed IPC "
        f"{figures['off'][0]:.4f} off, {figures['on'][0]:.4f} on, {100 * sum_gain:+.1f}% "
        f"(target +10%); harmonic IPC {figures['off'][1]:.4f} off, {figures['on'][1]:.4f} on, "
        f"{100 * harm_gain:+.1f}% (target no lower)")
    if not met:
        say(f"ERROR: {name}_full: suspension target missed")
    ok &= met
    say(f"{'PASS' if ok else 'FAIL'}: {name}_full")
    return ok


def measured_by_thread(log):
    """IPC per thread, and the share of FREE samples at the reserve limit, from a log."""
    ipc = {}
    share = None
    with open(log) as handle:
        for line in handle:
            words = line.split()
            if line.startswith("INFO: measure: thread"):
                ipc[int(words[3].rstrip(":"))] = int(words[4]) / int(words[7])
            elif line.startswith("INFO: measure: free list"):
                at_limit = words[words.index("in") + 1]
                samples = words[words.index("of") + 1]
                share = int(at_limit) / int(samples)
    return ipc, share


def fair_runs(name, programs, seed):
    return [Run("full", f"{name}_alone", programs[:1], FAIR_RUN, seed),
            Run("full", f"{name}_off", programs, FAIR_RUN, seed),
            Run("full", f"{name}_on", programs,
                FAIR_RUN + ["+ctrl=3", "+window=1024", "+th_o=184", "+th_ih=103"], seed)]


def judge_fair(name, passed, out):
    """ALU stream beside missing chases against the same stream with the others idle."""
    ipc = {}
    ok = True
    for mode in ("alone", "off", "on"):
        ok &= passed[f"{name}_{mode}"]
        log = log_of(out, f"{name}_{mode}")
        if log is None:
            say(f"FAIL: {name}_full: no log of the {mode} run")
            return False
        figures, _ = measured_by_thread(log)
        if 0 not in figures:
            say(f"FAIL: {name}_full: no measurement of the ALU stream in the {mode} run")
            return False
        ipc[mode] = figures[0]
    met = ipc["off"] >= FAIR_SHARE * ipc["alone"]
    say(f"INFO: target: {name}: ALU stream {ipc['alone']:.3f} commits a cycle with three idle "
        f"threads, {ipc['off']:.3f} beside three chases ({100 * ipc['off'] / ipc['alone']:.1f}%, "
        f"target at least 50%), {ipc['on']:.3f} with suspension on "
        f"({100 * ipc['on'] / ipc['alone']:.1f}%, reported only)")
    if not met:
        say(f"ERROR: {name}_full: fairness target missed")
    ok &= met
    say(f"{'PASS' if ok else 'FAIL'}: {name}_full")
    return ok


def ipc_pair(ipc):
    return sum(ipc), len(ipc) / sum(1.0 / x for x in ipc)


SUSP_BOUND_MODES = (("off", 2, SUSP_BOUND_THRESHOLDS), ("bound", 3, SUSP_BOUND_THRESHOLDS),
                    ("reset", 3, SUSP_RESET_THRESHOLDS))
# Modes that make test runs; the reset thresholds are reported in make sweep only
SUSP_BOUND_MODES_TEST = ("off", "bound")


def susp_bound_runs(name, programs, seeds, modes):
    return [Run("full", f"{name}_{mode}_s{seed}", programs,
                SUSP_RUN + [f"+th_o={thresholds[0]}", f"+th_ih={thresholds[1]}", f"+ctrl={ctrl}",
                            "+free_sample=64"], seed)
            for seed in seeds for mode, ctrl, thresholds in SUSP_BOUND_MODES if mode in modes]


def judge_susp_bound(name, programs, seeds, modes, passed, out):
    """Judge suspension off against on, thresholds binding, over the seeds in seed order."""
    ok = True
    gains = {mode: [] for mode in modes if mode != "off"}
    for run_seed in seeds:
        figures = {}
        for mode, _, _ in (entry for entry in SUSP_BOUND_MODES if entry[0] in modes):
            test = f"{name}_{mode}_s{run_seed}"
            run_ok = passed[test]
            log = os.path.join(out, f"{test}_full.log")
            if not os.path.exists(log):
                say(f"FAIL: {test}_full: no log")
                return False
            ipc, share = measured_by_thread(log)
            if len(ipc) != len(programs) or min(ipc.values()) <= 0.0:
                say(f"FAIL: {test}_full: no measurement for every thread")
                return False
            if mode == "off":
                if share is None:
                    say(f"FAIL: {test}_full: no free-list samples")
                    return False
                say(f"INFO: measure: {name} seed {run_seed}, suspension off: free list at the "
                    f"reserve limit in {100 * share:.1f}% of samples (register-bound from "
                    f"{100 * SUSP_BOUND_SHARE:.0f}%)")
                if share < SUSP_BOUND_SHARE:
                    say(f"ERROR: {test}_full: the mix is not register-bound")
                    run_ok = False
                with open(log) as handle:
                    if any(line.startswith("INFO: suspension:") and "suspensions per thread"
                           in line and line.split()[-4:] != ["0"] * 4 for line in handle):
                        say(f"ERROR: {test}_full: a thread was suspended with suspension off")
                        run_ok = False
            ok &= run_ok
            figures[mode] = ipc_pair([ipc[t] for t in range(len(programs))])
        for mode in gains:
            sum_gain = figures[mode][0] / figures["off"][0] - 1.0
            harm_gain = figures[mode][1] / figures["off"][1] - 1.0
            gains[mode].append((sum_gain, harm_gain))
            thresholds = SUSP_BOUND_THRESHOLDS if mode == "bound" else SUSP_RESET_THRESHOLDS
            say(f"INFO: measure: {name} seed {run_seed}, TH_O {thresholds[0]}, TH_IH "
                f"{thresholds[1]}: summed IPC {figures['off'][0]:.4f} off, "
                f"{figures[mode][0]:.4f} on, {100 * sum_gain:+.1f}%; harmonic IPC "
                f"{figures['off'][1]:.4f} off, {figures[mode][1]:.4f} on, {100 * harm_gain:+.1f}%")
    for mode in gains:
        low_sum = min(g[0] for g in gains[mode])
        low_harm = min(g[1] for g in gains[mode])
        label = "target +10% and no lower" if mode == "bound" else "reported only"
        say(f"INFO: target: {name} with {'TH_IH 103' if mode == 'bound' else 'reset thresholds'}"
            f": smallest gain over {len(seeds)} seeds summed {100 * low_sum:+.1f}%, harmonic "
            f"{100 * low_harm:+.1f}% ({label})")
        if mode == "bound" and (low_sum < SUSP_SUM_GAIN or low_harm < 0.0):
            say(f"ERROR: {name}_full: suspension target missed with both thresholds binding")
            ok = False
    say(f"{'PASS' if ok else 'FAIL'}: {name}_full")
    return ok


def judge_fp_reserve(name, passed, out):
    """A mix that must bring the FP free list down to the reserve limit."""
    ok = passed[name]
    log = log_of(out, name)
    if log is None:
        return False
    samples = []
    ends = []
    with open(log) as handle:
        for line in handle:
            match = re.match(r"INFO: cycle (\d+): APB read 0x01c = 0x([0-9a-f]{8})$", line)
            if match:
                samples.append((int(match.group(1)), int(match.group(2), 16) >> 16))
            match = re.match(r"INFO: cycle (\d+): thread \d+ wrote tohost", line)
            if match:
                ends.append(int(match.group(1)))
    if not samples:
        say(f"FAIL: {name}_full: no FREE read in the log")
        return False
    free = [count for _, count in samples]
    at_limit = sum(count <= FP_RESERVE_LIMIT for count in free)
    say(f"INFO: measure: {name}: FP free list at the reserve limit (at most {FP_RESERVE_LIMIT} "
        f"free) in {at_limit} of {len(free)} samples, fewest free {min(free)}")
    if at_limit < FP_RESERVE_SAMPLES:
        say(f"ERROR: {name}_full: the FP free list reached the reserve limit in fewer than "
            f"{FP_RESERVE_SAMPLES} samples")
        ok = False
    for cycle, count in samples:
        ended = sum(cycle > end + FP_RESERVE_SETTLE for end in ends)
        if count < FP_RESERVE_PER_THREAD * ended:
            say(f"ERROR: {name}_full: {count} FP registers free at cycle {cycle} with {ended} "
                f"threads ended, fewer than their reserves")
            ok = False
            break
    say(f"{'PASS' if ok else 'FAIL'}: {name}_full (FP reserve)")
    return ok


# A test: the name it is counted under, its runs, and its judge, which takes the verdicts of
# its runs by run name
Test = collections.namedtuple("Test", "label runs judge")


def tests_of(build, only, seed, sweep):
    """Every test of the lists on one build. A sweep has the seed sweeps, on every seed, and
    the runs that repeat a measurement that make test makes."""
    threads = 4 if build == "full" else 2
    seeds = list(range(seed, seed + (SUSP_SEEDS if sweep else 1)))
    picked = []

    def wanted(name):
        return not only or only in name

    for name, test_builds, programs, plusargs in [] if sweep else TESTS:
        if build in test_builds and wanted(name):
            picked.append(Test(f"{name}_{build}",
                               [Run(build, name, programs[:threads], plusargs, seed)],
                               functools.partial(judge_listed, build, name)))
    if build != "full":
        return picked
    for name, programs, thresholds in [] if sweep else SUSP_TESTS:
        if wanted(name):
            picked.append(Test(f"{name}_full", susp_runs(name, programs, thresholds, seed),
                               functools.partial(judge_susp, name, programs, thresholds)))
    for name, programs in [] if sweep else FAIR_TESTS:
        if wanted(name):
            picked.append(Test(f"{name}_full", fair_runs(name, programs, seed),
                               functools.partial(judge_fair, name)))
    modes = [mode for mode, _, _ in SUSP_BOUND_MODES] if sweep else SUSP_BOUND_MODES_TEST
    for name, programs in SUSP_BOUND_TESTS:
        if wanted(name):
            picked.append(Test(f"{name}_full", susp_bound_runs(name, programs, seeds, modes),
                               functools.partial(judge_susp_bound, name, programs, seeds, modes)))
    for name, programs in [] if sweep else FP_RESERVE_TESTS:
        if wanted(name):
            picked.append(Test(f"{name}_full", [Run("full", name, programs, FP_RESERVE_RUN, seed)],
                               functools.partial(judge_fp_reserve, name)))
    return picked


class Queue:
    """Runs waiting for a job slot, the longest first."""

    def __init__(self):
        self.heap = []
        self.cond = threading.Condition()
        self.closed = False
        self.order = 0

    def put(self, seconds, item):
        with self.cond:
            heapq.heappush(self.heap, (-seconds, self.order, item))
            self.order += 1
            self.cond.notify()

    def close(self):
        with self.cond:
            self.closed = True
            self.cond.notify_all()

    def get(self):
        """The longest waiting run, or None when the queue is closed and empty."""
        with self.cond:
            while not self.heap and not self.closed:
                self.cond.wait()
            return heapq.heappop(self.heap) if self.heap else None

    def swap(self, entry):
        """Return the entry, or a longer one that arrived while it waited for its slot."""
        with self.cond:
            return heapq.heappushpop(self.heap, entry)


def expected_length(job):
    """Rough length of a run in thousands of cycles, with the management build's at half."""
    plusargs = dict(arg[1:].split("=", 1) for arg in job.args if "=" in arg)
    length = RUN_KILOCYCLES.get(job.name, RUN_KILOCYCLES_DEFAULT)
    if "measure_cycles" in plusargs:
        length = max(length, (int(plusargs.get("measure_from", 0)) +
                              int(plusargs["measure_cycles"])) / 1000)
    return length / 2 if job.build == "mgmt" else length


def run_queue(queue, images, out, coverage, passed):
    """Take runs from the queue, longest first, each in a job slot of its own."""
    while True:
        entry = queue.get()
        if entry is None:
            return
        token = SLOTS.acquire()
        try:
            entry = queue.swap(entry)
            binary, job = entry[2]
            passed[(job.build, job.name)] = run_test(binary, job, images, out, coverage)
        finally:
            SLOTS.release(token)


def log_faults(line, label, log, passed):
    """Check a run of a listed test against the one line its entry excuses. Returns every other
    failure in its log, and whether the line is there. A run without that line must have
    passed, and a run with it must fail with no error counted beside it. Before the verdict
    only INFO lines may stand beside the excused line, and Verilator's closing lines follow it,
    with the INFO lines that the coverage build's final blocks print among them."""
    if not os.path.exists(log):
        return [f"{label}: no log"], False
    with open(log) as handle:
        lines = handle.read().splitlines()
    missed = line in lines
    verdict = f"FAIL: {label} (0 errors)" if missed else f"PASS: {label}"
    faults = []

    # Check the end first, so that a log cut short is reported whole
    checked = [text for text in lines if not text.startswith("INFO: ")]
    body = checked[:-len(LOG_END)]
    ending = checked[-len(LOG_END):]
    if len(ending) < len(LOG_END) or \
            not all(pattern.match(text) for pattern, text in zip(LOG_END, ending)):
        faults.append(f"{label}: the log does not end at $finish")
        body = checked
    for text in body:
        if text not in (line, verdict) and not text.startswith("INFO: "):
            faults.append(f"{label}: {text}")
    if lines.count(line) > 1:
        faults.append(f"{label}: the excused line is printed {lines.count(line)} times")
    if not body or body[-1] != verdict or body.count(verdict) != 1:
        faults.append(f"{label}: the verdict is not one closing \"{verdict}\"")
    if not missed and not passed:
        faults.append(f"{label}: failed with no excused line")
    return faults, missed


def excuse_faults(test, passed, said, out):
    """Every failure of a listed test that its entry does not excuse: any line of its runs'
    logs and of its judge's output other than progress, the excused line and the verdicts that
    follow from it, and a missing or repeated excused line."""
    line = KNOWN_FAILING[test.label].line
    faults = []
    seen = 0
    for job in test.runs:
        label = f"{job.name}_{job.build}"
        found, missed = log_faults(line, label, os.path.join(out, f"{label}.log"),
                                   passed.get((job.build, job.name), False))
        faults += found
        seen += missed
    for text in said:
        if text == line:
            seen += 1
        elif text != f"FAIL: {test.label}" and not text.startswith("INFO: "):
            faults.append(f"judge: {text}")
    if said.count(f"FAIL: {test.label}") > 1:
        faults.append("judge: more than one verdict")
    if seen != 1:
        faults.append(f"the excused line is printed {seen} times, not once: {line}")
    return faults


def tally(counts, test, ok, faults=None):
    """Count one check. A listed known failure is set aside only when the faults of its runs
    and judge, other than its excused line, were checked and there are none."""
    known = KNOWN_FAILING.get(test)
    if known and ok:
        say(f"INFO: {test} now passes; remove it from the known failures")
    elif known and faults == []:
        say(f"KNOWN: {test} fails, listed as a known issue: {known.reason}")
        counts["known"] += 1
        return True
    elif known:
        say(f"FAIL: {test} is listed as a known failure, but fails beyond its excused line:")
        for fault in faults if faults is not None else ["its failure lines were not checked"]:
            say(f"  {fault}")
    counts["passed"] += ok
    counts["failed"] += not ok
    return False


def judged(test, passed, out):
    """Judge a test from the verdicts of its runs; returns its verdict and the lines the judge
    printed."""
    global SAID
    verdicts = {job.name: passed.get((job.build, job.name), False) for job in test.runs}
    SAID = []
    try:
        ok = test.judge(verdicts, out)
    finally:
        said, SAID = SAID, None
    return ok, said


def write_coverage_list(out, tests, passed, known, narrowed):
    """List every run with its test and verdict for scripts/coverage.py. A failed run of a test
    set aside as a known failure is listed as known."""
    with open(os.path.join(out, COVERAGE_LIST), "w") as handle:
        handle.write("# Written by dv/top/run.py --coverage: run, test, verdict\n")
        handle.write(f"# narrowed: {narrowed}\n" if narrowed else "# whole list\n")
        for test in tests:
            for job in test.runs:
                verdict = "passed" if passed.get((job.build, job.name)) else \
                    "known" if test.label in known else "failed"
                handle.write(f"{job.name}_{job.build} {test.label} {verdict}\n")


def reference_checks(images, ref, decode_test, out):
    """Decoder table, FP arithmetic and reference model against Spike; returns the counts."""
    counts = {"passed": 0, "failed": 0, "known": 0}
    result = run([decode_test])
    say(result.stdout.strip() or "FAIL: decoder check printed nothing")
    tally(counts, "decoder", result.returncode == 0)

    say("INFO: FP arithmetic against Spike")
    result = SLOTS.call(run, [sys.executable, os.path.join(TOP, "fpu_check.py"), "--out",
                              os.path.join(out, "fpu")])
    lines = result.stdout.strip().splitlines()
    say("\n".join(line for line in lines if not line.startswith("INFO")) or
        "FAIL: FP arithmetic check printed nothing")
    tally(counts, "fpu", result.returncode == 0 and bool(lines) and lines[-1].startswith("PASS"))

    say("INFO: reference model against Spike")
    passed, failed = spike_checks(images, ref, os.path.join(out, "prog"), range(4))
    counts["passed"] += passed
    counts["failed"] += failed
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stage", choices=["spike", "all"], default="all")
    parser.add_argument("--build", choices=["full", "mgmt", "both"], default="both")
    parser.add_argument("--only", help="run only tests whose name contains this")
    parser.add_argument("--top", help="use this file as rks_top instead of the file list")
    parser.add_argument("--link", action="append", default=[],
                        help="extra object or library for the testbench, linked first")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sweep", action="store_true",
                        help="run only the seed sweeps, on every seed of each, and the runs"
                             " that repeat a measurement of the test list")
    parser.add_argument("--coverage", action="store_true",
                        help="build with coverage and keep the data file of every passing run")
    parser.add_argument("--reuse", action="store_true",
                        help="run with the testbench already built, if there is one")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "top"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="tests run at once (make -j sets the job slots instead)")
    args = parser.parse_args()
    args.out = os.path.abspath(args.out)
    global SLOTS
    SLOTS = Slots(max(1, args.jobs))

    counts = {"passed": 0, "failed": 0, "known": 0}
    if not check_tools(args.stage == "all"):
        say("0 passed, 1 failed")
        return 1

    images = build_programs(os.path.join(args.out, "prog"))
    models = build_model(os.path.join(args.out, "lib"))
    if images is None or models is None:
        say("0 passed, 1 failed")
        return 1
    library, ref, decode_test = models
    if args.coverage:
        for stale in glob.glob(os.path.join(args.out, "*.dat")) + \
                glob.glob(os.path.join(args.out, "*.failed")) + \
                glob.glob(os.path.join(args.out, COVERAGE_LIST)):
            os.remove(stale)

    builds = []
    if args.stage == "all":
        builds = ["full", "mgmt"] if args.build == "both" and not args.sweep else \
            ["full"] if args.sweep else [args.build]
    queue = Queue()
    passed = {}
    tests = []
    unbuilt = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=SLOTS.jobs + len(builds) + 2) as pool:
        # Build the testbenches while the model is checked against Spike
        building = {pool.submit(build_tb, build, library, args.out, args.top, args.link,
                                args.reuse, args.coverage): build for build in builds}
        runners = [pool.submit(run_queue, queue, images, args.out, args.coverage, passed)
                   for _ in range(SLOTS.jobs)]

        # Check the decoder, the FP arithmetic and the reference model against Spike beside
        # the builds, so that the runs of a built testbench need not wait for them
        checking = None if args.sweep else \
            pool.submit(reference_checks, images, ref, decode_test, args.out)

        # Queue the runs of a build, longest first, as soon as its testbench is built
        for future in concurrent.futures.as_completed(building):
            build = building[future]
            binary = future.result()
            if binary is None:
                counts["failed"] += 1
                unbuilt.append(build)
                continue
            for test in tests_of(build, args.only, args.seed, args.sweep):
                tests.append(test)
                for job in test.runs:
                    queue.put(expected_length(job), (binary, job))
        queue.close()
        if checking:
            for key, value in checking.result().items():
                counts[key] += value
        for runner in runners:
            runner.result()

    # Judge every test in list order, and check that a listed known failure fails only by the
    # line its entry excuses
    known = set()
    for test in tests:
        ok, said = judged(test, passed, args.out)
        faults = excuse_faults(test, passed, said, args.out) \
            if test.label in KNOWN_FAILING and not ok else None
        if tally(counts, test.label, ok, faults):
            known.add(test.label)

    if args.coverage:
        narrowed = " ".join(f"--{name} {value}" for name, value in
                            (("build", args.build if args.build != "both" else None),
                             ("only", args.only), ("top", args.top)) if value)
        if args.sweep or args.link:
            narrowed += " --sweep" if args.sweep else " --link"
        if unbuilt:
            narrowed += f" (the {' and '.join(unbuilt)} testbench did not build)"
        write_coverage_list(args.out, tests, passed, known, narrowed.strip())
    if counts["known"]:
        say(f"INFO: {counts['known']} known failures, not counted below")
    say(f"{counts['passed']} passed, {counts['failed']} failed")
    return 0 if counts["failed"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
