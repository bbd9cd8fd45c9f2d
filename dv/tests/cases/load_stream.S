# Independent loads back to back on the load port

  .text
  .globl main
main:
  la s2, table
  li t0, 100
  .align 3

  # Eight loads of one line and the loop count an iteration, so the load port is busy
  # in most cycles and a fill must wait for the cycle it asks for
1:
  ld a1, 0(s2)
  ld a2, 8(s2)
  ld a3, 16(s2)
  ld a4, 24(s2)
  ld a5, 32(s2)
  ld a6, 40(s2)
  ld a7, 48(s2)
  ld t1, 56(s2)
  addi t0, t0, -1
  bnez t0, 1b
  li a0, 0
  ret

  .data
  .align 6
table:
  .dword 1, 2, 3, 4, 5, 6, 7, 8
