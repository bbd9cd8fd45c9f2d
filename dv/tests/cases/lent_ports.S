# AMOs beside streams of stores and FP uops with integer sources

#define AMO_ROUNDS 100
#define STORE_ROUNDS 500
#define CONVERT_ROUNDS 600

  .text
  .globl main
main:
  la s0, words
  addi s2, s0, 8
  addi s1, a0, 1
  li t0, 1
  beqz a0, amos
  beq a0, t0, stores
  j converts

  # Hart 0: four AMOs a round, each with a base and an operand register, so that the load
  # port needs two integer read ports whenever one waits at the ROB head
  .align 3
amos:
  li t0, AMO_ROUNDS
1:
  amoadd.d t2, s1, (s0)
  amoadd.d t3, s1, (s0)
  amoswap.d t4, s1, (s2)
  amoadd.d t5, s1, (s0)
  addi t0, t0, -1
  bnez t0, 1b

  # Check the sum of the adds
  ld t1, 0(s0)
  li t2, 3 * AMO_ROUNDS
  mul t2, t2, s1
  sub a0, t1, t2
  ret

  # Hart 1: integer stores, eight a round, every part reading one integer register
  .align 3
stores:
  li t0, STORE_ROUNDS
  addi t1, s1, 16
  addi t2, s1, 32
1:
  sd s1, 0(s0)
  sd t1, 8(s0)
  sd t2, 16(s0)
  sd s1, 24(s0)
  sd t1, 32(s0)
  sd t2, 40(s0)
  sd s1, 48(s0)
  sd t1, 56(s0)
  addi t0, t0, -1
  bnez t0, 1b

  # Check two of the words
  ld t3, 16(s0)
  ld t4, 56(s0)
  sub a0, t3, t2
  sub t4, t4, t1
  or a0, a0, t4
  ret

  # Harts 2 and 3: moves and conversions from integer registers, all on FP port 1
  .align 3
converts:
  li t0, CONVERT_ROUNDS
  addi t1, s1, 100
1:
  fcvt.d.l f1, s1
  fmv.d.x f2, t1
  fcvt.s.w f3, s1
  fmv.w.x f4, t1
  fcvt.d.lu f5, t1
  fmv.d.x f6, s1
  fcvt.s.l f7, t1
  fcvt.d.w f8, s1
  addi t0, t0, -1
  bnez t0, 1b

  # Convert two of the results back
  fcvt.l.d t2, f1
  fmv.x.d t3, f2
  sub a0, t2, s1
  sub t3, t3, t1
  or a0, a0, t3
  ret

  .bss
  .align 3
words:
  .zero 64
