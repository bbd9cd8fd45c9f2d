// Pointer chase whose independent work holds registers behind each miss

#include "rks_test.h"

#define NODES 256
#define STEPS 520

struct node {
  struct node *next;
  long pad[7];
};

static struct node nodes[NODES] __attribute__((section(".cold"), aligned(64)));

int main(long hart) {
  // Link the nodes into one cycle in a scattered order (97 is odd, so it visits every node)
  unsigned long first = (unsigned long)hart * 11;
  for (unsigned long i = 0; i < NODES; i++) {
    struct node *n = &nodes[(first + i * 97) % NODES];
    n->next = &nodes[(first + (i + 1) * 97) % NODES];
  }

  // Chase: one missing load a step and a few uops that do not wait on it. They
  // execute at once but keep their registers until the load ahead of them commits.
  // A step is short, so a full ROB partition holds more than a window of work.
  struct node *p = &nodes[first % NODES];
  unsigned long a = (unsigned long)hart, b = 1;
  for (unsigned long s = 0; s < STEPS; s++) {
    p = p->next;
    a = (a << 1) ^ s;
    b += a | 1;
  }

  // Check the walk ends where it must and the side values against a second pass
  unsigned long wa = (unsigned long)hart, wb = 1;
  for (unsigned long s = 0; s < STEPS; s++) {
    wa = (wa << 1) ^ s;
    wb += wa | 1;
  }
  struct node *want = &nodes[(first + STEPS * 97) % NODES];
  return (p == want && a == wa && b == wb) ? 0 : 1;
}
