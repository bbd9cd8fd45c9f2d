# Branches waiting on a missing load, then an exception at the head

  .text
  .globl main
main:
  la s2, chain
  li s3, 0
  li s4, 24
  li s5, 0

  # Link the cold lines in a fixed order
  mv t0, s2
  li t1, 23
1:
  addi t2, t0, 64
  sd t2, 0(t0)
  mv t0, t2
  addi t1, t1, -1
  bnez t1, 1b
  sd s2, 0(t0)

  # Each round: a miss, eight branches on its value, then an ecall
  mv t0, s2
2:
  ld t0, 0(t0)
  andi t1, t0, 64
  beqz t1, 3f
  addi s5, s5, 1
3:
  bnez t1, 4f
  addi s5, s5, 2
4:
  bltu t0, s2, 5f
  addi s5, s5, 3
5:
  bgeu t0, s2, 6f
  addi s5, s5, 4
6:
  beq t1, zero, 7f
  xori s5, s5, 5
7:
  bne t0, s2, 8f
  addi s5, s5, 6
8:
  blt t1, zero, 9f
  addi s5, s5, 7
9:
  bge t1, zero, 10f
  addi s5, s5, 8
10:
  ecall
  addi s4, s4, -1
  bnez s4, 2b

  li t0, 24
  sub a0, s3, t0
  ret

  .globl trap_entry
  .align 2
trap_entry:
  addi s3, s3, 1
  csrr t6, mepc
  addi t6, t6, 4
  csrw mepc, t6
  mret

  .section .cold, "aw", @nobits
  .align 6
chain:
  .zero 64 * 24
