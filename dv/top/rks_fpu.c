// Rakvere-SMT FP arithmetic

#include "rks_fpu.h"

typedef unsigned __int128 u128;

// Binary format
typedef struct {
  int ebits;
  int mbits;
} fmt_t;

static const fmt_t F32 = {8, 23};
static const fmt_t F64 = {11, 52};

static int bias(fmt_t f) {
  return (1 << (f.ebits - 1)) - 1;
}

static int emin(fmt_t f) {
  return 1 - bias(f);
}

static int emax_field(fmt_t f) {
  return (1 << f.ebits) - 1;
}

static uint64_t sign_bit(fmt_t f) {
  return 1ULL << (f.ebits + f.mbits);
}

static uint64_t frac_mask(fmt_t f) {
  return (1ULL << f.mbits) - 1;
}

static uint64_t exp_field(fmt_t f, uint64_t x) {
  return (x >> f.mbits) & (uint64_t)emax_field(f);
}

static uint64_t qnan(fmt_t f) {
  return f.ebits == 8 ? RKS_F32_QNAN : RKS_F64_QNAN;
}

static uint64_t inf(fmt_t f, int sign) {
  return ((uint64_t)emax_field(f) << f.mbits) | (sign ? sign_bit(f) : 0);
}

// Classification of raw bits
static int is_nan(fmt_t f, uint64_t x) {
  return exp_field(f, x) == (uint64_t)emax_field(f) && (x & frac_mask(f)) != 0;
}

static int is_snan(fmt_t f, uint64_t x) {
  return is_nan(f, x) && !((x >> (f.mbits - 1)) & 1);
}

static int is_inf(fmt_t f, uint64_t x) {
  return exp_field(f, x) == (uint64_t)emax_field(f) && (x & frac_mask(f)) == 0;
}

static int is_zero(fmt_t f, uint64_t x) {
  return (x & ~sign_bit(f)) == 0;
}

static int sign_of(fmt_t f, uint64_t x) {
  return (x & sign_bit(f)) != 0;
}

// Read a register as a value of the format: an improperly boxed single is the canonical NaN
static uint64_t unbox(int dbl, uint64_t reg) {
  if (dbl) {
    return reg;
  }
  return (reg & RKS_F32_BOX) == RKS_F32_BOX ? (reg & 0xffffffffULL) : RKS_F32_QNAN;
}

static uint64_t box(int dbl, uint64_t value) {
  return dbl ? value : (value | RKS_F32_BOX);
}

// Finite nonzero value as sig x 2^exp
static void unpack(fmt_t f, uint64_t x, u128 *sig, int *exp) {
  uint64_t e = exp_field(f, x);
  uint64_t m = x & frac_mask(f);
  if (e == 0) {
    *sig = m;
    *exp = emin(f) - f.mbits;
  } else {
    *sig = m | (1ULL << f.mbits);
    *exp = (int)e - bias(f) - f.mbits;
  }
}

static int msb(u128 x) {
  uint64_t hi = (uint64_t)(x >> 64);
  return hi ? 127 - __builtin_clzll(hi) : 63 - __builtin_clzll((uint64_t)x);
}

// Shift right and OR every lost bit into bit 0
static u128 shift_jam(u128 x, int n) {
  if (n <= 0) {
    return x;
  }
  if (n >= 128) {
    return x != 0;
  }
  return (x >> n) | ((x & ((((u128)1) << n) - 1)) != 0);
}

// Put the leading one at bit 125, keeping the value
static void normalize(u128 *sig, int *exp) {
  int shift = 125 - msb(*sig);
  if (shift >= 0) {
    *sig <<= shift;
  } else {
    *sig = shift_jam(*sig, -shift);
  }
  *exp -= shift;
}

static int round_up(int rm, int sign, int odd, u128 rem, u128 half) {
  switch (rm) {
    case RM_RNE: return rem > half || (rem == half && odd);
    case RM_RTZ: return 0;
    case RM_RDN: return sign && rem != 0;
    case RM_RUP: return !sign && rem != 0;
    default: return rem >= half;
  }
}

// Round sig x 2^exp (nonzero) to the format. A jammed sig must hold at least
// p + 2 bits, so that the jam stays below the round bit.
static uint64_t round_pack(fmt_t f, int sign, int exp, u128 sig, int rm, int *flags) {
  int p = f.mbits + 1;
  normalize(&sig, &exp);
  int value_exp = exp + 125;

  // Tininess after rounding: round to p bits with an unbounded exponent range
  int tiny = 0;
  if (value_exp < emin(f)) {
    int shift = 126 - p;
    u128 kept = sig >> shift;
    u128 rem = sig & ((((u128)1) << shift) - 1);
    kept += round_up(rm, sign, (int)(kept & 1), rem, ((u128)1) << (shift - 1));
    int rounded_exp = value_exp + (kept >> p != 0);
    tiny = rounded_exp < emin(f);
  }

  // Round at the precision the exponent leaves
  int lsb_exp = (value_exp > emin(f) ? value_exp : emin(f)) - (p - 1);
  int shift = lsb_exp - exp;
  u128 kept, rem, half;
  if (shift >= 128) {
    // The value is below 2^126 units, so under half an ulp and never a tie
    kept = 0;
    rem = sig;
    half = ((u128)1) << 127;
  } else {
    kept = sig >> shift;
    rem = sig & ((((u128)1) << shift) - 1);
    half = ((u128)1) << (shift - 1);
  }
  int inexact = rem != 0;
  kept += round_up(rm, sign, (int)(kept & 1), rem, half);
  if (kept >> p) {
    kept >>= 1;
    lsb_exp++;
  }
  if (inexact) {
    *flags |= FF_NX;
    if (tiny) {
      *flags |= FF_UF;
    }
  }

  // Encode, or overflow
  uint64_t bits;
  if (kept >> (p - 1)) {
    int field = lsb_exp + (p - 1) + bias(f);
    if (field >= emax_field(f)) {
      *flags |= FF_OF | FF_NX;
      int to_inf = rm == RM_RNE || rm == RM_RMM || (rm == RM_RDN && sign) || (rm == RM_RUP && !sign);
      return to_inf ? inf(f, sign) : (inf(f, sign) - 1);
    }
    bits = ((uint64_t)field << f.mbits) | ((uint64_t)kept & frac_mask(f));
  } else {
    bits = (uint64_t)kept;
  }
  return bits | (sign ? sign_bit(f) : 0);
}

// Exact sum of two signed values with the smaller aligned by a jam
static void add_exact(int sa, int ea, u128 siga, int sb, int eb, u128 sigb, int *s, int *e,
                      u128 *sig) {
  normalize(&siga, &ea);
  normalize(&sigb, &eb);
  if (ea < eb) {
    int ts = sa, te = ea;
    u128 tsig = siga;
    sa = sb;
    ea = eb;
    siga = sigb;
    sb = ts;
    eb = te;
    sigb = tsig;
  }
  sigb = shift_jam(sigb, ea - eb);
  *e = ea;
  if (sa == sb) {
    *sig = siga + sigb;
    *s = sa;
  } else if (siga >= sigb) {
    *sig = siga - sigb;
    *s = sa;
  } else {
    *sig = sigb - siga;
    *s = sb;
  }
}

static uint64_t nan_result(fmt_t f, int invalid, int *flags) {
  if (invalid) {
    *flags |= FF_NV;
  }
  return qnan(f);
}

static uint64_t add(fmt_t f, uint64_t a, uint64_t b, int rm, int *flags) {
  if (is_nan(f, a) || is_nan(f, b)) {
    return nan_result(f, is_snan(f, a) || is_snan(f, b), flags);
  }
  int sa = sign_of(f, a), sb = sign_of(f, b);
  if (is_inf(f, a) || is_inf(f, b)) {
    if (is_inf(f, a) && is_inf(f, b) && sa != sb) {
      return nan_result(f, 1, flags);
    }
    return is_inf(f, a) ? a : b;
  }
  if (is_zero(f, a) && is_zero(f, b)) {
    return sa == sb ? a : (rm == RM_RDN ? sign_bit(f) : 0);
  }
  if (is_zero(f, a)) {
    return b;
  }
  if (is_zero(f, b)) {
    return a;
  }
  u128 siga, sigb, sig;
  int ea, eb, s, e;
  unpack(f, a, &siga, &ea);
  unpack(f, b, &sigb, &eb);
  add_exact(sa, ea, siga, sb, eb, sigb, &s, &e, &sig);
  if (sig == 0) {
    return rm == RM_RDN ? sign_bit(f) : 0;
  }
  return round_pack(f, s, e, sig, rm, flags);
}

static uint64_t mul(fmt_t f, uint64_t a, uint64_t b, int rm, int *flags) {
  if (is_nan(f, a) || is_nan(f, b)) {
    return nan_result(f, is_snan(f, a) || is_snan(f, b), flags);
  }
  int s = sign_of(f, a) ^ sign_of(f, b);
  if (is_inf(f, a) || is_inf(f, b)) {
    if (is_zero(f, a) || is_zero(f, b)) {
      return nan_result(f, 1, flags);
    }
    return inf(f, s);
  }
  if (is_zero(f, a) || is_zero(f, b)) {
    return s ? sign_bit(f) : 0;
  }
  u128 siga, sigb;
  int ea, eb;
  unpack(f, a, &siga, &ea);
  unpack(f, b, &sigb, &eb);
  return round_pack(f, s, ea + eb, siga * sigb, rm, flags);
}

// a x b + c with the product negated for NMSUB and NMADD and c for MSUB and NMADD
static uint64_t fused(fmt_t f, int op, uint64_t a, uint64_t b, uint64_t c, int rm, int *flags) {
  int neg_product = op == FP_NMSUB || op == FP_NMADD;
  int neg_addend = op == FP_MSUB || op == FP_NMADD;
  int inf_times_zero = (is_inf(f, a) && is_zero(f, b)) || (is_zero(f, a) && is_inf(f, b));

  // NaNs, and infinity times zero even with a quiet NaN addend
  if (is_nan(f, a) || is_nan(f, b) || is_nan(f, c)) {
    return nan_result(f, is_snan(f, a) || is_snan(f, b) || is_snan(f, c) || inf_times_zero,
                      flags);
  }
  if (inf_times_zero) {
    return nan_result(f, 1, flags);
  }
  int sp = sign_of(f, a) ^ sign_of(f, b) ^ neg_product;
  int sc = sign_of(f, c) ^ neg_addend;
  uint64_t c_signed = (c & ~sign_bit(f)) | (sc ? sign_bit(f) : 0);
  if (is_inf(f, a) || is_inf(f, b)) {
    if (is_inf(f, c) && sc != sp) {
      return nan_result(f, 1, flags);
    }
    return inf(f, sp);
  }
  if (is_inf(f, c)) {
    return c_signed;
  }
  int product_zero = is_zero(f, a) || is_zero(f, b);
  if (product_zero && is_zero(f, c)) {
    return sp == sc ? c_signed : (rm == RM_RDN ? sign_bit(f) : 0);
  }
  if (product_zero) {
    return c_signed;
  }
  u128 siga, sigb, sigc, sig;
  int ea, eb, ec, s, e;
  unpack(f, a, &siga, &ea);
  unpack(f, b, &sigb, &eb);
  if (is_zero(f, c)) {
    return round_pack(f, sp, ea + eb, siga * sigb, rm, flags);
  }
  unpack(f, c, &sigc, &ec);
  add_exact(sp, ea + eb, siga * sigb, sc, ec, sigc, &s, &e, &sig);
  if (sig == 0) {
    return rm == RM_RDN ? sign_bit(f) : 0;
  }
  return round_pack(f, s, e, sig, rm, flags);
}

static uint64_t divide(fmt_t f, uint64_t a, uint64_t b, int rm, int *flags) {
  if (is_nan(f, a) || is_nan(f, b)) {
    return nan_result(f, is_snan(f, a) || is_snan(f, b), flags);
  }
  int s = sign_of(f, a) ^ sign_of(f, b);
  if (is_inf(f, a)) {
    return is_inf(f, b) ? nan_result(f, 1, flags) : inf(f, s);
  }
  if (is_inf(f, b)) {
    return s ? sign_bit(f) : 0;
  }
  if (is_zero(f, b)) {
    if (is_zero(f, a)) {
      return nan_result(f, 1, flags);
    }
    *flags |= FF_DZ;
    return inf(f, s);
  }
  if (is_zero(f, a)) {
    return s ? sign_bit(f) : 0;
  }
  u128 siga, sigb;
  int ea, eb;
  unpack(f, a, &siga, &ea);
  unpack(f, b, &sigb, &eb);

  // Dividend at bit 125 over a divisor of at most 53 bits leaves at least 72 quotient bits
  normalize(&siga, &ea);
  u128 q = siga / sigb;
  u128 r = siga % sigb;
  return round_pack(f, s, ea - eb, q | (r != 0), rm, flags);
}

static u128 isqrt(u128 n, u128 *rem) {
  u128 res = 0;
  u128 one = ((u128)1) << 126;
  while (one > n) {
    one >>= 2;
  }
  while (one != 0) {
    if (n >= res + one) {
      n -= res + one;
      res = (res >> 1) + one;
    } else {
      res >>= 1;
    }
    one >>= 2;
  }
  *rem = n;
  return res;
}

static uint64_t square_root(fmt_t f, uint64_t a, int rm, int *flags) {
  if (is_nan(f, a)) {
    return nan_result(f, is_snan(f, a), flags);
  }
  if (is_zero(f, a)) {
    return a;
  }
  if (sign_of(f, a)) {
    return nan_result(f, 1, flags);
  }
  if (is_inf(f, a)) {
    return a;
  }
  u128 sig, rem;
  int e;
  unpack(f, a, &sig, &e);

  // Leading one at bit 124 or 125 with an even exponent: a root of at least 62 bits
  int shift = 124 - msb(sig);
  if ((e - shift) & 1) {
    shift++;
  }
  sig <<= shift;
  e -= shift;
  u128 root = isqrt(sig, &rem);
  return round_pack(f, 0, e / 2, root | (rem != 0), rm, flags);
}

static uint64_t min_max(fmt_t f, int max, uint64_t a, uint64_t b, int *flags) {
  if (is_snan(f, a) || is_snan(f, b)) {
    *flags |= FF_NV;
  }
  if (is_nan(f, a) && is_nan(f, b)) {
    return qnan(f);
  }
  if (is_nan(f, a)) {
    return b;
  }
  if (is_nan(f, b)) {
    return a;
  }
  int sa = sign_of(f, a), sb = sign_of(f, b);
  int a_less;
  if (sa != sb) {
    a_less = sa;
  } else {
    a_less = sa ? a > b : a < b;
  }
  return (a_less ^ max) ? a : b;
}

// Ordered compare: -1, 0, 1 for less, equal, greater; the caller excludes NaNs
static int compare(fmt_t f, uint64_t a, uint64_t b) {
  if (is_zero(f, a) && is_zero(f, b)) {
    return 0;
  }
  if (a == b) {
    return 0;
  }
  int sa = sign_of(f, a), sb = sign_of(f, b);
  if (sa != sb) {
    return sa ? -1 : 1;
  }
  int less = sa ? a > b : a < b;
  return less ? -1 : 1;
}

static uint64_t classify(fmt_t f, uint64_t a) {
  int s = sign_of(f, a);
  if (is_inf(f, a)) {
    return s ? 1 << 0 : 1 << 7;
  }
  if (is_nan(f, a)) {
    return is_snan(f, a) ? 1 << 8 : 1 << 9;
  }
  if (is_zero(f, a)) {
    return s ? 1 << 3 : 1 << 4;
  }
  if (exp_field(f, a) == 0) {
    return s ? 1 << 2 : 1 << 5;
  }
  return s ? 1 << 1 : 1 << 6;
}

// FP to integer with RISC-V saturation: NaN and positive overflow give the
// largest value, negative overflow the smallest, and raise NV instead of NX
static uint64_t to_int(fmt_t f, uint64_t a, int word, int usign, int rm, int *flags) {
  int bits = word ? 32 : 64;
  u128 max_pos = usign ? (((u128)1) << bits) - 1 : (((u128)1) << (bits - 1)) - 1;
  u128 max_neg = usign ? 0 : ((u128)1) << (bits - 1);
  int sign = sign_of(f, a);
  uint64_t result;

  if (is_nan(f, a) || (is_inf(f, a) && !sign)) {
    *flags |= FF_NV;
    result = (uint64_t)max_pos;
  } else if (is_inf(f, a)) {
    *flags |= FF_NV;
    result = (uint64_t)(-max_neg);
  } else if (is_zero(f, a)) {
    result = 0;
  } else {
    u128 sig, mag, rem = 0;
    int e;
    int overflow = 0;
    unpack(f, a, &sig, &e);
    if (e > 64) {
      overflow = 1;
      mag = 0;
    } else if (e >= 0) {
      mag = sig << e;
    } else if (-e >= 128) {
      mag = 0;
      rem = sig;
      mag += round_up(rm, sign, 0, rem, sig + 1);
    } else {
      mag = sig >> -e;
      rem = sig & ((((u128)1) << -e) - 1);
      mag += round_up(rm, sign, (int)(mag & 1), rem, ((u128)1) << (-e - 1));
    }
    if (!overflow) {
      overflow = sign ? mag > max_neg : mag > max_pos;
    }
    if (overflow) {
      *flags |= FF_NV;
      result = (uint64_t)(sign ? -max_neg : max_pos);
    } else {
      if (rem != 0) {
        *flags |= FF_NX;
      }
      result = (uint64_t)(sign ? -mag : mag);
    }
  }
  if (word) {
    result = (uint64_t)(int64_t)(int32_t)(uint32_t)result;
  }
  return result;
}

static uint64_t from_int(fmt_t f, uint64_t x, int word, int usign, int rm, int *flags) {
  int sign = 0;
  uint64_t mag;
  if (word) {
    x = usign ? (uint64_t)(uint32_t)x : (uint64_t)(int64_t)(int32_t)(uint32_t)x;
  }
  if (!usign && (int64_t)x < 0) {
    sign = 1;
    mag = -x;
  } else {
    mag = x;
  }
  if (mag == 0) {
    return 0;
  }
  return round_pack(f, sign, 0, mag, rm, flags);
}

// Convert between formats; dbl names the destination
static uint64_t convert(int dbl, uint64_t a, int rm, int *flags) {
  fmt_t from = dbl ? F32 : F64;
  fmt_t to = dbl ? F64 : F32;
  int s = sign_of(from, a);
  if (is_nan(from, a)) {
    return nan_result(to, is_snan(from, a), flags);
  }
  if (is_inf(from, a)) {
    return inf(to, s);
  }
  if (is_zero(from, a)) {
    return s ? sign_bit(to) : 0;
  }
  u128 sig;
  int e;
  unpack(from, a, &sig, &e);
  return round_pack(to, s, e, sig, rm, flags);
}

int rks_fpu_uses_rm(int op) {
  switch (op) {
    case FP_ADD:
    case FP_SUB:
    case FP_MUL:
    case FP_MADD:
    case FP_MSUB:
    case FP_NMSUB:
    case FP_NMADD:
    case FP_DIV:
    case FP_SQRT:
    case FP_CVT_F_F:
    case FP_CVT_X_F:
    case FP_CVT_F_X:
      return 1;
    default:
      return 0;
  }
}

int rks_fpu(int op, int dbl, int rm, int word, int usign, uint64_t a, uint64_t b, uint64_t c,
            uint64_t *result) {
  fmt_t f = dbl ? F64 : F32;
  uint64_t sign = sign_bit(f);
  int flags = 0;

  // Sources in the operation's format; conversions and moves read their own
  uint64_t x = unbox(dbl, a);
  uint64_t y = unbox(dbl, b);
  uint64_t z = unbox(dbl, c);
  uint64_t r = 0;

  switch (op) {
    case FP_ADD: r = box(dbl, add(f, x, y, rm, &flags)); break;
    case FP_SUB: r = box(dbl, add(f, x, y ^ sign, rm, &flags)); break;
    case FP_MUL: r = box(dbl, mul(f, x, y, rm, &flags)); break;
    case FP_MADD:
    case FP_MSUB:
    case FP_NMSUB:
    case FP_NMADD:
      r = box(dbl, fused(f, op, x, y, z, rm, &flags));
      break;
    case FP_DIV: r = box(dbl, divide(f, x, y, rm, &flags)); break;
    case FP_SQRT: r = box(dbl, square_root(f, x, rm, &flags)); break;
    case FP_SGNJ: r = box(dbl, (x & ~sign) | (y & sign)); break;
    case FP_SGNJN: r = box(dbl, (x & ~sign) | (~y & sign)); break;
    case FP_SGNJX: r = box(dbl, x ^ (y & sign)); break;
    case FP_MIN:
    case FP_MAX:
      r = box(dbl, min_max(f, op == FP_MAX, x, y, &flags));
      break;
    case FP_EQ:
      if (is_nan(f, x) || is_nan(f, y)) {
        flags |= (is_snan(f, x) || is_snan(f, y)) ? FF_NV : 0;
      } else {
        r = compare(f, x, y) == 0;
      }
      break;
    case FP_LT:
    case FP_LE:
      if (is_nan(f, x) || is_nan(f, y)) {
        flags |= FF_NV;
      } else {
        int order = compare(f, x, y);
        r = op == FP_LT ? order < 0 : order <= 0;
      }
      break;
    case FP_CLASS: r = classify(f, x); break;
    case FP_MV_X_F: r = dbl ? a : (uint64_t)(int64_t)(int32_t)(uint32_t)a; break;
    case FP_MV_F_X: r = box(dbl, dbl ? a : (a & 0xffffffffULL)); break;
    case FP_CVT_F_F: r = box(dbl, convert(dbl, unbox(!dbl, a), rm, &flags)); break;
    case FP_CVT_X_F: r = to_int(f, x, word, usign, rm, &flags); break;
    case FP_CVT_F_X: r = box(dbl, from_int(f, a, word, usign, rm, &flags)); break;
    default: break;
  }
  *result = r;
  return flags;
}

int rks_fpu_dpi(int op, int dbl, int rm, int word, int usign, long long a, long long b,
                long long c, long long *result) {
  uint64_t r;
  int flags = rks_fpu(op, dbl, rm, word, usign, (uint64_t)a, (uint64_t)b, (uint64_t)c, &r);
  *result = (long long)r;
  return flags;
}
