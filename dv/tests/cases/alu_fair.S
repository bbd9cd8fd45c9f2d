# Independent ALU streams for the fairness mix

  .text
  .globl main
main:
  li s0, 32768
  mv t1, a0
  addi t2, a0, 1
  addi t3, a0, 2
  addi t4, a0, 3
  addi t5, a0, 4
  addi t6, a0, 5
  addi a1, a0, 6
  addi a2, a0, 7
  addi a3, a0, 8
  addi a4, a0, 9
  addi a5, a0, 10
  .align 3

  # Run until mcycle reaches s0, which outlasts the measurement of cycles 4,096 to 28,672
1:
  li t0, 32
2:
  addi t1, t1, 3
  xori t2, t2, 0x55
  slli t3, t3, 1
  srli t4, t4, 1
  addi t5, t5, -7
  ori t6, t6, 0x11
  andi a1, a1, 0x7ff
  addi a2, a2, 13
  xori a3, a3, 0x3c
  addiw a4, a4, 9
  sub a5, a5, t1
  addi a6, a6, 1
  addi a7, a7, 2
  xori s2, s2, 7
  addi t0, t0, -1
  bnez t0, 2b
  csrr s1, mcycle
  bltu s1, s0, 1b
  li a0, 0
  ret
