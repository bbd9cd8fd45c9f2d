// Rakvere-SMT memory image and ELF loader

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rks_model.h"

int rks_mem_init(rks_mem_t *mem, uint64_t base, uint64_t size) {
  mem->base = base;
  mem->size = size;
  mem->bytes = calloc(1, size);
  return mem->bytes != NULL;
}

void rks_mem_free(rks_mem_t *mem) {
  free(mem->bytes);
  mem->bytes = NULL;
}

int rks_mem_ok(const rks_mem_t *mem, uint64_t addr, int bytes) {
  return addr >= mem->base && addr + (uint64_t)bytes <= mem->base + mem->size &&
         addr + (uint64_t)bytes > addr;
}

uint64_t rks_mem_read(const rks_mem_t *mem, uint64_t addr, int bytes) {
  uint64_t value = 0;
  for (int i = bytes - 1; i >= 0; i--) {
    value = (value << 8) | mem->bytes[addr - mem->base + (uint64_t)i];
  }
  return value;
}

void rks_mem_write(rks_mem_t *mem, uint64_t addr, int bytes, uint64_t value) {
  for (int i = 0; i < bytes; i++) {
    mem->bytes[addr - mem->base + (uint64_t)i] = (uint8_t)(value >> (8 * i));
  }
}

int rks_is_clint(uint64_t addr) {
  return (addr >= RKS_CLINT_MSIP && addr < RKS_CLINT_MSIP + 4 * RKS_CLINT_HARTS) ||
         (addr >= RKS_CLINT_MTIMECMP && addr < RKS_CLINT_MTIMECMP + 8 * RKS_CLINT_HARTS);
}

// Little-endian field readers
static uint64_t rd_le(const uint8_t *p, int bytes) {
  uint64_t value = 0;
  for (int i = bytes - 1; i >= 0; i--) {
    value = (value << 8) | p[i];
  }
  return value;
}

int rks_elf_load(const char *path, rks_mem_t *mem, rks_image_t *image) {
  FILE *file = fopen(path, "rb");
  if (!file) {
    fprintf(stderr, "ERROR: cannot open %s\n", path);
    return 0;
  }
  fseek(file, 0, SEEK_END);
  long length = ftell(file);
  fseek(file, 0, SEEK_SET);
  uint8_t *elf = malloc((size_t)length);
  if (!elf || fread(elf, 1, (size_t)length, file) != (size_t)length) {
    fclose(file);
    free(elf);
    fprintf(stderr, "ERROR: cannot read %s\n", path);
    return 0;
  }
  fclose(file);

  // Check the header: 64-bit, little-endian, RISC-V executable
  if (length < 64 || memcmp(elf, "\177ELF", 4) != 0 || elf[4] != 2 || elf[5] != 1 ||
      rd_le(elf + 18, 2) != 243) {
    fprintf(stderr, "ERROR: %s is not a 64-bit RISC-V ELF\n", path);
    free(elf);
    return 0;
  }

  memset(image, 0, sizeof(*image));
  image->entry = rd_le(elf + 24, 8);
  uint64_t phoff = rd_le(elf + 32, 8);
  uint64_t shoff = rd_le(elf + 40, 8);
  unsigned phentsize = (unsigned)rd_le(elf + 54, 2);
  unsigned phnum = (unsigned)rd_le(elf + 56, 2);
  unsigned shentsize = (unsigned)rd_le(elf + 58, 2);
  unsigned shnum = (unsigned)rd_le(elf + 60, 2);

  // Copy loadable segments
  for (unsigned i = 0; i < phnum; i++) {
    const uint8_t *ph = elf + phoff + (uint64_t)i * phentsize;
    if (rd_le(ph, 4) != 1) {
      continue;
    }
    uint64_t offset = rd_le(ph + 8, 8);
    uint64_t paddr = rd_le(ph + 24, 8);
    uint64_t filesz = rd_le(ph + 32, 8);
    uint64_t memsz = rd_le(ph + 40, 8);
    if (memsz == 0) {
      continue;
    }
    if (!rks_mem_ok(mem, paddr, (int)memsz) || offset + filesz > (uint64_t)length) {
      fprintf(stderr, "ERROR: %s segment at 0x%llx outside memory\n", path,
              (unsigned long long)paddr);
      free(elf);
      return 0;
    }
    memcpy(mem->bytes + (paddr - mem->base), elf + offset, filesz);
    memset(mem->bytes + (paddr - mem->base) + filesz, 0, memsz - filesz);
  }

  // Look up the symbols the environment needs
  for (unsigned i = 0; i < shnum; i++) {
    const uint8_t *sh = elf + shoff + (uint64_t)i * shentsize;
    if (rd_le(sh + 4, 4) != 2) {
      continue;
    }
    uint64_t symoff = rd_le(sh + 24, 8);
    uint64_t symsize = rd_le(sh + 32, 8);
    unsigned link = (unsigned)rd_le(sh + 40, 4);
    const uint8_t *strsh = elf + shoff + (uint64_t)link * shentsize;
    const char *strtab = (const char *)(elf + rd_le(strsh + 24, 8));
    for (uint64_t s = 0; s + 24 <= symsize; s += 24) {
      const uint8_t *sym = elf + symoff + s;
      const char *name = strtab + rd_le(sym, 4);
      uint64_t value = rd_le(sym + 8, 8);
      if (strcmp(name, "tohost") == 0) {
        image->tohost = value;
      } else if (strcmp(name, "rks_halt") == 0) {
        image->halt = value;
      } else if (strcmp(name, "__cold_start") == 0) {
        image->cold_start = value;
      } else if (strcmp(name, "__cold_end") == 0) {
        image->cold_end = value;
      }
    }
  }
  free(elf);

  if (image->tohost == 0 || image->halt == 0) {
    fprintf(stderr, "ERROR: %s lacks the tohost or rks_halt symbol\n", path);
    return 0;
  }
  return 1;
}
