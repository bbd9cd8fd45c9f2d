# Divides and multiplies that wait in INT1 at a queue cap of one

  .text
  .globl main
main:
  li s9, 20
  li s2, -1
  li s3, 3
  li s5, 0x7654321
  addi s11, a0, 1
  .align 3

  # The divide holds the thread's one INT1 entry while the other thread's
  # divide has the divider, so the multiply behind it waits at the cap
1:
  remuw t0, s2, s3
  mulhu s0, s5, zero
  addi a0, s11, 0
  addi a1, s11, 1
  addi a2, s11, 2
  addi a3, s11, 3
  addi a4, s11, 4
  addi a5, s11, 5
  addi s9, s9, -1
  bnez s9, 1b

  li a0, 0
  ret
