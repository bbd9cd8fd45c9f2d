# ALU loop with four conditional branches an iteration, for recovery tests

  .text
  .globl main
main:
  li t0, 2000
  mv t1, a0
  addi t2, a0, 1
  addi t3, a0, 2
  addi t4, a0, 3
  addi t5, a0, 4
  .align 3

  # The forward branches are never taken, so only injected mispredicts redirect
1:
  addi t1, t1, 3
  xori t2, t2, 0x55
  addi t3, t3, 5
  beqz t0, 9f
  addi t4, t4, -7
  ori t5, t5, 0x11
  addi a1, a1, 13
  bltz t0, 9f
  xori a2, a2, 0x3c
  addi a3, a3, 9
  sub a4, a4, t1
  beq t0, zero, 9f
  addi a5, a5, 1
  xori a6, a6, 7
  addi t0, t0, -1
  bnez t0, 1b
9:
  li a0, 0
  ret
