// Pointer chase whose branches fill INT0 behind each miss

#include "rks_test.h"

#define NODES 128
#define STEPS 48

struct node {
  struct node *next;
  long value;
  long pad[6];
};

static struct node nodes[NODES] __attribute__((section(".cold"), aligned(64)));

int main(long hart) {
  // Link the nodes into one cycle in a scattered order (45 is odd, so it visits every node)
  unsigned long first = (unsigned long)hart * 11;
  for (unsigned long i = 0; i < NODES; i++) {
    struct node *n = &nodes[(first + i * 45) % NODES];
    n->next = &nodes[(first + (i + 1) * 45) % NODES];
    n->value = (long)i * 5 + hart + 1;
  }

  // Chase: six never-taken branches wait on every loaded value. Branches go to INT0 only,
  // so three steps in the ROB want more INT0 entries than the cap allows.
  struct node *p = &nodes[first % NODES];
  long bad = 0;
  for (int s = 0; s < STEPS; s++) {
    long a = p->value;
    p = p->next;
    __asm__ volatile(
        "bltz %[a], 1f\n\t"
        "beqz %[a], 1f\n\t"
        "bltz %[a], 1f\n\t"
        "beqz %[a], 1f\n\t"
        "bltz %[a], 1f\n\t"
        "beqz %[a], 1f\n\t"
        "j 2f\n"
        "1:\n\t"
        "addi %[bad], %[bad], 1\n"
        "2:\n\t"
        : [bad] "+r"(bad)
        : [a] "r"(a));
  }
  return bad == 0 ? 0 : 1;
}
