# FP instructions in a build without FP

  .text
  .globl main
main:
  li s2, 0
  li s3, 0
  la s0, buffer

  # FS does not stick, and every FP instruction and FP CSR access traps
  li t0, 0x6000
  csrs mstatus, t0
  csrr t1, mstatus
  and t2, t1, t0
  bnez t2, fail
  .option push
  .option arch, +d
  fadd.d f3, f1, f2
  addi s3, s3, 1
  fld f3, 0(s0)
  addi s3, s3, 1
  fsw f1, 8(s0)
  addi s3, s3, 1
  c.fld fs0, 0(s0)
  addi s3, s3, 1
  fmv.d.x f3, s0
  addi s3, s3, 1
  fmv.x.w a1, f1
  addi s3, s3, 1
  fdiv.d f3, f1, f2
  addi s3, s3, 1
  fmadd.d f3, f1, f2, f4
  addi s3, s3, 1
  fcvt.w.d a1, f1, rtz
  addi s3, s3, 1
  frflags a1
  addi s3, s3, 1
  fscsr zero
  addi s3, s3, 1
  .option pop
  bne s2, s3, fail
  li a0, 0
  ret
fail:
  li a0, 1
  ret

#include "rks_trap.h"

  .data
  .align 6
buffer:
  .dword 0x3ff0000000000000, 0
