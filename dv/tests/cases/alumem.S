# Independent integer work with hitting loads and stores

  .text
  .globl main
main:
  la s2, src
  la s3, dst
  li t0, 1024
  .align 3
1:
  ld a1, 0(s2)
  ld a2, 8(s2)
  ld a3, 16(s2)
  ld a4, 24(s2)
  addi t1, t1, 3
  xori t2, t2, 0x55
  slli t3, t3, 1
  addi t4, t4, 5
  addi t5, t5, -7
  ori t6, t6, 0x11
  sd t1, 0(s3)
  sd t2, 8(s3)
  addi a5, a5, 1
  xori a6, a6, 7
  addi t0, t0, -1
  bnez t0, 1b
  li a0, 0
  ret

  .data
  .align 6
src:
  .dword 1, 2, 3, 4
dst:
  .dword 0, 0
