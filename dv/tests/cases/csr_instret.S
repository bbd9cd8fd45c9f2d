# Writes and reads of minstret

# A write of minstret replaces the count of its own instruction, so the next
# instruction reads the written value. Every check below counts the
# instructions retired between a write and a read. A check passes in one
# instruction (the taken beq), and no check sits between a write and its reads.
  .macro expect value, want, code
  beq \value, \want, .Lok\@
  li a0, \code
  ret
.Lok\@:
  .endm

  .text
  .globl main
main:
  # Thread t runs 4 * (4 - t) rounds, so thread 0 runs its last rounds alone
  li s0, 4
  sub s0, s0, a0
  slli s0, s0, 2
  li s1, 0

round:
  # Write with csrrw, then read three times right after
  li x5, 1000
  add x5, x5, s1
  csrrw x0, minstret, x5
  csrrs x6, minstret, x0
  csrrs x7, minstret, x0
  csrr x28, minstret
  expect x6, x5, 1
  addi t4, x5, 1
  expect x7, t4, 2
  addi t4, x5, 2
  expect x28, t4, 3

  # Read the instret copy right after a write
  li x5, 5000
  add x5, x5, s1
  csrw minstret, x5
  csrr t1, instret
  csrr t2, minstret
  csrr t3, instret
  expect t1, x5, 33
  addi t4, x5, 1
  expect t2, t4, 34
  addi t4, x5, 2
  expect t3, t4, 35

  # Return the old value with csrrw, and carry into bit 32
  li t0, 0xffffffff
  csrr t5, minstret
  csrrw t1, minstret, t0
  csrr t2, minstret
  csrr t3, minstret
  addi t4, t5, 1
  expect t1, t4, 4
  expect t2, t0, 5
  addi t4, t0, 1
  expect t3, t4, 6

  # Wrap at 64 bits
  li t0, -2
  csrw minstret, t0
  csrr t1, minstret
  csrr t2, minstret
  csrr t3, minstret
  expect t1, t0, 7
  li t4, -1
  expect t2, t4, 8
  expect t3, zero, 9

  # Set bits with csrrs
  li t5, 0x5a0
  csrr t6, minstret
  csrrs t1, minstret, t5
  csrr t2, minstret
  csrr t3, minstret
  addi t4, t6, 1
  expect t1, t4, 10
  or t4, t4, t5
  expect t2, t4, 11
  addi t4, t4, 1
  expect t3, t4, 12

  # Clear bits with csrrc
  li t5, 0x7f
  csrr t6, minstret
  csrrc t1, minstret, t5
  csrr t2, minstret
  addi t4, t6, 1
  expect t1, t4, 13
  not t5, t5
  and t4, t4, t5
  expect t2, t4, 14

  # A source register other than x0 writes even when it holds zero, so the
  # writing instruction is not counted
  li t5, 0
  csrr t6, minstret
  csrrc t1, minstret, t5
  csrr t2, minstret
  csrrs t3, minstret, t5
  csrr a1, minstret
  addi t4, t6, 1
  expect t1, t4, 15
  expect t2, t4, 16
  addi t4, t4, 1
  expect t3, t4, 17
  expect a1, t4, 18

  # Immediate forms: csrrwi, csrrsi and csrrci write, a zero csrrsi only reads
  csrrwi t1, minstret, 21
  csrr t2, minstret
  csrrsi t3, minstret, 8
  csrr a1, minstret
  csrrci a2, minstret, 6
  csrr a3, minstret
  csrrsi a4, minstret, 0
  csrr a5, minstret
  li t4, 21
  expect t2, t4, 19
  li t4, 22
  expect t3, t4, 20
  li t4, 30
  expect a1, t4, 21
  li t4, 31
  expect a2, t4, 22
  li t4, 25
  expect a3, t4, 23
  li t4, 26
  expect a4, t4, 24
  li t4, 27
  expect a5, t4, 25

  # Write right behind a burst of independent instructions, whose retirement
  # can still be pending in the counter when the write is made
  li t0, 2000
  add t0, t0, s1
  addi a1, a0, 1
  addi a2, a0, 2
  addi a3, a0, 3
  addi a4, a0, 4
  addi a5, a0, 5
  addi a6, a0, 6
  addi a7, a0, 7
  addi s2, a0, 8
  addi s3, a0, 9
  addi s4, a0, 10
  addi s5, a0, 11
  addi s6, a0, 12
  addi s7, a0, 13
  addi s8, a0, 14
  addi s9, a0, 15
  addi s10, a0, 16
  csrw minstret, t0
  csrr t1, minstret
  csrr t2, minstret
  expect t1, t0, 26
  addi t4, t0, 1
  expect t2, t4, 27

  # The same with the burst on both sides of the write
  li t0, 2500
  addi a1, a0, 1
  addi a2, a0, 2
  addi a3, a0, 3
  addi a4, a0, 4
  addi a5, a0, 5
  addi a6, a0, 6
  addi a7, a0, 7
  addi s2, a0, 8
  csrw minstret, t0
  addi a1, a0, 1
  addi a2, a0, 2
  addi a3, a0, 3
  addi a4, a0, 4
  addi a5, a0, 5
  addi a6, a0, 6
  addi a7, a0, 7
  addi s2, a0, 8
  csrr t1, minstret
  addi t4, t0, 8
  expect t1, t4, 28

  # Write, then a loop, memory accesses and a multiply before the read
  li t0, 3000
  add t0, t0, s1
  li t3, 5
  csrw minstret, t0
1:
  addi a1, a1, 1
  addi t3, t3, -1
  bnez t3, 1b
  addi sp, sp, -16
  sd t0, 0(sp)
  ld a2, 0(sp)
  mul a3, a2, s1
  addi sp, sp, 16
  csrr t1, minstret
  csrr t2, minstret
  addi t4, t0, 20
  expect t1, t4, 29
  addi t4, t4, 1
  expect t2, t4, 30
  expect a2, t0, 31

  # Read twice after no write at all
  csrr t1, minstret
  csrr t2, minstret
  addi t4, t1, 1
  expect t2, t4, 32

  addi s1, s1, 1
  blt s1, s0, round
  li a0, 0
  ret
