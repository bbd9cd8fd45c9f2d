// Rakvere-SMT counting trap handler

#ifndef RKS_TRAP_H
#define RKS_TRAP_H

// A program defines RKS_TRAP_CAUSES, a bit mask of the exception causes it
// takes, before it includes this file. The handler counts every such trap in
// s2, checks mtval where the cause fixes it and steps over the instruction.
// Every other register is kept, so a program can fault twice on one address.
#ifndef RKS_TRAP_CAUSES
#define RKS_TRAP_CAUSES (1 << 2)
#endif

#define RKS_TRAP_FAIL 0x201

  .text
  .globl trap_entry
  .align 2
trap_entry:
  csrw mscratch, t0
  addi sp, sp, -32
  sd t1, 0(sp)
  sd t2, 8(sp)
  sd t3, 16(sp)

  # Read the instruction bits and the address after them
  csrr t0, mepc
  lhu t1, 0(t0)
  andi t2, t1, 3
  addi t0, t0, 2
  li t3, 3
  bne t2, t3, 1f
  lhu t2, 0(t0)
  slli t2, t2, 16
  or t1, t1, t2
  addi t0, t0, 2
1:

  # Fail on an interrupt or a cause the program does not take
  csrr t2, mcause
  bltz t2, 8f
  li t3, 63
  bgtu t2, t3, 8f
  li t3, RKS_TRAP_CAUSES
  srl t3, t3, t2
  andi t3, t3, 1
  beqz t3, 8f

  # Check mtval: instruction bits, the PC of ebreak, zero for ecall
  csrr t3, mtval
  csrr t2, mcause
  addi t2, t2, -2
  bnez t2, 2f
  bne t1, t3, 8f
  j 4f
2:
  addi t2, t2, -1
  bnez t2, 3f
  csrr t1, mepc
  bne t1, t3, 8f
  j 4f
3:
  addi t2, t2, -8
  bnez t2, 4f
  bnez t3, 8f
4:

  # Count the trap and return after the instruction
  addi s2, s2, 1
  csrw mepc, t0
  ld t1, 0(sp)
  ld t2, 8(sp)
  ld t3, 16(sp)
  addi sp, sp, 32
  csrr t0, mscratch
  mret
8:
  li a0, RKS_TRAP_FAIL
  j rks_exit

#endif
