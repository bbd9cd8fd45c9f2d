# FP instructions that trap at the head, with FP work in flight

#define MSTATUS_FS       0x6000
#define MSTATUS_FS_INIT  0x2000
#define MSTATUS_SD_BIT   63

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s2, 0
  li s3, 0
  li s5, 0
  la s0, buffer
  li t0, 0x4008000000000000
  fmv.d.x f1, t0
  li t0, 0x3ff8000000000000
  fmv.d.x f2, t0
  fmv.d.x f4, t0

  # With FS off every FP instruction and FP CSR access traps
  li t0, MSTATUS_FS
  csrc mstatus, t0
  csrr t1, mstatus
  and t2, t1, t0
  bnez t2, fail
  bltz t1, fail
  fadd.d f3, f1, f2
  addi s3, s3, 1
  flw f3, 0(s0)
  addi s3, s3, 1
  fsd f1, 8(s0)
  addi s3, s3, 1
  c.fld fs0, 0(s0)
  addi s3, s3, 1
  c.fsdsp fs1, 8(sp)
  addi s3, s3, 1
  fmv.x.d a1, f1
  addi s3, s3, 1
  fmv.d.x f3, zero
  addi s3, s3, 1
  fcvt.d.l f3, s3
  addi s3, s3, 1
  fdiv.d f3, f1, f2
  addi s3, s3, 1
  fmadd.s f3, f1, f2, f4
  addi s3, s3, 1
  feq.d a1, f1, f2
  addi s3, s3, 1
  frflags a1
  addi s3, s3, 1
  fsrmi 1
  addi s3, s3, 1
  csrr a1, fcsr
  addi s3, s3, 1
  csrw frm, zero
  addi s3, s3, 1
  bne s2, s3, fail

  # FS initial: reads and quiet compares leave it clean
  li t0, MSTATUS_FS_INIT
  csrs mstatus, t0
  frflags a1
  feq.d a1, f1, f2
  fmv.x.d a2, f1
  csrr t1, mstatus
  li t0, MSTATUS_FS
  and t2, t1, t0
  li t3, MSTATUS_FS_INIT
  bne t2, t3, fail
  bltz t1, fail

  # A flag raised without an FP destination makes it dirty
  li t0, 0x7ff8000000000000
  fmv.d.x f5, t0
  li t0, MSTATUS_FS
  csrc mstatus, t0
  li t0, MSTATUS_FS_INIT
  csrs mstatus, t0
  flt.d a1, f5, f1
  csrr t1, mstatus
  bgez t1, fail
  frflags a1
  li t0, 0x10
  bne a1, t0, fail
  fsflags zero

  # So do an FP destination and a write to frm
  li t0, MSTATUS_FS
  csrc mstatus, t0
  li t0, MSTATUS_FS_INIT
  csrs mstatus, t0
  fadd.d f6, f1, f2
  csrr t1, mstatus
  bgez t1, fail
  li t0, MSTATUS_FS
  csrc mstatus, t0
  li t0, MSTATUS_FS_INIT
  csrs mstatus, t0
  fsrmi 0
  csrr t1, mstatus
  bgez t1, fail

  # Reserved rounding modes in the static field trap, with divides and FMAs in flight
  mv s3, s2
  fdiv.d f7, f1, f2
  fmadd.d f8, f1, f2, f4
  .insn r 0x53, 5, 0x01, f3, f1, f2
  fdiv.d f9, f2, f1
  fmadd.d f10, f2, f2, f7
  addi s3, s3, 1
  fsqrt.d f11, f1
  .insn r 0x53, 6, 0x2d, f3, f1, f0
  fsqrt.d f12, f2
  fmul.d f13, f11, f2
  addi s3, s3, 1
  fdiv.d f14, f1, f2
  .insn r4 0x43, 5, 0x01, f3, f1, f2, f4
  fmadd.d f15, f14, f2, f1
  addi s3, s3, 1
  .insn r 0x53, 6, 0x61, a1, f1, x0
  addi s3, s3, 1
  bne s2, s3, fail

  # Reserved modes in frm trap only when an instruction uses them
  li s4, 5
1:
  fsrm s4
  fdiv.d f16, f2, f1, rne
  fadd.d f3, f1, f2
  fsqrt.d f17, f16, rtz
  addi s3, s3, 1
  fcvt.l.d a1, f1
  addi s3, s3, 1
  fmul.s f3, f1, f2
  addi s3, s3, 1
  fadd.d f18, f1, f2, rne
  fsgnj.d f19, f1, f2
  fcvt.d.s f20, f2
  addi s4, s4, 1
  li t0, 8
  bne s4, t0, 1b
  bne s2, s3, fail
  fsrmi 0

  # Fold the FP results of the path between the traps
  fmv.x.d t1, f7
  fmv.x.d t2, f8
  xor s5, s5, t1
  xor s5, s5, t2
  fmv.x.d t1, f10
  fmv.x.d t2, f13
  xor s5, s5, t1
  xor s5, s5, t2
  fmv.x.d t1, f15
  fmv.x.d t2, f17
  xor s5, s5, t1
  xor s5, s5, t2
  fmv.x.d t1, f18
  fmv.x.d t2, f20
  xor s5, s5, t1
  xor s5, s5, t2
  sd s5, 16(s0)
  li a0, 0
  j 2f
fail:
  li a0, 1
2:
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

#include "rks_trap.h"

  .data
  .align 6
buffer:
  .dword 0x3ff0000000000000, 0, 0, 0
