// Long pointer chase holding many registers

#include "rks_test.h"

#define NODES 256
#define STEPS 576

struct node {
  struct node *next;
  long first;
  long second;
  long pad[5];
};

static struct node nodes[NODES] __attribute__((section(".cold"), aligned(64)));

int main(long hart) {
  // Link the nodes into one cycle in a scattered order (97 is odd, so it visits every node)
  unsigned long first = (unsigned long)hart * 13;
  for (unsigned long i = 0; i < NODES; i++) {
    struct node *n = &nodes[(first + i * 97) % NODES];
    n->next = &nodes[(first + (i + 1) * 97) % NODES];
    n->first = (long)i * 5 + hart;
  }

  // Chase: two missing loads a step and three destinations that wait on them.
  // A step is short, so a full ROB partition holds more than one window of work.
  // The step count is fixed, because a CSR read would drain the thread's ROB.
  struct node *p = &nodes[first % NODES];
  long sum0 = 0, sum1 = 0;
  for (unsigned long s = 0; s < STEPS; s++) {
    struct node *n = p->next;
    long a = p->first;
    sum0 += a;
    sum1 ^= a << 1;
    p = n;
  }

  // Check the sums against a walk over the same steps without misses
  long want0 = 0, want1 = 0;
  for (unsigned long s = 0; s < STEPS; s++) {
    long a = (long)(s % NODES) * 5 + hart;
    want0 += a;
    want1 ^= a << 1;
  }
  return (sum0 == want0 && sum1 == want1) ? 0 : 1;
}
