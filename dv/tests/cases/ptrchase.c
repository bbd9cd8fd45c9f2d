// Pointer chase through a cold region

#include "rks_test.h"

#define NODES 96
#define STEPS 120

struct node {
  struct node *next;
  long value;
  long pad[6];
};

static struct node nodes[NODES] __attribute__((section(".cold"), aligned(64)));
static unsigned char order[NODES];

int main(long hart) {
  unsigned long seed = 12345 + (unsigned long)hart * 977;
  long sum = 0;

  // Shuffle the visiting order
  for (int i = 0; i < NODES; i++) {
    order[i] = (unsigned char)i;
  }
  for (int i = NODES - 1; i > 0; i--) {
    seed = seed * 6364136223846793005UL + 1442695040888963407UL;
    int j = (int)((seed >> 33) % (unsigned long)(i + 1));
    unsigned char t = order[i];
    order[i] = order[j];
    order[j] = t;
  }

  // Link the nodes into one cycle
  for (int i = 0; i < NODES; i++) {
    struct node *n = &nodes[order[i]];
    n->next = &nodes[order[(i + 1) % NODES]];
    n->value = i * 3 + hart;
  }

  // Chase, with a little independent work per step
  struct node *p = &nodes[order[0]];
  long side = 0;
  for (int s = 0; s < STEPS; s++) {
    sum += p->value;
    side = (side << 1) ^ (side >> 7) ^ s;
    p = p->next;
  }
  return (sum + side == 0) ? 1 : 0;
}
