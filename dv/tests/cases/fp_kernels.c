// FP kernels in single and double precision

#include "rks_test.h"

#define N 96

static double xd[N];
static double yd[N];
static float xs[N];
static float ys[N];
static double out_d[32];
static float out_s[32];

static const double poly_d[8] = {1.0, -0.5, 0.375, -0.3125, 0.2734375, -0.24609375,
                                 0.2255859375, -0.20947265625};
static const float poly_s[6] = {1.0f, 1.0f, 0.5f, 0.16666667f, 0.041666668f, 0.008333334f};

static double fmadd_d(double a, double b, double c) {
  double r;
  __asm__ volatile("fmadd.d %0, %1, %2, %3" : "=f"(r) : "f"(a), "f"(b), "f"(c));
  return r;
}

static double fmsub_d(double a, double b, double c) {
  double r;
  __asm__ volatile("fmsub.d %0, %1, %2, %3" : "=f"(r) : "f"(a), "f"(b), "f"(c));
  return r;
}

static double fnmsub_d(double a, double b, double c) {
  double r;
  __asm__ volatile("fnmsub.d %0, %1, %2, %3" : "=f"(r) : "f"(a), "f"(b), "f"(c));
  return r;
}

static double fnmadd_d(double a, double b, double c) {
  double r;
  __asm__ volatile("fnmadd.d %0, %1, %2, %3" : "=f"(r) : "f"(a), "f"(b), "f"(c));
  return r;
}

static float fmadd_s(float a, float b, float c) {
  float r;
  __asm__ volatile("fmadd.s %0, %1, %2, %3" : "=f"(r) : "f"(a), "f"(b), "f"(c));
  return r;
}

static float fmsub_s(float a, float b, float c) {
  float r;
  __asm__ volatile("fmsub.s %0, %1, %2, %3" : "=f"(r) : "f"(a), "f"(b), "f"(c));
  return r;
}

static float fnmsub_s(float a, float b, float c) {
  float r;
  __asm__ volatile("fnmsub.s %0, %1, %2, %3" : "=f"(r) : "f"(a), "f"(b), "f"(c));
  return r;
}

static float fnmadd_s(float a, float b, float c) {
  float r;
  __asm__ volatile("fnmadd.s %0, %1, %2, %3" : "=f"(r) : "f"(a), "f"(b), "f"(c));
  return r;
}

static double sqrt_d(double a) {
  double r;
  __asm__ volatile("fsqrt.d %0, %1" : "=f"(r) : "f"(a));
  return r;
}

static float sqrt_s(float a) {
  float r;
  __asm__ volatile("fsqrt.s %0, %1" : "=f"(r) : "f"(a));
  return r;
}

static double fabs_d(double a) {
  double r;
  __asm__ volatile("fabs.d %0, %1" : "=f"(r) : "f"(a));
  return r;
}

static float fabs_s(float a) {
  float r;
  __asm__ volatile("fabs.s %0, %1" : "=f"(r) : "f"(a));
  return r;
}

static unsigned long bits_d(double a) {
  unsigned long r;
  __asm__ volatile("fmv.x.d %0, %1" : "=r"(r) : "f"(a));
  return r;
}

static unsigned long bits_s(float a) {
  unsigned long r;
  __asm__ volatile("fmv.x.w %0, %1" : "=r"(r) : "f"(a));
  return r;
}

int main(long hart) {
  int errors = 0;
  unsigned long fold = 0;

  // Fill the vectors from the hart id
  double scale = 1.0 + (double)hart * 0.125;
  for (int i = 0; i < N; i++) {
    xd[i] = (double)(i + 1) * scale / 7.0;
    yd[i] = (double)(N - i) * 0.03125 - 1.0;
    xs[i] = (float)xd[i];
    ys[i] = (float)(i % 13) * 0.25f - 1.5f;
  }

  // Dot products with four accumulators
  double d0 = 0.0, d1 = 0.0, d2 = 0.0, d3 = 0.0;
  float s0 = 0.0f, s1 = 0.0f, s2 = 0.0f, s3 = 0.0f;
  for (int i = 0; i < N; i += 4) {
    d0 = fmadd_d(xd[i], yd[i], d0);
    d1 = fmadd_d(xd[i + 1], yd[i + 1], d1);
    d2 = fmadd_d(xd[i + 2], yd[i + 2], d2);
    d3 = fmadd_d(xd[i + 3], yd[i + 3], d3);
    s0 = fmadd_s(xs[i], ys[i], s0);
    s1 = fmadd_s(xs[i + 1], ys[i + 1], s1);
    s2 = fmadd_s(xs[i + 2], ys[i + 2], s2);
    s3 = fmadd_s(xs[i + 3], ys[i + 3], s3);
  }
  out_d[0] = (d0 + d1) + (d2 + d3);
  out_s[0] = (s0 + s1) + (s2 + s3);

  // Dot product with separate multiply and add
  double dm = 0.0;
  float sm = 0.0f;
  for (int i = 0; i < N; i++) {
    volatile double pd = xd[i] * yd[i];
    volatile float ps = xs[i] * ys[i];
    dm = dm + pd;
    sm = sm + ps;
  }
  out_d[1] = dm;
  out_s[1] = sm;
  if (fabs_d(dm - out_d[0]) > 1e-9 * (1.0 + fabs_d(dm))) {
    errors++;
  }

  // Fused multiply-add chains in all four forms
  double ca = 0.5 + (double)hart, cb = 1.25, cc = -0.75, cd = 2.0;
  float fa = 0.5f + (float)hart, fb = 1.25f, fc = -0.75f, fd = 2.0f;
  for (int i = 0; i < 24; i++) {
    double k = yd[i];
    float ks = ys[i];
    ca = fmadd_d(ca, k, 0.375);
    cb = fmsub_d(cb, k, ca);
    cc = fnmsub_d(cc, k, cb);
    cd = fnmadd_d(cd, 0.5, cc);
    fa = fmadd_s(fa, ks, 0.375f);
    fb = fmsub_s(fb, ks, fa);
    fc = fnmsub_s(fc, ks, fb);
    fd = fnmadd_s(fd, 0.5f, fc);
  }
  out_d[2] = ca;
  out_d[3] = cb;
  out_d[4] = cc;
  out_d[5] = cd;
  out_s[2] = fa;
  out_s[3] = fb;
  out_s[4] = fc;
  out_s[5] = fd;

  // Check each form against its definition on exact operands
  if (fmadd_d(3.0, 5.0, 7.0) != 22.0 || fmsub_d(3.0, 5.0, 7.0) != 8.0 ||
      fnmsub_d(3.0, 5.0, 7.0) != -8.0 || fnmadd_d(3.0, 5.0, 7.0) != -22.0) {
    errors++;
  }
  if (fmadd_s(3.0f, 5.0f, 7.0f) != 22.0f || fmsub_s(3.0f, 5.0f, 7.0f) != 8.0f ||
      fnmsub_s(3.0f, 5.0f, 7.0f) != -8.0f || fnmadd_s(3.0f, 5.0f, 7.0f) != -22.0f) {
    errors++;
  }

  // Polynomials by Horner's rule
  for (int i = 0; i < 16; i++) {
    double t = (double)i * 0.0625 - 0.4;
    double p = poly_d[7];
    for (int j = 6; j >= 0; j--) {
      p = fmadd_d(p, t, poly_d[j]);
    }
    float ts = (float)t;
    float q = poly_s[5];
    for (int j = 4; j >= 0; j--) {
      q = fmadd_s(q, ts, poly_s[j]);
    }
    out_d[6] += p;
    out_s[6] += q;
    fold = fold * 31 + (bits_d(p) ^ bits_s(q));
  }

  // Reciprocal by Newton's method against fdiv
  for (int i = 0; i < 8; i++) {
    double d = 1.5 + (double)(i + hart) * 0.37;
    double r = 0.25;
    for (int j = 0; j < 7; j++) {
      double e = fnmsub_d(d, r, 1.0);
      r = fmadd_d(r, e, r);
    }
    double q = 1.0 / d;
    if (fabs_d(r - q) > 4e-16) {
      errors++;
    }
    float ds = (float)d;
    float rs = 0.25f;
    for (int j = 0; j < 6; j++) {
      float e = fnmsub_s(ds, rs, 1.0f);
      rs = fmadd_s(rs, e, rs);
    }
    float qs = 1.0f / ds;
    if (fabs_s(rs - qs) > 2.4e-7f) {
      errors++;
    }
    out_d[8 + i] = r;
    out_s[8 + i] = rs;
    fold ^= bits_d(q) + bits_s(qs);
  }

  // Square root by Newton's method with divides against fsqrt
  for (int i = 0; i < 8; i++) {
    double a = 2.0 + (double)(i * 3 + hart) * 1.7;
    double x = a;
    for (int j = 0; j < 8; j++) {
      x = 0.5 * (x + a / x);
    }
    double r = sqrt_d(a);
    if (fabs_d(x - r) > 1e-15 * r) {
      errors++;
    }
    float as = (float)a;
    float xs1 = as;
    for (int j = 0; j < 8; j++) {
      xs1 = 0.5f * (xs1 + as / xs1);
    }
    float rs = sqrt_s(as);
    if (fabs_s(xs1 - rs) > 1e-6f * rs) {
      errors++;
    }
    out_d[16 + i] = x;
    out_s[16 + i] = xs1;
    fold += bits_d(r) * 3 + bits_s(rs);
  }

  // Fold the stored results into the return code
  for (int i = 0; i < 32; i++) {
    fold = (fold << 5) ^ (fold >> 59) ^ bits_d(out_d[i]) ^ bits_s(out_s[i]);
  }
  out_d[31] = (double)(long)(fold & 0xffff);
  return errors != 0 || fold == 0;
}
