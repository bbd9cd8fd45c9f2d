# Independent single-cycle ALU uops, straight-line

  .text
  .globl main
main:
  mv t1, a0
  addi t2, a0, 1
  addi t3, a0, 2
  addi t4, a0, 3
  addi t5, a0, 4
  addi t6, a0, 5
  addi a1, a0, 6
  addi a2, a0, 7
  addi a3, a0, 8
  addi a4, a0, 9
  addi a5, a0, 10
  addi a6, a0, 11

  # Twelve chains advance one step per row. A group of three or more plain ALU
  # uops binds one of them to ALU2 while the thread has room in INT1, and no
  # branch breaks the stream.
  .rept 200
  addi t1, t1, 3
  xori t2, t2, 0x55
  slli t3, t3, 1
  srli t4, t4, 1
  addi t5, t5, -7
  ori t6, t6, 0x11
  andi a1, a1, 0x7ff
  addi a2, a2, 13
  xori a3, a3, 0x3c
  addiw a4, a4, 9
  sub a5, a5, t1
  add a6, a6, t2
  .endr

  li a0, 0
  ret
