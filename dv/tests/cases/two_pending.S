# Two pending mispredicts, for recovery tests

  .text
  .globl main
main:
  li t0, 300
  addi s4, a0, 3
  li s5, 5
  .align 3

  # The first eight branches compare a register with itself, so they are never taken. When
  # the front end injects a mispredict on one of them, it fetches the shadow below, whose
  # branch needs no operand and resolves first. They wait on a multiply and one to eight
  # ALU uops, so the older branch resolves at a spread of cycles after the younger one.
1:
  mul s3, s4, s5
  addi s3, s3, 1
  bne s3, s3, 8f
  mul s3, s4, s5
  addi s3, s3, 1
  addi s3, s3, 1
  bne s3, s3, 8f
  mul s3, s4, s5
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  bne s3, s3, 8f
  mul s3, s4, s5
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  bne s3, s3, 8f
  mul s3, s4, s5
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  bne s3, s3, 8f
  mul s3, s4, s5
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  bne s3, s3, 8f
  mul s3, s4, s5
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  bne s3, s3, 8f
  mul s3, s4, s5
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  addi s3, s3, 1
  bne s3, s3, 8f
  add s6, s6, s3
  addi t0, t0, -1
  bnez t0, 1b

  # The last value of the chain is s4 x 5 + 8 on every iteration
  li t1, 300
  li t2, 5
  mul t3, s4, t2
  addi t3, t3, 8
  mul t3, t3, t1
  sub a0, s6, t3
  ret

  # Shadow, reached only on a mispredicted path
8:
  bne zero, zero, 7f
9:
  addi a1, a1, 1
  addi a2, a2, 1
  addi a3, a3, 1
  addi a4, a4, 1
  addi a5, a5, 1
  addi a6, a6, 1
  addi a7, a7, 1
  j 9b
7:
  addi a1, a1, 2
  j 9b
