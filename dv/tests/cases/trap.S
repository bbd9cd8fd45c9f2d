# Synchronous exceptions and their handler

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
  li t0, 16
  ld ra, 0(sp)
  addi sp, sp, 16
  sub a0, s2, t0
  ret
fail:
  li a0, 99
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .globl trap_entry
  .align 2
trap_entry:
  csrw mscratch, t0
  csrr t0, mcause
  csrr t0, mtval
  csrr t0, mepc
  addi s2, s2, 1

  # Step over the faulting instruction, 2 or 4 bytes
  lhu t1, 0(t0)
  andi t1, t1, 3
  addi t0, t0, 2
  li t2, 3
  bne t1, t2, 1f
  addi t0, t0, 2
1:
  csrw mepc, t0
  csrr t0, mscratch
  mret

  .data
  .align 6
buffer:
  .dword 0x1122334455667788, 0x99aabbccddeeff00
