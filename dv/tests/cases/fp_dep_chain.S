# Dependent FP chain on both FP ports

#define ROUNDS 72

  .text
  .globl main
main:
  # Operands that differ by thread
  addi t1, a0, 3
  fcvt.d.l f1, t1
  li t1, 0x3fb0000000000000
  fmv.d.x f2, t1
  li t1, 0x3ff0000000000000
  fmv.d.x f3, t1
  fmv.d.x f4, zero
  li t0, ROUNDS

  # One chain through f1, each uop reading the previous one's result: eight adds on port 0,
  # eight sign negations on port 1, multiplies by one and negations in turn, eight fused
  # multiply-adds of one and zero on port 0 and eight divides by one on port 1. Only one FP
  # uop is ready at a time, so none waits for a port.
  .align 3
1:
  fadd.d f1, f1, f2
  fadd.d f1, f1, f2
  fadd.d f1, f1, f2
  fadd.d f1, f1, f2
  fadd.d f1, f1, f2
  fadd.d f1, f1, f2
  fadd.d f1, f1, f2
  fadd.d f1, f1, f2
  fsgnjn.d f1, f1, f1
  fsgnjn.d f1, f1, f1
  fsgnjn.d f1, f1, f1
  fsgnjn.d f1, f1, f1
  fsgnjn.d f1, f1, f1
  fsgnjn.d f1, f1, f1
  fsgnjn.d f1, f1, f1
  fsgnjn.d f1, f1, f1
  fmul.d f1, f1, f3
  fsgnjn.d f1, f1, f1
  fmul.d f1, f1, f3
  fsgnjn.d f1, f1, f1
  fmul.d f1, f1, f3
  fsgnjn.d f1, f1, f1
  fmul.d f1, f1, f3
  fsgnjn.d f1, f1, f1
  fmadd.d f1, f1, f3, f4
  fmadd.d f1, f1, f3, f4
  fmadd.d f1, f1, f3, f4
  fmadd.d f1, f1, f3, f4
  fmadd.d f1, f1, f3, f4
  fmadd.d f1, f1, f3, f4
  fmadd.d f1, f1, f3, f4
  fmadd.d f1, f1, f3, f4
  fdiv.d f1, f1, f3
  fdiv.d f1, f1, f3
  fdiv.d f1, f1, f3
  fdiv.d f1, f1, f3
  fdiv.d f1, f1, f3
  fdiv.d f1, f1, f3
  fdiv.d f1, f1, f3
  fdiv.d f1, f1, f3
  addi t0, t0, -1
  bnez t0, 1b

  # Each round adds 8 / 16 and leaves the sign as it was. The check doubles the end, so that
  # no value of the chain is produced outside it.
  la t1, results
  fsd f1, 0(t1)
  fadd.d f5, f1, f1
  addi t2, a0, 3 + ROUNDS / 2
  slli t2, t2, 1
  fcvt.d.l f6, t2
  feq.d a0, f5, f6
  xori a0, a0, 1
  ret

  .data
  .align 3
results:
  .dword 0
