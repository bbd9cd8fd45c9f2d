# Independent ALU streams broken by a serializing CSR read

  .text
  .globl main
main:
  li t0, 600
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

  # Two branches an iteration need INT0, so no run of groups avoids it
1:
  addi t1, t1, 3
  xori t2, t2, 0x55
  slli t3, t3, 1
  srli t4, t4, 1
  addi t5, t5, -7
  ori t6, t6, 0x11
  andi a1, a1, 0x7ff
  beq t0, zero, 9f
  addi a2, a2, 13
  xori a3, a3, 0x3c
  addiw a4, a4, 9
  sub a5, a5, t0
  addi a7, a7, 2
  xori s2, s2, 7
  addi t1, t1, 5
  bltz t0, 9f

  # Drain the ROB behind a serial chain, then read a CSR. The thread renames nothing for
  # about 25 cycles and holds no queue entry at the end, so its queue reserve falls back
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  addi a6, a6, 1
  csrr s3, mscratch
  addi t0, t0, -1
  bnez t0, 1b

  # The chain count must match the iterations
  li t0, 600 * 20
  sub a0, a6, t0
  ret
9:
  li a0, 1
  ret
