# Rakvere-SMT test start-up

  .section .text.init, "ax"
  .globl _start
_start:
  # Clear every register, because the register file is not reset
  li x1, 0
  li x2, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0

#ifdef __riscv_flen
  # Turn FP on as dirty, so no FP write changes mstatus, and clear the FP registers
  li t0, 0x6000
  csrs mstatus, t0
  fmv.d.x f0, zero
  fmv.d.x f1, zero
  fmv.d.x f2, zero
  fmv.d.x f3, zero
  fmv.d.x f4, zero
  fmv.d.x f5, zero
  fmv.d.x f6, zero
  fmv.d.x f7, zero
  fmv.d.x f8, zero
  fmv.d.x f9, zero
  fmv.d.x f10, zero
  fmv.d.x f11, zero
  fmv.d.x f12, zero
  fmv.d.x f13, zero
  fmv.d.x f14, zero
  fmv.d.x f15, zero
  fmv.d.x f16, zero
  fmv.d.x f17, zero
  fmv.d.x f18, zero
  fmv.d.x f19, zero
  fmv.d.x f20, zero
  fmv.d.x f21, zero
  fmv.d.x f22, zero
  fmv.d.x f23, zero
  fmv.d.x f24, zero
  fmv.d.x f25, zero
  fmv.d.x f26, zero
  fmv.d.x f27, zero
  fmv.d.x f28, zero
  fmv.d.x f29, zero
  fmv.d.x f30, zero
  fmv.d.x f31, zero
#endif

  # Set up the trap vector and stack
  la t0, trap_entry
  csrw mtvec, t0
  la sp, __stack_top

  # Clear bss
  la t0, __bss_start
  la t1, __bss_end
1:
  bgeu t0, t1, 2f
  sd zero, 0(t0)
  addi t0, t0, 8
  j 1b
2:

  # Run the test with the hart id as argument
  csrr a0, mhartid
  call main

  # Report the result: 1 passes, (code << 1) | 1 fails
  slli a0, a0, 1
  ori a0, a0, 1
  .globl rks_exit
rks_exit:
  la t0, tohost
  sd a0, 0(t0)
  .globl rks_halt
rks_halt:
  j rks_halt

  # Fail on any trap the test did not expect
  .weak trap_entry
  .align 2
trap_entry:
  csrr a0, mcause
  addi a0, a0, 0x100
  slli a0, a0, 1
  ori a0, a0, 1
  j rks_exit

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
