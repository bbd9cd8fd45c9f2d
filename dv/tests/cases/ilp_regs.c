// Medium-ILP loop with many live destinations

#include "rks_test.h"
#include "rks_run.h"

#define N 256

static long a[N];
static long b[N];

int main(long hart) {
  long acc0 = 0, acc1 = 0, acc2 = 0, acc3 = 0, acc4 = 0, acc5 = 0;
  long rounds = 0;

  for (int i = 0; i < N; i++) {
    a[i] = i * 3 + hart;
    b[i] = (i << 2) ^ hart;
  }

  // Six accumulators over hitting loads, with a multiply chain beside them
  for (;;) {
    for (int i = 0; i < N; i += 2) {
      long x = a[i];
      long y = b[i];
      long u = a[i + 1];
      long v = b[i + 1];
      acc0 += x * y;
      acc1 ^= x + v;
      acc2 += (u - y) >> 1;
      acc3 += u * v;
      acc4 ^= (x << 3) + u;
      acc5 += y | v;
    }
    rounds++;
    if (read_csr(mcycle) >= RKS_RUN_CYCLES) {
      break;
    }
  }

  // Check one round's sums against a second pass
  long want0 = 0, want3 = 0, want5 = 0;
  for (int i = 0; i < N; i += 2) {
    want0 += a[i] * b[i];
    want3 += a[i + 1] * b[i + 1];
    want5 += b[i] | b[i + 1];
  }
  return (acc0 == want0 * rounds && acc3 == want3 * rounds && acc5 == want5 * rounds &&
          (acc1 | acc2 | acc4) != 0) ? 0 : 1;
}
