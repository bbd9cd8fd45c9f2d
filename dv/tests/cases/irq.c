// Timer and software interrupts across mret and CSR writes

#include "rks_test.h"

#define TICKS 6
#define SOFT 2

static volatile long ticks;
static volatile long soft;
static volatile long calls;
static long hart_id;

void __attribute__((interrupt("machine"), aligned(4))) trap_entry(void) {
  unsigned long cause = read_csr(mcause);

  if (cause == ((1UL << 63) | 7)) {
    long t = ticks + 1;
    ticks = t;
    *RKS_MTIMECMP(hart_id) = (t < TICKS) ? (unsigned long)(4 + 3 * t) : ~0UL;
  } else if (cause == ((1UL << 63) | 3)) {
    soft = soft + 1;
    *RKS_MSIP(hart_id) = 0;
  } else if (cause == 11) {
    calls = calls + 1;
    write_csr(mepc, read_csr(mepc) + 4);
  } else {
    write_csr(mscratch, cause);
    *(volatile unsigned long *)0 = 0;
  }
}

int main(long hart) {
  long work = hart;

  hart_id = hart;

  *RKS_MTIMECMP(hart_id) = 4;
  write_csr(mie, MIE_MTIE | MIE_MSIE);
  set_csr(mstatus, MSTATUS_MIE);

  // Keep writing CSRs and returning from traps while interrupts are pending
  for (long i = 0; ticks < TICKS || soft < SOFT; i++) {
    write_csr(mscratch, i);
    work = work * 3 + i;
    set_csr(mstatus, MSTATUS_MIE);
    if ((i & 15) == 0) {
      __asm__ volatile ("ecall");
    }
    if ((i & 63) == 5) {
      *RKS_MSIP(hart_id) = 1;
    }
    if (i > 100000) {
      return 2;
    }
  }

  clear_csr(mstatus, MSTATUS_MIE);
  return (work == 0 && calls == 0) ? 1 : 0;
}
