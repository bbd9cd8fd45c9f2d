// Medium-ILP loops with store-to-load traffic

#include "rks_test.h"

#define N 192

static long a[N];
static long b[N];
static long counter;

int main(long hart) {
  long k = 5 + hart;
  long dot0 = 0, dot1 = 0, dot2 = 0, dot3 = 0;
  long mix = 0;

  for (int i = 0; i < N; i++) {
    b[i] = i * 7 + hart;
  }

  // a[i] = b[i] + k, then read back what was just stored
  for (int rep = 0; rep < 3; rep++) {
    for (int i = 0; i < N; i++) {
      a[i] = b[i] + k;
    }
    for (int i = 0; i < N; i++) {
      b[i] = a[i] ^ (a[i] >> 3);
    }
  }

  // Dot product with four accumulators
  for (int i = 0; i < N; i += 4) {
    dot0 += a[i] * b[i];
    dot1 += a[i + 1] * b[i + 1];
    dot2 += a[i + 2] * b[i + 2];
    dot3 += a[i + 3] * b[i + 3];
  }

  // Divides and remainders
  for (int i = 1; i < 24; i++) {
    mix += (b[i] * 13) / i;
    mix ^= (long)((unsigned long)a[i] % (unsigned long)(i + 3));
    mix += (int)b[i] / (int)(i - 12 == 0 ? 1 : i - 12);
  }

  // Atomics
  for (int i = 0; i < 8; i++) {
    __atomic_fetch_add(&counter, i + 1, __ATOMIC_RELAXED);
  }
  long expected = counter;
  __atomic_compare_exchange_n(&counter, &expected, expected * 2, 0, __ATOMIC_SEQ_CST,
                              __ATOMIC_SEQ_CST);

  long total = dot0 + dot1 + dot2 + dot3 + mix;
  return (counter == 72 && total != 0) ? 0 : 1;
}
