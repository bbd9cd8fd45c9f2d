# Branches behind a divide, for recovery tests of a thread that ICOUNT passes over

#ifndef ROUNDS
#define ROUNDS 600
#endif

  .text
  .globl main
main:
  li t0, ROUNDS
  li s7, 1
  addi s6, a0, 1

  # Six uops of this thread wait on each divide, so ICOUNT puts it last and it renames only
  # when starved. Its branch on the quotient resolves when the divide ends, at any offset
  # from its picks.
  .align 3
1:
  div s6, s6, s7
  add a1, a1, s6
  xor a2, a2, s6
  sub a3, a3, s6
  or a4, a4, s6
  add a5, a5, s6
  and a6, a6, s6
  bltz s6, 9f
  addi t0, t0, -1
  bnez t0, 1b

  # The quotient never changes, so the sums are known
  li t0, ROUNDS
  mul t0, t0, s6
  sub a0, a1, t0
  ret
9:
#ifdef LONG_WRONG_PATH
  # Only a mispredicted path reaches this. It keeps the thread's rename buffer filled while
  # the divide runs, so that ICOUNT passes the thread over until its starvation limit.
  .rept 16
  addi t1, t1, 1
  addi t2, t2, 1
  addi t3, t3, 1
  addi t4, t4, 1
  .endr
#endif
  li a0, 1
  ret
