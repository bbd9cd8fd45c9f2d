# FP destinations held behind missing loads

#define LINES 128
#define STRIDE 37
#define STEPS 160

  .text
  .globl main
main:
  la s2, chain

  # Link the cold lines in a scattered order, line i to line (i + 37) mod 128
  li t1, 0
1:
  addi t2, t1, STRIDE
  andi t2, t2, LINES - 1
  slli t3, t1, 6
  add t3, t3, s2
  slli t4, t2, 6
  add t4, t4, s2
  sd t4, 0(t3)
  addi t1, t1, 1
  li t5, LINES
  bne t1, t5, 1b

  # Operands that differ by thread
  addi t1, a0, 3
  fcvt.d.l f1, t1
  li t1, 7
  fcvt.d.l f2, t1
  li t1, -5
  fcvt.d.l f3, t1
  li t1, 0x3fb0000000000000
  fmv.d.x f4, t1
  li t1, 0x3f40000000000000
  fmv.d.x f5, t1
  fmv.d.x f20, zero
  fmv.d.x f21, zero

  # Each step: a missing load, then groups of four FP destinations that do not wait on it,
  # so they execute at once and keep their registers until the load commits
  mv t0, s2
  li s4, STEPS
2:
  ld t0, 0(t0)
  fadd.d f10, f1, f2
  fadd.d f11, f1, f3
  fmul.d f12, f2, f3
  fsub.d f13, f4, f1
  fadd.s f14, f4, f5
  fmadd.d f15, f1, f2, f3
  fcvt.d.l f16, s4
  fmin.d f17, f1, f4
  fadd.d f1, f1, f5
  fadd.d f20, f20, f10
  fadd.d f21, f21, f15
  addi s4, s4, -1
  bnez s4, 2b

  # Store the last values, then check that the chase went around as often as it should
  la t1, results
  fsd f10, 0(t1)
  fsd f11, 8(t1)
  fsd f12, 16(t1)
  fsd f13, 24(t1)
  fsd f14, 32(t1)
  fsd f15, 40(t1)
  fsd f16, 48(t1)
  fsd f17, 56(t1)
  fsd f20, 64(t1)
  fsd f21, 72(t1)
  sub t2, t0, s2
  srli t2, t2, 6
  li t3, (STEPS * STRIDE) % LINES
  li a0, 1
  bne t2, t3, 3f
  li a0, 0
3:
  ret

  .bss
  .align 3
results:
  .zero 80

  .section .cold, "aw", @nobits
  .align 6
chain:
  .zero 64 * LINES
