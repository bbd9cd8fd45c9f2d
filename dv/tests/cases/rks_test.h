// Rakvere-SMT test program helpers

#ifndef RKS_TEST_H
#define RKS_TEST_H

#include <stdint.h>

// Software interrupt and timer compare of each hart, at the core-local
// interruptor addresses that Spike uses. The testbench decodes the same
// addresses. Programs only store to them.
#define RKS_MSIP(hart)     ((volatile uint32_t *)(0x02000000UL + 4 * (hart)))
#define RKS_MTIMECMP(hart) ((volatile uint64_t *)(0x02004000UL + 8 * (hart)))

#define read_csr(reg) ({ uint64_t v_; __asm__ volatile ("csrr %0, " #reg : "=r"(v_)); v_; })
#define write_csr(reg, val) __asm__ volatile ("csrw " #reg ", %0" :: "rK"((uint64_t)(val)))
#define set_csr(reg, bit) __asm__ volatile ("csrs " #reg ", %0" :: "rK"((uint64_t)(bit)))
#define clear_csr(reg, bit) __asm__ volatile ("csrc " #reg ", %0" :: "rK"((uint64_t)(bit)))

#define MSTATUS_MIE 0x8UL
#define MIE_MSIE    0x8UL
#define MIE_MTIE    0x80UL
#define MIE_MEIE    0x800UL

#endif
