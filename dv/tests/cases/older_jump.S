# Older jumps resolving after a younger mispredict, for recovery tests

  .option norvc
  .option norelax
  .text
  .globl main

  # One block: a jump whose base waits on a multiply and CHAIN ALU uops, then GAP
  # independent uops and a never-taken branch that needs no operand. The jump goes to
  # the next instruction, which the front end predicts, so it resolves correctly. The
  # branch is selected first, and an injected mispredict on it resolves a few cycles
  # before the jump.
  .macro block chain, gap
  mul s3, s4, s5
  .rept \chain
  addi s3, s3, 1
  .endr
  auipc t1, 0
  add t1, t1, s3
  jalr t2, (12 - \chain)(t1)
  .rept \gap
  addi s6, s6, 1
  .endr
  bne zero, zero, 8f
  .endm

main:
  li t0, 30
  li s4, 3
  li s5, 0
  .align 3

1:
  block 0, 0
  block 1, 0
  block 2, 1
  block 3, 0
  block 4, 1
  block 5, 0
  block 6, 2
  block 7, 0
  addi t0, t0, -1
  bnez t0, 1b

  li a0, 0
  ret

  # Shadow, reached only on a mispredicted path
8:
  addi a1, a1, 1
  addi a2, a2, 1
  addi a3, a3, 1
  addi a4, a4, 1
  addi a5, a5, 1
  addi a6, a6, 1
  addi a7, a7, 1
  j 8b
