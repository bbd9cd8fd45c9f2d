# Divides that keep the registers of the uops behind them in flight

  .text
  .globl main
main:
  li t0, 400
  li s2, 1000003
  li s3, 7
  .align 3

  # One divide and 28 independent ALU uops fill a 32-entry ROB partition, and
  # every one of them holds its register until the divide commits
1:
  div s4, s2, s3
  addi t1, t1, 1
  addi t2, t2, 2
  addi t3, t3, 3
  addi t4, t4, 4
  addi t5, t5, 5
  addi t6, t6, 6
  addi a1, a1, 7
  addi a2, a2, 8
  addi a3, a3, 9
  addi a4, a4, 10
  addi a5, a5, 11
  addi a6, a6, 12
  addi a7, a7, 13
  addi s5, s5, 14
  xori t1, t1, 0x15
  xori t2, t2, 0x16
  xori t3, t3, 0x17
  xori t4, t4, 0x18
  xori t5, t5, 0x19
  xori t6, t6, 0x1a
  xori a1, a1, 0x1b
  xori a2, a2, 0x1c
  xori a3, a3, 0x1d
  xori a4, a4, 0x1e
  xori a5, a5, 0x1f
  xori a6, a6, 0x20
  xori a7, a7, 0x21
  xori s5, s5, 0x22
  addi t0, t0, -1
  bnez t0, 1b
  li a0, 0
  ret
