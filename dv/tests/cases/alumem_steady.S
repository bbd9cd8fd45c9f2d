# Independent integer work that the ports can take at four uops a cycle

#ifndef STEADY_ROUNDS
#define STEADY_ROUNDS 3000
#endif

  .text
  .globl main
main:
  la s2, src
  la s3, dst
  li t0, STEADY_ROUNDS
  .align 3

  # Twelve ALU uops, four hitting loads and two stores an iteration: at four uops
  # a cycle that is 89% of the three ALUs, the load port and the store port
1:
  ld a1, 0(s2)
  addi t1, t1, 3
  xori t2, t2, 0x55
  addi t3, t3, 1
  ld a2, 8(s2)
  addi t4, t4, 5
  addi t5, t5, -7
  sd t1, 0(s3)
  ld a3, 16(s2)
  ori t6, t6, 0x11
  addi a5, a5, 1
  xori a6, a6, 7
  ld a4, 24(s2)
  addi a7, a7, 9
  xori s4, s4, 3
  sd t2, 8(s3)
  addi t0, t0, -1
  bnez t0, 1b
  li a0, 0
  ret

  .data
  .align 6
src:
  .dword 1, 2, 3, 4
dst:
  .dword 0, 0
