// Pointer chase whose loaded values feed many dependent uops

#include "rks_test.h"

#define NODES 128
#define STEPS 110

struct node {
  struct node *next;
  long value;
  long pad[6];
};

static struct node nodes[NODES] __attribute__((section(".cold"), aligned(64)));

int main(long hart) {
  // Link the nodes into one cycle in a scattered order (37 is odd, so it visits every node)
  unsigned long first = (unsigned long)hart * 7;
  for (unsigned long i = 0; i < NODES; i++) {
    struct node *n = &nodes[(first + i * 37) % NODES];
    n->next = &nodes[(first + (i + 1) * 37) % NODES];
    n->value = (long)i * 3 + hart;
  }

  // Chase: every step waits on two missing loads, and six ALU uops wait on the value
  struct node *p = &nodes[first % NODES];
  long s0 = 0, s1 = 0, s2 = 0, s3 = 0, s4 = 0, s5 = 0;
  for (int s = 0; s < STEPS; s++) {
    long a = p->value;
    s0 += a;
    s1 ^= a << 1;
    s2 += a >> 1;
    s3 |= a + 5;
    s4 -= a ^ 3;
    s5 += a & 0xff;
    p = p->next;
  }

  // Check against the same walk without misses
  long w0 = 0, w1 = 0, w2 = 0, w3 = 0, w4 = 0, w5 = 0;
  for (int s = 0; s < STEPS; s++) {
    long a = (long)(s % NODES) * 3 + hart;
    w0 += a;
    w1 ^= a << 1;
    w2 += a >> 1;
    w3 |= a + 5;
    w4 -= a ^ 3;
    w5 += a & 0xff;
  }
  return (s0 == w0 && s1 == w1 && s2 == w2 && s3 == w3 && s4 == w4 && s5 == w5) ? 0 : 1;
}
