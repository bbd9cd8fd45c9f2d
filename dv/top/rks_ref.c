// Rakvere-SMT reference model against a Spike trace

#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rks_model.h"

#define MEM_BASE 0x80000000ULL
#define MEM_SIZE 0x400000ULL

static void usage(void) {
  fprintf(stderr, "usage: rks_ref ELF HARTID SPIKE_EVENTS [nofp]\n");
  exit(2);
}

static int fail(long line, const char *what, uint64_t expected, uint64_t seen) {
  printf("FAIL: event %ld: %s: Spike 0x%016" PRIx64 ", model 0x%016" PRIx64 "\n",
         line, what, expected, seen);
  return 1;
}

int main(int argc, char **argv) {
  rks_mem_t mem;
  rks_image_t image;
  rks_hart_t hart;
  rks_step_t step;
  char buf[512];
  long line = 0, retired = 0, traps = 0;

  if (argc != 4 && !(argc == 5 && strcmp(argv[4], "nofp") == 0)) {
    usage();
  }
  if (!rks_mem_init(&mem, MEM_BASE, MEM_SIZE) || !rks_elf_load(argv[1], &mem, &image)) {
    return 1;
  }
  rks_hart_reset(&hart, &mem, &image, strtoull(argv[2], NULL, 0));
  hart.has_fp = argc == 4;

  FILE *events = fopen(argv[3], "r");
  if (!events) {
    printf("FAIL: cannot open %s\n", argv[3]);
    return 1;
  }

  // Step the model along the Spike events
  while (fgets(buf, sizeof(buf), events)) {
    char kind[16];
    uint64_t f[8] = {0};
    int n;
    line++;
    n = sscanf(buf,
               "%15s %" SCNx64 " %" SCNx64 " %" SCNx64 " %" SCNx64 " %" SCNx64 " %" SCNx64
               " %" SCNx64 " %" SCNx64,
               kind, &f[0], &f[1], &f[2], &f[3], &f[4], &f[5], &f[6], &f[7]);
    if (n < 2) {
      printf("FAIL: event %ld: unparsed line: %s", line, buf);
      return 1;
    }

    // CSR written by the previous instruction
    if (strcmp(kind, "csr") == 0) {
      uint64_t value = 0;
      if (!rks_hart_csr(&hart, (unsigned)f[0], &value) || value != f[1]) {
        char what[32];
        snprintf(what, sizeof(what), "CSR 0x%03x", (unsigned)f[0]);
        return fail(line, what, f[1], value);
      }
      continue;
    }

    if (strcmp(kind, "irq") == 0) {
      int cause = (int)f[0];
      if (hart.pc != f[1]) {
        return fail(line, "interrupt epc", f[1], hart.pc);
      }
      if (!rks_hart_irq_enabled(&hart, cause)) {
        return fail(line, "interrupt taken while disabled", (uint64_t)cause, 0);
      }
      if ((cause == IRQ_SOFTWARE_M && !hart.msip) ||
          (cause == IRQ_TIMER_M && hart.mtimecmp == ~0ULL) || cause == IRQ_EXTERNAL_M) {
        return fail(line, "interrupt taken while not pending", (uint64_t)cause, 0);
      }
      rks_hart_interrupt(&hart, cause, &step);
      traps++;
      continue;
    }

    rks_hart_step(&hart, &step);

    if (strcmp(kind, "exc") == 0) {
      if (!step.trap) {
        return fail(line, "exception expected at pc", f[1], step.pc);
      }
      if (step.pc != f[1]) {
        return fail(line, "exception pc", f[1], step.pc);
      }
      if (step.cause != f[0]) {
        return fail(line, "exception cause", f[0], step.cause);
      }
      if (n >= 4 && step.tval != f[2]) {
        return fail(line, "exception tval", f[2], step.tval);
      }
      traps++;
      continue;
    }

    if (strcmp(kind, "ret") != 0) {
      printf("FAIL: event %ld: unknown event %s\n", line, kind);
      return 1;
    }

    // Retired instruction: ret PC INSN RD VALUE STORE_ADDR STORE_DATA
    if (step.trap) {
      return fail(line, "model trapped, cause", f[0], step.cause);
    }
    if (step.pc != f[0]) {
      return fail(line, "pc", f[0], step.pc);
    }
    if (step.insn != (uint32_t)f[1]) {
      return fail(line, "instruction", f[1], step.insn);
    }
    if ((uint64_t)step.rd != f[2]) {
      return fail(line, "destination register", f[2], (uint64_t)step.rd);
    }
    if (step.rd != 0) {
      if (step.rd_volatile) {
        hart.x[step.rd] = f[3];
      } else if (step.rd_value != f[3]) {
        return fail(line, "destination value", f[3], step.rd_value);
      }
    }
    // FP destination: its number plus one, or 0
    if ((uint64_t)(step.frd_valid ? step.frd + 1 : 0) != f[6]) {
      return fail(line, "FP destination register plus one", f[6],
                  (uint64_t)(step.frd_valid ? step.frd + 1 : 0));
    }
    if (step.frd_valid && step.frd_value != f[7]) {
      return fail(line, "FP destination value", f[7], step.frd_value);
    }
    // AMO memory effects are checked through later loads
    if (step.uclass == UC_AMO) {
      f[4] = step.store ? step.store_addr : 0;
      f[5] = step.store_data;
    }
    if (step.store != (f[4] != 0)) {
      return fail(line, "store", f[4], step.store ? step.store_addr : 0);
    }
    if (step.store && (step.store_addr != f[4] || step.store_data != f[5])) {
      return fail(line, step.store_addr != f[4] ? "store address" : "store data",
                  step.store_addr != f[4] ? f[4] : f[5],
                  step.store_addr != f[4] ? step.store_addr : step.store_data);
    }
    retired++;
    if (step.done) {
      break;
    }
  }
  fclose(events);

  if (!hart.done) {
    printf("FAIL: Spike trace ended after %ld events before the program wrote tohost\n", line);
    return 1;
  }
  printf("PASS: %ld instructions and %ld traps match Spike, tohost 0x%" PRIx64 "\n",
         retired, traps, step.tohost_value);
  rks_mem_free(&mem);
  return 0;
}
