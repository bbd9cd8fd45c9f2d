// FP pointer chase through a cold region

#include "rks_test.h"

#define NODES 128
#define STEPS 48
#define INDEX_STEPS 24
#define STRIDE 37

struct node {
  struct node *next;
  double x;
  double y;
  double index;
  long pad[4];
};

static struct node nodes[NODES] __attribute__((section(".cold"), aligned(64)));
static double trail[STEPS];

static double fmadd_d(double a, double b, double c) {
  double r;
  __asm__ volatile("fmadd.d %0, %1, %2, %3" : "=f"(r) : "f"(a), "f"(b), "f"(c));
  return r;
}

static double fabs_d(double a) {
  double r;
  __asm__ volatile("fabs.d %0, %1" : "=f"(r) : "f"(a));
  return r;
}

static double sqrt_d(double a) {
  double r;
  __asm__ volatile("fsqrt.d %0, %1" : "=f"(r) : "f"(a));
  return r;
}

static float fmul_s(float a, float b) {
  float r;
  __asm__ volatile("fmul.s %0, %1, %2" : "=f"(r) : "f"(a), "f"(b));
  return r;
}

static double node_x(unsigned long i, long hart) {
  return (double)(long)(i * 5 + (unsigned long)hart) * 0.375 - 20.0;
}

static double node_y(unsigned long i) {
  return (double)(long)(i % 11) * 0.5 + 0.25;
}

// One step of FP work on a loaded pair, shared by the chase and its check
struct sums {
  double fused;
  double quotient;
  double root;
  float single;
  long above;
};

static void step(struct sums *s, double x, double y) {
  s->fused = fmadd_d(x, y, s->fused);
  s->quotient = s->quotient + x / (1.0 + fabs_d(y));
  s->root = s->root + sqrt_d(fabs_d(x));
  s->single = fmul_s(s->single, (float)y) + (float)x;
  if (x > 0.0) {
    s->above++;
  }
  if (x < y) {
    s->above += 2;
  }
  if (x == y) {
    s->above += 4;
  }
}

int main(long hart) {
  unsigned long first = (unsigned long)hart * 7;

  // Link the nodes into one cycle in a scattered order, with the next index also as a double
  for (unsigned long i = 0; i < NODES; i++) {
    unsigned long here = (first + i * STRIDE) % NODES;
    unsigned long next = (first + (i + 1) * STRIDE) % NODES;
    nodes[here].next = &nodes[next];
    nodes[here].x = node_x(i, hart);
    nodes[here].y = node_y(i);
    nodes[here].index = (double)next;
  }

  // Chase by pointer, with FP work and FP compares on every loaded pair
  struct sums got = {0.0, 0.0, 0.0, 1.0f, 0};
  struct node *p = &nodes[first % NODES];
  for (int s = 0; s < STEPS; s++) {
    step(&got, p->x, p->y);
    trail[s] = got.fused;
    p = p->next;
  }

  // Chase by the index converted from FP, so each address waits on a conversion
  unsigned long here = first % NODES;
  double index_sum = 0.0;
  for (int s = 0; s < INDEX_STEPS; s++) {
    double x = nodes[here].x;
    index_sum = fmadd_d(x, 0.5, index_sum);
    here = (unsigned long)nodes[here].index;
  }

  // Check against the same steps without loads
  struct sums want = {0.0, 0.0, 0.0, 1.0f, 0};
  for (unsigned long s = 0; s < STEPS; s++) {
    step(&want, node_x(s % NODES, hart), node_y(s % NODES));
    if (trail[s] != want.fused) {
      return 2;
    }
  }
  double index_want = 0.0;
  for (unsigned long s = 0; s < INDEX_STEPS; s++) {
    index_want = fmadd_d(node_x(s % NODES, hart), 0.5, index_want);
  }
  if (got.quotient != want.quotient || got.root != want.root || got.single != want.single ||
      got.above != want.above || index_sum != index_want) {
    return 3;
  }
  return here == (first + INDEX_STEPS * STRIDE) % NODES ? 0 : 4;
}
