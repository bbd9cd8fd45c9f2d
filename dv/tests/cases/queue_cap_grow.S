# Uops without a destination at the rename buffer head when the active set grows

  .text
  .globl main
main:
  la s11, buffer
  li s9, 100
  .align 3

  # Eight stores fill MEM, four multiplies INT1 and four branches INT0
1:
  sd s9, 0(s11)
  sd s9, 8(s11)
  sd s9, 16(s11)
  sd s9, 24(s11)
  sd s9, 32(s11)
  sd s9, 40(s11)
  sd s9, 48(s11)
  sd s9, 56(s11)
  mul zero, s11, s9
  mul zero, s11, s9
  mul zero, s11, s9
  mul zero, s11, s9
  bne zero, zero, 2f
  bne zero, zero, 2f
  bne zero, zero, 2f
  bne zero, zero, 2f
2:
  addi s9, s9, -1
  bnez s9, 1b

  li a0, 0
  ret

  .data
  .align 6
buffer:
  .dword 0, 0, 0, 0, 0, 0, 0, 0
