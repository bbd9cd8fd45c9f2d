# Three independent dependent multiply chains in one thread, straight-line

  .text
  .globl main
main:
  li a1, 3
  addi a2, a0, 1
  addi a3, a0, 2
  addi a4, a0, 3

  # Each chain waits MUL_LATENCY cycles for its last multiply, so the three
  # together can select a multiply on ALU2 in every cycle
  .rept 1000
  mul a2, a2, a1
  mul a3, a3, a1
  mul a4, a4, a1
  .endr

  li a0, 0
  ret
