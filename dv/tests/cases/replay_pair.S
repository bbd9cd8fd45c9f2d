# Consumers of two missing loads whose cancels come in turn

#define PAIRS 400
#define ROUNDS 100

  .text
  .globl main
main:
  # Write a value into both words of every pair, then wait until they drained
  la s0, pairs
  li t0, PAIRS * 2
  mv t1, s0
  addi t2, a0, 7
1:
  sd t2, 0(t1)
  addi t2, t2, 13
  addi t1, t1, 64
  addi t0, t0, -1
  bnez t0, 1b
  fence

  li s1, 0
  li s3, ROUNDS
  .align 3

  # Each pair is two loads from the cold region and their consumers. The first
  # load's base comes from the previous pair's sum, and the second load's base
  # from GAP ALU uops after it, so the second load is selected GAP cycles after
  # the first and both miss. Each consumer wakes on both speculatively.
  .macro PAIR gap
  ld a0, 0(s0)
  addi t1, s0, 64
  .rept \gap - 1
  addi t1, t1, 0
  .endr
  ld a1, 0(t1)
  add a2, a0, a1
  mul a3, a0, a1
  add s1, s1, a2
  xor s1, s1, a3
  andi t2, a2, 0
  add s0, s0, t2
  addi s0, s0, 128
  .endm

2:
  PAIR 1
  PAIR 2
  PAIR 2
  PAIR 3
  addi s3, s3, -1
  bnez s3, 2b

  li a0, 0
  ret

  .section .cold, "aw", @nobits
  .align 6
pairs:
  .space PAIRS * 128
