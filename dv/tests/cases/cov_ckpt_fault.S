# Load access faults at the ROB head behind branches that hold every checkpoint

  .equ NO_MEMORY, 0x40000000
  .equ NODES, 24
  .equ ROUNDS, 16

  .text
  .globl main
main:
  la s2, chain
  li s3, 0
  li s4, ROUNDS
  li s5, 0
  li s6, NO_MEMORY

  # Link the cold lines in a fixed order
  mv t0, s2
  li t1, NODES - 1
1:
  addi t2, t0, 64
  sd t2, 0(t0)
  mv t0, t2
  addi t1, t1, -1
  bnez t1, 1b
  sd s2, 0(t0)

  # Each round: a miss, a load that faults once the miss returns, and eight branches on a
  # second miss behind it. The fault reaches the head while the branches still wait. The
  # fence keeps the next round from renaming before the branches of this one resolve.
  .option push
  .option norvc
  mv t0, s2
2:
  ld t0, 0(t0)
  xor t1, t0, t0
  add t1, t1, s6
  ld t2, 0(t1)
  ld t3, 0(t0)
  andi t4, t3, 64
  beqz t4, 3f
  addi s5, s5, 1
3:
  bnez t4, 4f
  addi s5, s5, 2
4:
  bltu t3, s2, 5f
  addi s5, s5, 3
5:
  bgeu t3, s2, 6f
  addi s5, s5, 4
6:
  beq t4, zero, 7f
  xori s5, s5, 5
7:
  bne t3, s2, 8f
  addi s5, s5, 6
8:
  blt t4, zero, 9f
  addi s5, s5, 7
9:
  bge t4, zero, 10f
  addi s5, s5, 8
10:
  fence
  addi s4, s4, -1
  bnez s4, 2b
  .option pop

  # Every round takes exactly one fault
  li t0, ROUNDS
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
  .zero 64 * NODES
