# Missing loads beside integer stores, divides, ALU streams and, with FP, conversions from
# integer registers

#define LOAD_ROUNDS 400
#define STORE_ROUNDS 400
#define CONVERT_ROUNDS 150
#define ALU_ROUNDS 3000

# Two-source ALU uops with both sources in the register file. With FP they run on hart 3
# alone, and without FP the store hart carries them between its stores.
#define ALU_PAIR \
  add t1, s2, s3; \
  sub t2, s3, s2
#ifdef WITH_FP
#define ALU_FILL
#else
#define ALU_FILL ALU_PAIR; ALU_PAIR; ALU_PAIR; ALU_PAIR
#endif

  .text
  .globl main
main:
  la s0, words
  la s1, cold
  addi s2, a0, 3
  addi s3, a0, 5
  li t0, 1
  beqz a0, loads
  beq a0, t0, stores
#ifdef WITH_FP
  li t0, 2
  beq a0, t0, converts
#endif
  j alus

  # Hart 0: four loads of the cold region a round, every one a miss whose base is ready at
  # dispatch
  .align 3
loads:
  li t0, LOAD_ROUNDS
1:
  ld a1, 0(s1)
  ld a2, 64(s1)
  ld a3, 128(s1)
  ld a4, 192(s1)
  addi t0, t0, -1
  bnez t0, 1b

  # The cold region reads as zero
  or a0, a1, a2
  or a0, a0, a3
  or a0, a0, a4
  ret

  # Hart 1: four integer stores a round, each part reading one integer register. Without
  # FP a divide a round keeps the next one waiting for the divider, so that ALU2 has a
  # ready uop.
  .align 3
stores:
  li t0, STORE_ROUNDS
1:
#ifndef WITH_FP
  div t3, s3, s2
#endif
  sd s2, 0(s0)
  ALU_FILL
  sd s3, 8(s0)
  ALU_FILL
  sd s2, 16(s0)
  ALU_FILL
  sd s3, 24(s0)
  ALU_FILL
  addi t0, t0, -1
  bnez t0, 1b

  # Check two of the words
  ld t1, 16(s0)
  ld t2, 24(s0)
  sub a0, t1, s2
  sub t2, t2, s3
  or a0, a0, t2
  ret

#ifdef WITH_FP
  # Hart 2: moves and conversions from integer registers, all on FP port 1, and a divide
  # a round, so that a divide waits for the divider while the one before runs
  .align 3
converts:
  li t0, CONVERT_ROUNDS
1:
  div t3, s3, s2
  fcvt.d.l f1, s2
  fmv.d.x f2, s3
  fcvt.s.w f3, s2
  fmv.w.x f4, s3
  fcvt.d.lu f5, s3
  fmv.d.x f6, s2
  fcvt.s.l f7, s3
  fcvt.d.w f8, s2
  fcvt.d.l f1, s2
  fmv.d.x f2, s3
  fcvt.s.w f3, s2
  fmv.w.x f4, s3
  addi t0, t0, -1
  bnez t0, 1b

  # Convert two of the results back
  fcvt.l.d t1, f1
  fmv.x.d t2, f2
  sub a0, t1, s2
  sub t2, t2, s3
  or a0, a0, t2
  ret
#endif

  # Other harts: independent two-source ALU uops
  .align 3
alus:
  li t0, ALU_ROUNDS
1:
  ALU_PAIR
  ALU_PAIR
  ALU_PAIR
  ALU_PAIR
  ALU_PAIR
  ALU_PAIR
  ALU_PAIR
  addi t0, t0, -1
  bnez t0, 1b
  li a0, 0
  ret

  .bss
  .align 3
words:
  .zero 32

  .section .cold, "aw", @nobits
  .align 6
cold:
  .zero 256
