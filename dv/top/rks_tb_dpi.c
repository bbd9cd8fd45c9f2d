// Rakvere-SMT testbench DPI glue

#include <stdio.h>
#include <string.h>

#include "rks_fpu.h"
#include "rks_model.h"

#define MAX_THREADS 4
#define MEM_BASE 0x80000000ULL
#define MEM_SIZE 0x400000ULL

// The LSU model's memory and the reference model's own copy
static rks_mem_t lsu_mem;
static rks_mem_t iss_mem;
static int allocated;
static rks_image_t images[MAX_THREADS];
static char elf_paths[MAX_THREADS][512];
static rks_hart_t harts[MAX_THREADS];

void tb_dpi_program(int tid, const char *path) {
  if (tid >= 0 && tid < MAX_THREADS) {
    snprintf(elf_paths[tid], sizeof(elf_paths[tid]), "%s", path);
  }
}

static int load_all(rks_mem_t *mem) {
  memset(mem->bytes, 0, mem->size);
  for (int t = 0; t < MAX_THREADS; t++) {
    if (elf_paths[t][0] && !rks_elf_load(elf_paths[t], mem, &images[t])) {
      return 0;
    }
  }
  return 1;
}

// Load every program into both memories and reset the harts that have one
int tb_dpi_reset(int has_fp) {
  if (!allocated) {
    if (!rks_mem_init(&lsu_mem, MEM_BASE, MEM_SIZE) ||
        !rks_mem_init(&iss_mem, MEM_BASE, MEM_SIZE)) {
      return 0;
    }
    allocated = 1;
  }
  if (!load_all(&lsu_mem) || !load_all(&iss_mem)) {
    return 0;
  }
  for (int t = 0; t < MAX_THREADS; t++) {
    if (elf_paths[t][0]) {
      rks_hart_reset(&harts[t], &iss_mem, &images[t], (uint64_t)t);
      harts[t].has_fp = has_fp;
    }
  }
  return 1;
}

void tb_dpi_image(int tid, long long *entry, long long *halt, long long *cold_start,
                  long long *cold_end) {
  *entry = (long long)images[tid].entry;
  *halt = (long long)images[tid].halt;
  *cold_start = (long long)images[tid].cold_start;
  *cold_end = (long long)images[tid].cold_end;
}

// LSU memory
int tb_dpi_mem_ok(long long addr, int bytes) {
  return rks_mem_ok(&lsu_mem, (uint64_t)addr, bytes);
}

long long tb_dpi_mem_read(long long addr, int bytes) {
  return (long long)rks_mem_read(&lsu_mem, (uint64_t)addr, bytes);
}

void tb_dpi_mem_write(long long addr, int bytes, long long value) {
  rks_mem_write(&lsu_mem, (uint64_t)addr, bytes, (uint64_t)value);
}

int tb_dpi_is_clint(long long addr) {
  return rks_is_clint((uint64_t)addr);
}

// Pack a register specifier as named, valid, class and index from bit 7 down
static int pack_areg(const rks_areg_t *r) {
  return (r->named << 7) | (r->valid << 6) | (r->rclass << 5) | (r->idx & 31);
}

// Fetch from the LSU memory, so that code written by released stores is seen
int tb_dpi_fetch(long long pc, int *rvc, int *insn, int *uclass, int *op, int *word, int *size,
                 int *usign, int *rm, int *src1, int *src2, int *src3, int *dst, int *imm_valid,
                 int *imm, int *exc_valid, int *exc_cause, int *serialize, int *ckpt_req) {
  uint32_t raw;
  rks_uop_t u;
  if (!rks_fetch(&lsu_mem, (uint64_t)pc, &raw)) {
    return 0;
  }
  rks_decode((uint64_t)pc, raw, &u);
  *rvc = u.rvc;
  *insn = (int)u.insn;
  *uclass = u.uclass;
  *op = u.op;
  *word = u.word;
  *size = u.size;
  *usign = u.usign;
  *rm = u.rm;
  *src1 = pack_areg(&u.src1);
  *src2 = pack_areg(&u.src2);
  *src3 = pack_areg(&u.src3);
  *dst = pack_areg(&u.dst);
  *imm_valid = u.imm_valid;
  *imm = (int)u.imm;
  *exc_valid = u.exc_valid;
  *exc_cause = u.exc_cause;
  *serialize = u.serialize;
  *ckpt_req = u.ckpt_req;
  return 1;
}

// Reference model
void tb_dpi_step(int tid, long long *pc, int *insn, int *uclass, int *trap, long long *cause,
                 int *rd, long long *rd_value, int *rd_volatile, int *store,
                 long long *store_addr, int *store_size, long long *store_data, int *done,
                 long long *tohost_value, int *frd_valid, int *frd, long long *frd_value,
                 int *fflags, int *fp_op, int *fp_rm) {
  rks_step_t s;
  rks_hart_step(&harts[tid], &s);
  *pc = (long long)s.pc;
  *insn = (int)s.insn;
  *uclass = s.uclass;
  *trap = s.trap;
  *cause = (long long)s.cause;
  *rd = s.rd;
  *rd_value = (long long)s.rd_value;
  *rd_volatile = s.rd_volatile;
  *store = s.store;
  *store_addr = (long long)s.store_addr;
  *store_size = s.store_size;
  *store_data = (long long)s.store_data;
  *done = s.done;
  *tohost_value = (long long)s.tohost_value;
  *frd_valid = s.frd_valid;
  *frd = s.frd;
  *frd_value = (long long)s.frd_value;
  *fflags = s.fflags;
  *fp_op = s.fp_op;
  *fp_rm = s.fp_rm;
}

long long tb_dpi_pc(int tid) {
  return (long long)harts[tid].pc;
}

int tb_dpi_irq_enabled(int tid, int code) {
  return rks_hart_irq_enabled(&harts[tid], code);
}

void tb_dpi_interrupt(int tid, int code) {
  rks_step_t s;
  rks_hart_interrupt(&harts[tid], code, &s);
}

int tb_dpi_fpu_uses_rm(int op) {
  return rks_fpu_uses_rm(op);
}

// Take a value the model cannot know (counters, mip) from the block
void tb_dpi_set_x(int tid, int rd, long long value) {
  harts[tid].x[rd] = (uint64_t)value;
}
