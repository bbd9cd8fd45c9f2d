# FP special operands, rounding modes and flags

#define NV 0x10
#define DZ 0x08
#define OF 0x04
#define UF 0x02
#define NX 0x01

#define S_QNAN   0x7fc00000
#define S_SNAN   0x7f800001
#define S_PINF   0x7f800000
#define S_NINF   0xff800000
#define S_NZERO  0x80000000
#define S_MINSUB 0x00000001
#define S_MAXSUB 0x007fffff
#define S_ONE    0x3f800000
#define S_MONE   0xbf800000
#define S_BOX    0xffffffff00000000

#define D_QNAN   0x7ff8000000000000
#define D_SNAN   0x7ff0000000000001
#define D_PINF   0x7ff0000000000000
#define D_NINF   0xfff0000000000000
#define D_NZERO  0x8000000000000000
#define D_MINSUB 0x0000000000000001
#define D_MAXSUB 0x000fffffffffffff
#define D_ONE    0x3ff0000000000000
#define D_MONE   0xbff0000000000000
#define D_MAX    0x7fefffffffffffff

# Load a double or a NaN-boxed single by its bits
.macro LD_D freg, bits
  li t0, \bits
  fmv.d.x \freg, t0
.endm

.macro LD_S freg, bits
  li t0, \bits
  fmv.w.x \freg, t0
.endm

# Check an integer result and the flags accrued since the last check
.macro CHECK xreg, value, flags
  mv a1, \xreg
  li a2, \value
  li a3, \flags
  call check
.endm

# The same for the bits of an FP register, NaN boxing included
.macro CHECKF freg, value, flags
  fmv.x.d a1, \freg
  li a2, \value
  li a3, \flags
  call check
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  la s0, results
  li s1, 0
  li s2, 0
  li s4, 0
  fscsr zero

  # Float to integer at the saturation edges
  LD_S f1, S_QNAN
  fcvt.w.s a0, f1, rtz
  CHECK a0, 0x7fffffff, NV
  fcvt.wu.s a0, f1, rtz
  CHECK a0, 0xffffffffffffffff, NV
  fcvt.l.s a0, f1, rtz
  CHECK a0, 0x7fffffffffffffff, NV
  fcvt.lu.s a0, f1, rtz
  CHECK a0, 0xffffffffffffffff, NV
  LD_S f1, S_NINF
  fcvt.w.s a0, f1, rtz
  CHECK a0, 0xffffffff80000000, NV
  fcvt.wu.s a0, f1, rtz
  CHECK a0, 0, NV
  fcvt.l.s a0, f1, rtz
  CHECK a0, 0x8000000000000000, NV
  LD_S f1, 0x4f000000
  fcvt.w.s a0, f1, rtz
  CHECK a0, 0x7fffffff, NV
  fcvt.wu.s a0, f1, rtz
  CHECK a0, 0xffffffff80000000, 0
  LD_S f1, 0xcf000000
  fcvt.w.s a0, f1, rtz
  CHECK a0, 0xffffffff80000000, 0
  LD_S f1, 0xbf000000
  fcvt.wu.s a0, f1, rtz
  CHECK a0, 0, NX
  fcvt.wu.s a0, f1, rdn
  CHECK a0, 0, NV
  fcvt.lu.s a0, f1, rup
  CHECK a0, 0, NX
  LD_S f1, S_MINSUB
  fcvt.w.s a0, f1, rup
  CHECK a0, 1, NX
  fcvt.w.s a0, f1, rtz
  CHECK a0, 0, NX
  LD_S f1, 0x5f000000
  fcvt.l.s a0, f1, rne
  CHECK a0, 0x7fffffffffffffff, NV
  fcvt.lu.s a0, f1, rne
  CHECK a0, 0x8000000000000000, 0
  LD_D f2, D_SNAN
  fcvt.w.d a0, f2, rne
  CHECK a0, 0x7fffffff, NV
  fcvt.lu.d a0, f2, rne
  CHECK a0, 0xffffffffffffffff, NV
  LD_D f2, D_PINF
  fcvt.l.d a0, f2, rne
  CHECK a0, 0x7fffffffffffffff, NV
  fcvt.wu.d a0, f2, rne
  CHECK a0, 0xffffffffffffffff, NV
  LD_D f2, 0x41dfffffffe00000
  fcvt.w.d a0, f2, rtz
  CHECK a0, 0x7fffffff, NX
  fcvt.w.d a0, f2, rne
  CHECK a0, 0x7fffffff, NV
  LD_D f2, 0xc1e0000000200000
  fcvt.w.d a0, f2, rtz
  CHECK a0, 0xffffffff80000000, NV
  LD_D f2, 0xc1e0000000100000
  fcvt.w.d a0, f2, rtz
  CHECK a0, 0xffffffff80000000, NX
  LD_D f2, 0x41efffffffe00000
  fcvt.wu.d a0, f2, rtz
  CHECK a0, 0xffffffffffffffff, 0
  LD_D f2, 0x41f0000000000000
  fcvt.wu.d a0, f2, rtz
  CHECK a0, 0xffffffffffffffff, NV
  LD_D f2, 0x43e0000000000000
  fcvt.l.d a0, f2, rtz
  CHECK a0, 0x7fffffffffffffff, NV
  fcvt.lu.d a0, f2, rtz
  CHECK a0, 0x8000000000000000, 0
  LD_D f2, 0xc3e0000000000000
  fcvt.l.d a0, f2, rtz
  CHECK a0, 0x8000000000000000, 0
  fcvt.lu.d a0, f2, rtz
  CHECK a0, 0, NV
  LD_D f2, 0x43f0000000000000
  fcvt.lu.d a0, f2, rtz
  CHECK a0, 0xffffffffffffffff, NV
  LD_D f2, D_NZERO
  fcvt.lu.d a0, f2, rtz
  CHECK a0, 0, 0

  # Integer to float, inexact and exact
  li a0, 0x7fffffffffffffff
  fcvt.s.l f3, a0, rne
  CHECKF f3, 0xffffffff5f000000, NX
  fcvt.d.l f3, a0, rtz
  CHECKF f3, 0x43dfffffffffffff, NX
  li a0, -1
  fcvt.s.lu f3, a0, rne
  CHECKF f3, 0xffffffff5f800000, NX
  fcvt.d.lu f3, a0, rne
  CHECKF f3, 0x43f0000000000000, NX
  fcvt.d.l f3, a0, rne
  CHECKF f3, D_MONE, 0
  fcvt.s.wu f3, a0, rne
  CHECKF f3, 0xffffffff4f800000, NX
  fcvt.s.wu f3, a0, rtz
  CHECKF f3, 0xffffffff4f7fffff, NX
  li a0, 0x1234567880000000
  fcvt.s.w f3, a0, rne
  CHECKF f3, 0xffffffffcf000000, 0
  fcvt.d.wu f3, a0
  CHECKF f3, 0x41e0000000000000, 0
  li a0, 0x1000001
  fcvt.s.w f3, a0, rne
  CHECKF f3, 0xffffffff4b800000, NX
  fcvt.s.w f3, a0, rup
  CHECKF f3, 0xffffffff4b800001, NX
  fcvt.d.w f3, a0
  CHECKF f3, 0x4170000010000000, 0

  # Between the two formats
  LD_D f2, D_MAX
  fcvt.s.d f3, f2, rne
  CHECKF f3, 0xffffffff7f800000, OF | NX
  fcvt.s.d f3, f2, rtz
  CHECKF f3, 0xffffffff7f7fffff, OF | NX
  LD_D f2, 0x0001000000000000
  fcvt.s.d f3, f2, rne
  CHECKF f3, 0xffffffff00000000, UF | NX
  fcvt.s.d f3, f2, rup
  CHECKF f3, 0xffffffff00000001, UF | NX
  LD_D f2, D_SNAN
  fcvt.s.d f3, f2, rne
  CHECKF f3, 0xffffffff7fc00000, NV
  LD_S f1, S_MINSUB
  fcvt.d.s f3, f1
  CHECKF f3, 0x36a0000000000000, 0
  LD_S f1, S_SNAN
  fcvt.d.s f3, f1
  CHECKF f3, D_QNAN, NV
  LD_S f1, S_NZERO
  fcvt.d.s f3, f1
  CHECKF f3, D_NZERO, 0

  # Compares over NaN, infinity, signed zero and subnormal operands
  LD_S f1, S_QNAN
  LD_S f4, S_ONE
  feq.s a0, f1, f4
  CHECK a0, 0, 0
  flt.s a0, f1, f4
  CHECK a0, 0, NV
  fle.s a0, f4, f1
  CHECK a0, 0, NV
  LD_S f1, S_SNAN
  feq.s a0, f4, f1
  CHECK a0, 0, NV
  LD_D f2, D_QNAN
  LD_D f5, D_ONE
  feq.d a0, f2, f2
  CHECK a0, 0, 0
  fle.d a0, f2, f5
  CHECK a0, 0, NV
  LD_D f2, D_NZERO
  fmv.d.x f5, zero
  feq.d a0, f2, f5
  CHECK a0, 1, 0
  flt.d a0, f2, f5
  CHECK a0, 0, 0
  fle.d a0, f5, f2
  CHECK a0, 1, 0
  LD_D f2, D_PINF
  feq.d a0, f2, f2
  CHECK a0, 1, 0
  flt.d a0, f2, f2
  CHECK a0, 0, 0
  LD_D f5, D_MAXSUB
  flt.d a0, f5, f2
  CHECK a0, 1, 0
  LD_D f2, D_MINSUB
  flt.d a0, f2, f5
  CHECK a0, 1, 0
  LD_S f1, S_NINF
  LD_S f4, 0x80000001
  flt.s a0, f1, f4
  CHECK a0, 1, 0
  fle.s a0, f4, f1
  CHECK a0, 0, 0

  # Minimum and maximum
  LD_S f1, S_QNAN
  LD_S f4, S_ONE
  fmin.s f3, f1, f4
  CHECKF f3, 0xffffffff3f800000, 0
  LD_S f1, S_SNAN
  fmax.s f3, f4, f1
  CHECKF f3, 0xffffffff3f800000, NV
  LD_S f1, 0x7fc12345
  fmax.s f3, f1, f1
  CHECKF f3, 0xffffffff7fc00000, 0
  LD_S f1, S_NZERO
  fmv.w.x f4, zero
  fmin.s f3, f4, f1
  CHECKF f3, 0xffffffff80000000, 0
  fmax.s f3, f1, f4
  CHECKF f3, 0xffffffff00000000, 0
  LD_D f2, D_SNAN
  LD_D f5, D_QNAN
  fmax.d f3, f2, f5
  CHECKF f3, D_QNAN, NV
  LD_D f2, D_NINF
  fmin.d f3, f5, f2
  CHECKF f3, D_NINF, 0
  LD_D f2, D_NZERO
  fmv.d.x f5, zero
  fmin.d f3, f5, f2
  CHECKF f3, D_NZERO, 0
  fmax.d f3, f2, f5
  CHECKF f3, 0, 0
  LD_D f2, D_MINSUB
  fmax.d f3, f2, f5
  CHECKF f3, D_MINSUB, 0

  # Classify
  LD_S f1, S_NINF
  fclass.s a0, f1
  CHECK a0, 0x001, 0
  LD_S f1, S_MONE
  fclass.s a0, f1
  CHECK a0, 0x002, 0
  LD_S f1, 0x807fffff
  fclass.s a0, f1
  CHECK a0, 0x004, 0
  LD_S f1, S_NZERO
  fclass.s a0, f1
  CHECK a0, 0x008, 0
  fmv.w.x f1, zero
  fclass.s a0, f1
  CHECK a0, 0x010, 0
  LD_S f1, S_MAXSUB
  fclass.s a0, f1
  CHECK a0, 0x020, 0
  LD_S f1, S_ONE
  fclass.s a0, f1
  CHECK a0, 0x040, 0
  LD_S f1, S_PINF
  fclass.s a0, f1
  CHECK a0, 0x080, 0
  LD_S f1, S_SNAN
  fclass.s a0, f1
  CHECK a0, 0x100, 0
  LD_S f1, S_QNAN
  fclass.s a0, f1
  CHECK a0, 0x200, 0
  LD_D f2, D_NINF
  fclass.d a0, f2
  CHECK a0, 0x001, 0
  LD_D f2, D_MONE
  fclass.d a0, f2
  CHECK a0, 0x002, 0
  LD_D f2, 0x800fffffffffffff
  fclass.d a0, f2
  CHECK a0, 0x004, 0
  LD_D f2, D_NZERO
  fclass.d a0, f2
  CHECK a0, 0x008, 0
  fmv.d.x f2, zero
  fclass.d a0, f2
  CHECK a0, 0x010, 0
  LD_D f2, D_MINSUB
  fclass.d a0, f2
  CHECK a0, 0x020, 0
  LD_D f2, D_MAX
  fclass.d a0, f2
  CHECK a0, 0x040, 0
  LD_D f2, D_PINF
  fclass.d a0, f2
  CHECK a0, 0x080, 0
  LD_D f2, D_SNAN
  fclass.d a0, f2
  CHECK a0, 0x100, 0
  LD_D f2, D_QNAN
  fclass.d a0, f2
  CHECK a0, 0x200, 0

  # Sign injection, which never changes a NaN payload or raises a flag
  LD_D f2, 0x7ff8000000000123
  fsgnjn.d f3, f2, f2
  CHECKF f3, 0xfff8000000000123, 0
  LD_D f2, 0xfff0000000000001
  fabs.d f3, f2
  CHECKF f3, D_SNAN, 0
  LD_D f2, D_MONE
  LD_D f5, 0xc000000000000000
  fsgnjx.d f3, f2, f5
  CHECKF f3, D_ONE, 0
  fmv.d.x f5, zero
  fsgnj.d f3, f2, f5
  CHECKF f3, D_ONE, 0
  LD_S f1, S_SNAN
  fneg.s f3, f1
  CHECKF f3, 0xffffffffff800001, 0
  LD_S f4, S_MONE
  fsgnjx.s f3, f4, f4
  CHECKF f3, 0xffffffff3f800000, 0

  # Singles that are not NaN-boxed read as the canonical NaN
  li t0, 0x000000003f800000
  fmv.d.x f6, t0
  fadd.s f3, f6, f6
  CHECKF f3, 0xffffffff7fc00000, 0
  fclass.s a0, f6
  CHECK a0, 0x200, 0
  feq.s a0, f6, f6
  CHECK a0, 0, 0
  LD_S f4, S_ONE
  fmax.s f3, f6, f4
  CHECKF f3, 0xffffffff3f800000, 0
  LD_S f4, S_MONE
  fsgnj.s f3, f6, f4
  CHECKF f3, 0xffffffffffc00000, 0
  fcvt.d.s f3, f6
  CHECKF f3, D_QNAN, 0
  li t0, 0xfffffffe3f800000
  fmv.d.x f6, t0
  fmul.s f3, f6, f4
  CHECKF f3, 0xffffffff7fc00000, 0
  li t0, 0xffffffff3f800000
  fmv.d.x f6, t0
  fadd.s f3, f6, f6
  CHECKF f3, 0xffffffff40000000, 0

  # Moves take the low word as it is, boxed or not
  li t0, 0x1234567887654321
  fmv.d.x f6, t0
  fmv.x.w a0, f6
  CHECK a0, 0xffffffff87654321, 0
  fmv.w.x f7, t0
  CHECKF f7, 0xffffffff87654321, 0
  la t1, scratch
  fsw f6, 0(t1)
  lwu a0, 0(t1)
  CHECK a0, 0x87654321, 0
  flw f7, 0(t1)
  CHECKF f7, 0xffffffff87654321, 0
  fsd f6, 8(t1)
  ld a0, 8(t1)
  CHECK a0, 0x1234567887654321, 0
  fld f7, 8(t1)
  CHECKF f7, 0x1234567887654321, 0

  # Arithmetic on special operands
  LD_D f2, D_PINF
  LD_D f5, D_NINF
  fadd.d f3, f2, f5
  CHECKF f3, D_QNAN, NV
  fmv.d.x f5, zero
  fmul.d f3, f2, f5
  CHECKF f3, D_QNAN, NV
  LD_D f8, D_QNAN
  fmadd.d f3, f2, f5, f8
  CHECKF f3, D_QNAN, NV
  LD_D f8, D_ONE
  fdiv.d f3, f8, f5
  CHECKF f3, D_PINF, DZ
  fdiv.d f3, f5, f5
  CHECKF f3, D_QNAN, NV
  fsqrt.d f3, f2
  CHECKF f3, D_PINF, 0
  LD_D f8, D_MONE
  fsqrt.d f3, f8
  CHECKF f3, D_QNAN, NV
  LD_D f8, D_NZERO
  fsqrt.d f3, f8
  CHECKF f3, D_NZERO, 0
  LD_S f1, S_MONE
  fsqrt.s f3, f1
  CHECKF f3, 0xffffffff7fc00000, NV
  fmv.w.x f4, zero
  fdiv.s f3, f1, f4
  CHECKF f3, 0xffffffffff800000, DZ
  LD_D f2, 0x0010000000000000
  LD_D f5, 0x3fe0000000000000
  fmul.d f3, f2, f5
  CHECKF f3, 0x0008000000000000, 0
  LD_D f2, 0x0000000000000003
  fmul.d f3, f2, f5, rne
  CHECKF f3, 0x0000000000000002, UF | NX
  fmul.d f3, f2, f5, rtz
  CHECKF f3, 0x0000000000000001, UF | NX
  LD_D f2, D_MAX
  LD_D f5, 0x4000000000000000
  fmul.d f3, f2, f5, rne
  CHECKF f3, D_PINF, OF | NX
  fmul.d f3, f2, f5, rtz
  CHECKF f3, D_MAX, OF | NX
  fnmadd.d f3, f2, f5, f2, rup
  CHECKF f3, 0xffefffffffffffff, OF | NX
  fnmadd.d f3, f2, f5, f2, rdn
  CHECKF f3, D_NINF, OF | NX
  LD_S f1, 0x00800000
  LD_S f4, 0x3f000000
  fmul.s f3, f1, f4
  CHECKF f3, 0xffffffff00400000, 0
  LD_S f1, 0x00000003
  fmul.s f3, f1, f4, rmm
  CHECKF f3, 0xffffffff00000002, UF | NX

  # Every rounding mode in the static field
  LD_S f1, S_ONE
  LD_S f4, 0x33800000
  fadd.s f3, f1, f4, rne
  CHECKF f3, 0xffffffff3f800000, NX
  fadd.s f3, f1, f4, rtz
  CHECKF f3, 0xffffffff3f800000, NX
  fadd.s f3, f1, f4, rdn
  CHECKF f3, 0xffffffff3f800000, NX
  fadd.s f3, f1, f4, rup
  CHECKF f3, 0xffffffff3f800001, NX
  fadd.s f3, f1, f4, rmm
  CHECKF f3, 0xffffffff3f800001, NX
  fneg.s f1, f1
  fneg.s f4, f4
  fadd.s f3, f1, f4, rne
  CHECKF f3, 0xffffffffbf800000, NX
  fadd.s f3, f1, f4, rtz
  CHECKF f3, 0xffffffffbf800000, NX
  fadd.s f3, f1, f4, rdn
  CHECKF f3, 0xffffffffbf800001, NX
  fadd.s f3, f1, f4, rup
  CHECKF f3, 0xffffffffbf800000, NX
  fadd.s f3, f1, f4, rmm
  CHECKF f3, 0xffffffffbf800001, NX
  LD_D f2, 0x4004000000000000
  fcvt.w.d a0, f2, rne
  CHECK a0, 2, NX
  fcvt.w.d a0, f2, rtz
  CHECK a0, 2, NX
  fcvt.w.d a0, f2, rdn
  CHECK a0, 2, NX
  fcvt.w.d a0, f2, rup
  CHECK a0, 3, NX
  fcvt.w.d a0, f2, rmm
  CHECK a0, 3, NX
  fneg.d f2, f2
  fcvt.l.d a0, f2, rne
  CHECK a0, -2, NX
  fcvt.l.d a0, f2, rtz
  CHECK a0, -2, NX
  fcvt.l.d a0, f2, rdn
  CHECK a0, -3, NX
  fcvt.l.d a0, f2, rup
  CHECK a0, -2, NX
  fcvt.l.d a0, f2, rmm
  CHECK a0, -3, NX
  LD_D f2, 0x4000000000000000
  fsqrt.d f3, f2, rne
  CHECKF f3, 0x3ff6a09e667f3bcd, NX
  fsqrt.d f3, f2, rtz
  CHECKF f3, 0x3ff6a09e667f3bcc, NX
  fsqrt.d f3, f2, rdn
  CHECKF f3, 0x3ff6a09e667f3bcc, NX
  fsqrt.d f3, f2, rup
  CHECKF f3, 0x3ff6a09e667f3bcd, NX
  fsqrt.d f3, f2, rmm
  CHECKF f3, 0x3ff6a09e667f3bcd, NX
  LD_S f1, S_ONE
  LD_S f4, 0x40400000
  fdiv.s f3, f1, f4, rne
  CHECKF f3, 0xffffffff3eaaaaab, NX
  fdiv.s f3, f1, f4, rtz
  CHECKF f3, 0xffffffff3eaaaaaa, NX
  fdiv.s f3, f1, f4, rdn
  CHECKF f3, 0xffffffff3eaaaaaa, NX
  fdiv.s f3, f1, f4, rup
  CHECKF f3, 0xffffffff3eaaaaab, NX
  fdiv.s f3, f1, f4, rmm
  CHECKF f3, 0xffffffff3eaaaaab, NX

  # Every rounding mode through frm, read back with the whole fcsr
  la s3, frm_expect
  li s5, 0
  LD_S f1, S_ONE
  LD_S f4, 0x33800000
  LD_D f2, 0xc004000000000000
  LD_D f5, 0x4000000000000000
1:
  fsrm t0, s5
  frrm a1
  mv a2, s5
  li a3, 0
  call check
  fadd.s f3, f1, f4
  frcsr a1
  slli a2, s5, 5
  ori a2, a2, NX
  li a3, NX
  call check
  fmv.x.d a1, f3
  ld a2, 0(s3)
  li a3, 0
  call check
  fcvt.l.d a1, f2
  ld a2, 8(s3)
  li a3, NX
  call check
  fsqrt.d f3, f5
  fmv.x.d a1, f3
  ld a2, 16(s3)
  li a3, NX
  call check
  fadd.s f3, f1, f4, rne
  CHECKF f3, 0xffffffff3f800000, NX
  addi s3, s3, 24
  addi s5, s5, 1
  li t0, 5
  blt s5, t0, 1b

  # fcsr holds frm and fflags only
  li t0, 0xfff
  fscsr t1, t0
  CHECK t1, 0x80, 0x1f
  fsflags zero
  frcsr a0
  CHECK a0, 0xe0, 0
  fsrmi 0
  fsflagsi 0x5
  frcsr a0
  CHECK a0, 0x05, 0x05
  frrm a0
  CHECK a0, 0, 0
  fscsr zero

  # Store the fold of every result, then report the errors
  la t0, fold
  sd s1, 0(t0)
  mv a0, s2
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

# Store a result and its flags, fold them, count a mismatch; clears fflags
check:
  fsflags t2, zero
  sd a1, 0(s0)
  sd t2, 8(s0)
  addi s0, s0, 16
  addi s4, s4, 1
  slli t3, s1, 7
  srli t4, s1, 57
  or s1, t3, t4
  xor s1, s1, a1
  add s1, s1, t2
  bne a1, a2, 1f
  bne t2, a3, 1f
  ret
1:
  addi s2, s2, 1
  la t3, failed
  sd s4, 0(t3)
  ret

  .section .rodata
  .align 3
# fadd.s 1 + 2^-24, fcvt.l.d -2.5 and fsqrt.d 2 for frm 0 to 4
frm_expect:
  .dword 0xffffffff3f800000, -2, 0x3ff6a09e667f3bcd
  .dword 0xffffffff3f800000, -2, 0x3ff6a09e667f3bcc
  .dword 0xffffffff3f800000, -3, 0x3ff6a09e667f3bcc
  .dword 0xffffffff3f800001, -2, 0x3ff6a09e667f3bcd
  .dword 0xffffffff3f800001, -3, 0x3ff6a09e667f3bcd

  .bss
  .align 3
results:
  .zero 16 * 320
failed:
  .zero 8
fold:
  .zero 8
scratch:
  .zero 16
