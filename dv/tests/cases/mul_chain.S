# One dependent multiply chain, straight-line

  .text
  .globl main
main:
  li a1, 3
  addi a2, a0, 1

  # Each multiply waits for the one before, so the chain selects on ALU2 every
  # MUL_LATENCY cycles and holds INT1 entries up to the cap
  .rept 1000
  mul a2, a2, a1
  .endr

  li a0, 0
  ret
