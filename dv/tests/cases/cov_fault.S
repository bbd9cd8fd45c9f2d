# Instruction and store access faults and external interrupts

  .equ NO_MEMORY, 0x40000000
  .equ ROUNDS, 4
  .equ SPIN, 2000
  .equ MIE_MEIE, 0x800

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s2, 0
  li s3, 0
  li s4, NO_MEMORY
  li s5, ROUNDS

  # Fetch and store where no memory is, and count the faults in s2
  .option push
  .option norvc
1:
  jalr ra, 0(s4)
  sd s5, 0(s4)
  sw s5, 8(s4)
  addi s5, s5, -1
  bnez s5, 1b
  .option pop

  # Open the external interrupt for a while. The testbench may raise its line, and the
  # handler masks it again, so the count in s3 is not checked.
  li t0, MIE_MEIE
  csrs mie, t0
  csrsi mstatus, 8
  li s6, SPIN
2:
  addi s6, s6, -1
  bnez s6, 2b
  csrci mstatus, 8
  li t0, MIE_MEIE
  csrc mie, t0

  # Check the count of faults
  li t0, 3 * ROUNDS
  sub a0, s2, t0
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .globl trap_entry
  .align 2
trap_entry:
  csrw mscratch, t0
  csrr t0, mcause
  bltz t0, 5f
  addi s2, s2, 1
  addi t0, t0, -1
  beqz t0, 4f

  # Step over the faulting store
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  csrr t0, mscratch
  mret

  # Return from the fetch fault to the caller
4:
  csrw mepc, ra
  csrr t0, mscratch
  mret

  # Mask the external line, because the program cannot clear it
5:
  li t0, MIE_MEIE
  csrc mie, t0
  addi s3, s3, 1
  csrr t0, mscratch
  mret
