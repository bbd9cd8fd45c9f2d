# Synchronous exceptions and their handler

#define RKS_TRAP_CAUSES ((1 << 2) | (1 << 3) | (1 << 4) | (1 << 5) | (1 << 6) | (1 << 7) | \
                         (1 << 11))

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s2, 0
  la s3, buffer

  # Take each exception once; the handler counts them in s2
  ecall
  ebreak
  .option push
  .option norvc
  .word 0x00000000
  .word 0x0000000b
  csrr t0, 0x7c0
  csrw mhartid, t0
  ld t1, 1(s3)
  lw t1, 2(s3)
  sh t1, 1(s3)
  sd t1, 4(s3)
  amoadd.w t1, t1, (s3)
  addi t2, s3, 3
  amoadd.d t1, t1, (t2)
  addi t2, s3, 3
  lr.d t1, (t2)
  li t2, 0x40000000
  ld t1, 0(t2)
  sw t1, 8(t2)
  amoadd.w t1, t1, (t2)
  .option pop
  c.ebreak

  # Patch the next instruction, then make fetch see it
  la t0, patch
  li t1, 0x00500593
  sw t1, 0(t0)
  fence
  fence.i
  .option push
  .option norvc
  .balign 4
patch:
  addi a1, zero, 1
  .option pop
  addi a2, a1, -5
  bnez a2, fail

  # Check the count, then leave through the CSRs the handler wrote
  csrr t3, mcause
  csrr t4, mtval
  csrr t5, mepc
  csrr t6, mscratch
  li t0, 17
  ld ra, 0(sp)
  addi sp, sp, 16
  sub a0, s2, t0
  ret
fail:
  li a0, 99
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

#include "rks_trap.h"

  .data
  .align 6
buffer:
  .dword 0x1122334455667788, 0x99aabbccddeeff00
