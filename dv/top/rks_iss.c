// Rakvere-SMT hart model

#include <string.h>

#include "rks_fpu.h"
#include "rks_model.h"

#define MSTATUS_MIE  (1ULL << 3)
#define MSTATUS_MPIE (1ULL << 7)
#define MSTATUS_MPP  (3ULL << 11)
#define MSTATUS_FS   (3ULL << 13)
#define MSTATUS_SD   (1ULL << 63)
#define MISA_RV64IMAC 0x8000000000001105ULL
#define MISA_RV64IMAFDC 0x800000000000112DULL
#define FS_OFF 0
#define FS_DIRTY 3

uint64_t rks_sext(uint64_t value, int width) {
  if (width >= 64) {
    return value;
  }
  uint64_t m = 1ULL << (width - 1);
  value &= (1ULL << width) - 1;
  return (value ^ m) - m;
}

void rks_hart_reset(rks_hart_t *hart, rks_mem_t *mem, const rks_image_t *image,
                    uint64_t hartid) {
  memset(hart, 0, sizeof(*hart));
  hart->mem = mem;
  hart->image = image;
  hart->hartid = hartid;
  hart->pc = image->entry;
  hart->mtimecmp = ~0ULL;
  hart->has_fp = 1;
}

static uint64_t mstatus(const rks_hart_t *h) {
  uint64_t fs = (uint64_t)h->fs << 13;
  return MSTATUS_MPP | (h->fs == FS_DIRTY ? MSTATUS_SD : 0) | fs |
         (h->mpie_bit ? MSTATUS_MPIE : 0) | (h->mie_bit ? MSTATUS_MIE : 0);
}

static int fp_csr(unsigned addr) {
  return addr == CSR_FFLAGS || addr == CSR_FRM || addr == CSR_FCSR;
}

static void take_trap(rks_hart_t *h, uint64_t cause, uint64_t tval, rks_step_t *s) {
  s->trap = 1;
  s->cause = cause;
  s->tval = tval;
  h->mepc = h->pc;
  h->mcause = cause;
  h->mtval = tval;
  h->mpie_bit = h->mie_bit;
  h->mie_bit = 0;
  h->pc = h->mtvec;
}

int rks_hart_irq_enabled(const rks_hart_t *hart, int cause) {
  return hart->mie_bit && ((hart->mie >> cause) & 1);
}

void rks_hart_interrupt(rks_hart_t *hart, int cause, rks_step_t *step) {
  memset(step, 0, sizeof(*step));
  step->pc = hart->pc;
  step->uclass = -1;
  take_trap(hart, (1ULL << 63) | (uint64_t)cause, 0, step);
}

// CSR file: returns 0 for an illegal access
static int csr_read(rks_hart_t *h, unsigned addr, uint64_t *value, int *vol) {
  *vol = 0;
  if (fp_csr(addr) && (!h->has_fp || h->fs == FS_OFF)) {
    return 0;
  }
  switch (addr) {
    case CSR_FFLAGS: *value = (uint64_t)h->fflags; return 1;
    case CSR_FRM: *value = (uint64_t)h->frm; return 1;
    case CSR_FCSR: *value = (uint64_t)((h->frm << 5) | h->fflags); return 1;
    case CSR_MSTATUS: *value = mstatus(h); return 1;
    case CSR_MISA: *value = h->has_fp ? MISA_RV64IMAFDC : MISA_RV64IMAC; return 1;
    case CSR_MIE: *value = h->mie; return 1;
    case CSR_MTVEC: *value = h->mtvec; return 1;
    case CSR_MSCRATCH: *value = h->mscratch; return 1;
    case CSR_MEPC: *value = h->mepc; return 1;
    case CSR_MCAUSE: *value = h->mcause; return 1;
    case CSR_MTVAL: *value = h->mtval; return 1;
    case CSR_MHARTID: *value = h->hartid; return 1;
    case CSR_MIP:
    case CSR_MCYCLE:
    case CSR_MINSTRET:
    case CSR_CYCLE:
    case CSR_INSTRET:
      *value = 0;
      *vol = 1;
      return 1;
    default:
      return 0;
  }
}

int rks_hart_csr(rks_hart_t *hart, unsigned addr, uint64_t *value) {
  int vol;
  return csr_read(hart, addr, value, &vol) && !vol;
}

static int csr_write(rks_hart_t *h, unsigned addr, uint64_t value) {
  if ((addr >> 10) == 3) {
    return 0;
  }
  switch (addr) {
    case CSR_FFLAGS:
      h->fflags = (int)(value & 0x1f);
      h->fs = FS_DIRTY;
      return 1;
    case CSR_FRM:
      h->frm = (int)(value & 7);
      h->fs = FS_DIRTY;
      return 1;
    case CSR_FCSR:
      h->fflags = (int)(value & 0x1f);
      h->frm = (int)((value >> 5) & 7);
      h->fs = FS_DIRTY;
      return 1;
    case CSR_MSTATUS:
      h->mie_bit = (value & MSTATUS_MIE) != 0;
      h->mpie_bit = (value & MSTATUS_MPIE) != 0;
      if (h->has_fp) {
        h->fs = (int)((value & MSTATUS_FS) >> 13);
      }
      return 1;
    case CSR_MISA: return 1;
    case CSR_MIE: h->mie = value & 0x888; return 1;
    case CSR_MTVEC: h->mtvec = value & ~3ULL; return 1;
    case CSR_MSCRATCH: h->mscratch = value; return 1;
    case CSR_MEPC: h->mepc = value & ~1ULL; return 1;
    case CSR_MCAUSE: h->mcause = value; return 1;
    case CSR_MTVAL: h->mtval = value; return 1;
    case CSR_MIP: return 1;
    case CSR_MCYCLE:
    case CSR_MINSTRET:
      return 1;
    default:
      return 0;
  }
}

static uint64_t mulhu(uint64_t a, uint64_t b) {
  return (uint64_t)(((unsigned __int128)a * b) >> 64);
}

static uint64_t mulh(int64_t a, int64_t b) {
  return (uint64_t)(((__int128)a * b) >> 64);
}

static uint64_t mulhsu(int64_t a, uint64_t b) {
  return (uint64_t)(((__int128)a * (__int128)(unsigned __int128)b) >> 64);
}

static uint64_t alu(int op, int word, uint64_t a, uint64_t b, uint64_t pc) {
  uint64_t r;
  int sh = (int)(b & (word ? 31 : 63));
  switch (op) {
    case ALU_ADD: r = a + b; break;
    case ALU_SUB: r = a - b; break;
    case ALU_SLL: r = a << sh; break;
    case ALU_SLT: r = (int64_t)a < (int64_t)b; break;
    case ALU_SLTU: r = a < b; break;
    case ALU_XOR: r = a ^ b; break;
    case ALU_SRL: r = word ? (uint64_t)((uint32_t)a >> sh) : a >> sh; break;
    case ALU_SRA: r = word ? (uint64_t)(int64_t)((int32_t)a >> sh)
                           : (uint64_t)((int64_t)a >> sh); break;
    case ALU_OR: r = a | b; break;
    case ALU_AND: r = a & b; break;
    case ALU_LUI: r = b; break;
    case ALU_AUIPC: r = pc + b; break;
    default: r = 0; break;
  }
  return word ? rks_sext(r, 32) : r;
}

static uint64_t divide(int op, int word, uint64_t a, uint64_t b) {
  if (word) {
    int32_t sa = (int32_t)a, sb = (int32_t)b;
    uint32_t ua = (uint32_t)a, ub = (uint32_t)b;
    int32_t r;
    switch (op) {
      case DIV_DIV:
        r = sb == 0 ? -1 : (sa == INT32_MIN && sb == -1) ? sa : sa / sb;
        break;
      case DIV_DIVU: r = (int32_t)(ub == 0 ? 0xffffffffu : ua / ub); break;
      case DIV_REM:
        r = sb == 0 ? sa : (sa == INT32_MIN && sb == -1) ? 0 : sa % sb;
        break;
      default: r = (int32_t)(ub == 0 ? ua : ua % ub); break;
    }
    return (uint64_t)(int64_t)r;
  }
  int64_t sa = (int64_t)a, sb = (int64_t)b;
  switch (op) {
    case DIV_DIV:
      return sb == 0 ? ~0ULL : (sa == INT64_MIN && sb == -1) ? a : (uint64_t)(sa / sb);
    case DIV_DIVU: return b == 0 ? ~0ULL : a / b;
    case DIV_REM:
      return sb == 0 ? a : (sa == INT64_MIN && sb == -1) ? 0 : (uint64_t)(sa % sb);
    default: return b == 0 ? a : a % b;
  }
}

static uint64_t amo_alu(int op, int size, uint64_t mem, uint64_t src) {
  int bits = size == MEM_W ? 32 : 64;
  uint64_t a = rks_sext(mem, bits), b = rks_sext(src, bits);
  uint64_t ua = bits == 32 ? (uint32_t)mem : mem, ub = bits == 32 ? (uint32_t)src : src;
  switch (op) {
    case AMO_SWAP: return src;
    case AMO_ADD: return mem + src;
    case AMO_XOR: return mem ^ src;
    case AMO_AND: return mem & src;
    case AMO_OR: return mem | src;
    case AMO_MIN: return (int64_t)a < (int64_t)b ? mem : src;
    case AMO_MAX: return (int64_t)a > (int64_t)b ? mem : src;
    case AMO_MINU: return ua < ub ? mem : src;
    default: return ua > ub ? mem : src;
  }
}

// Store into memory or the core-local interruptor
static void store(rks_hart_t *h, uint64_t addr, int bytes, uint64_t value) {
  if (rks_is_clint(addr)) {
    if (addr == RKS_CLINT_MSIP + 4 * h->hartid) {
      h->msip = value & 1;
    } else if (addr == RKS_CLINT_MTIMECMP + 8 * h->hartid) {
      h->mtimecmp = value;
    }
    return;
  }
  rks_mem_write(h->mem, addr, bytes, value);
}

static int load_ok(const rks_hart_t *h, uint64_t addr, int bytes) {
  return rks_mem_ok(h->mem, addr, bytes);
}

static int store_ok(const rks_hart_t *h, uint64_t addr, int bytes) {
  return rks_mem_ok(h->mem, addr, bytes) ||
         (rks_is_clint(addr) && rks_is_clint(addr + (uint64_t)bytes - 1));
}

static uint64_t read_reg(const rks_hart_t *h, const rks_areg_t *r) {
  if (!r->valid) {
    return 0;
  }
  return r->rclass == RC_FP ? h->f[r->idx] : h->x[r->idx];
}

void rks_hart_step(rks_hart_t *h, rks_step_t *s) {
  rks_uop_t u;
  uint32_t raw;

  memset(s, 0, sizeof(*s));
  s->pc = h->pc;

  // Fetch and decode
  if (!rks_fetch(h->mem, h->pc, &raw)) {
    s->uclass = -1;
    take_trap(h, EXC_INSN_ACCESS, h->pc, s);
    return;
  }
  rks_decode(h->pc, raw, &u);
  s->insn = u.insn;
  s->uclass = u.uclass;
  if (u.exc_valid) {
    take_trap(h, (uint64_t)u.exc_cause, u.exc_cause == EXC_ILLEGAL_INSN ? u.insn : h->pc, s);
    return;
  }

  // FP instructions need F and D and mstatus.FS on, and a valid rounding mode if they round
  int fp_class = u.uclass == UC_FP_FMA || u.uclass == UC_FP_MISC || u.uclass == UC_FP_DIV;
  int fp = fp_class || (u.src1.valid && u.src1.rclass == RC_FP) ||
           (u.src2.valid && u.src2.rclass == RC_FP) || (u.dst.valid && u.dst.rclass == RC_FP);
  int rm = u.rm == RM_DYN ? h->frm : u.rm;
  if (fp && (!h->has_fp || h->fs == FS_OFF ||
             (fp_class && rks_fpu_uses_rm(u.op) && rm > RM_RMM))) {
    take_trap(h, EXC_ILLEGAL_INSN, u.insn, s);
    return;
  }

  uint64_t len = u.rvc ? 2 : 4;
  uint64_t a = read_reg(h, &u.src1);
  uint64_t b = read_reg(h, &u.src2);
  uint64_t c = read_reg(h, &u.src3);
  uint64_t imm = rks_sext(u.imm, 32);
  uint64_t next = h->pc + len;
  uint64_t result = 0;
  int write = u.dst.valid;
  int bytes = 1 << u.size;

  switch (u.uclass) {
    case UC_ALU:
      result = alu(u.op, u.word, a, u.imm_valid ? imm : b, h->pc);
      break;

    case UC_BRANCH: {
      int taken;
      switch (u.op) {
        case BR_EQ: taken = a == b; break;
        case BR_NE: taken = a != b; break;
        case BR_LT: taken = (int64_t)a < (int64_t)b; break;
        case BR_GE: taken = (int64_t)a >= (int64_t)b; break;
        case BR_LTU: taken = a < b; break;
        default: taken = a >= b; break;
      }
      if (taken) {
        next = h->pc + imm;
      }
      break;
    }

    case UC_JAL:
      result = h->pc + len;
      next = h->pc + imm;
      break;

    case UC_JALR:
      result = h->pc + len;
      next = (a + imm) & ~1ULL;
      break;

    case UC_MUL: {
      uint64_t r;
      switch (u.op) {
        case MUL_MUL: r = a * b; break;
        case MUL_MULH: r = mulh((int64_t)a, (int64_t)b); break;
        case MUL_MULHSU: r = mulhsu((int64_t)a, b); break;
        default: r = mulhu(a, b); break;
      }
      result = u.word ? rks_sext(r, 32) : r;
      break;
    }

    case UC_DIV:
      result = divide(u.op, u.word, a, b);
      break;

    case UC_LOAD: {
      uint64_t addr = a + imm;
      if (addr & (uint64_t)(bytes - 1)) {
        take_trap(h, EXC_LOAD_MISALIGNED, addr, s);
        return;
      }
      if (!load_ok(h, addr, bytes)) {
        take_trap(h, EXC_LOAD_ACCESS, addr, s);
        return;
      }
      result = rks_mem_read(h->mem, addr, bytes);
      if (u.dst.rclass == RC_FP) {
        result = bytes == 8 ? result : (result | RKS_F32_BOX);
      } else if (!u.usign) {
        result = rks_sext(result, 8 * bytes);
      }
      break;
    }

    case UC_STORE: {
      uint64_t addr = a + imm;
      if (addr & (uint64_t)(bytes - 1)) {
        take_trap(h, EXC_STORE_MISALIGNED, addr, s);
        return;
      }
      if (!store_ok(h, addr, bytes)) {
        take_trap(h, EXC_STORE_ACCESS, addr, s);
        return;
      }
      uint64_t data = bytes == 8 ? b : b & ((1ULL << (8 * bytes)) - 1);
      store(h, addr, bytes, data);
      s->store = 1;
      s->store_addr = addr;
      s->store_size = u.size;
      s->store_data = data;
      if (addr == h->image->tohost) {
        s->done = 1;
        s->tohost_value = data;
        h->done = 1;
      }
      break;
    }

    case UC_AMO: {
      uint64_t addr = a;
      if (addr & (uint64_t)(bytes - 1)) {
        take_trap(h, u.op == AMO_LR ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED, addr, s);
        return;
      }
      if (!rks_mem_ok(h->mem, addr, bytes)) {
        take_trap(h, u.op == AMO_LR ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS, addr, s);
        return;
      }
      uint64_t old = rks_mem_read(h->mem, addr, bytes);
      if (u.op == AMO_LR) {
        result = rks_sext(old, 8 * bytes);
        h->reservation_valid = 1;
        h->reservation_addr = addr;
      } else if (u.op == AMO_SC) {
        if (h->reservation_valid && h->reservation_addr == addr) {
          rks_mem_write(h->mem, addr, bytes, b);
          result = 0;
        } else {
          result = 1;
        }
        h->reservation_valid = 0;
      } else {
        rks_mem_write(h->mem, addr, bytes, amo_alu(u.op, u.size, old, b));
        result = rks_sext(old, 8 * bytes);
      }
      break;
    }

    case UC_CSR: {
      unsigned addr = u.imm & 0xfff;
      uint64_t operand = u.imm_valid ? (uint64_t)((u.imm >> 12) & 0x1f) : a;
      int src_zero = u.imm_valid ? ((u.imm >> 12) & 0x1f) == 0 : u.src1.valid == 0;
      int writes = u.op == CSR_RW || !src_zero;
      uint64_t old = 0;
      int vol = 0;
      if (!csr_read(h, addr, &old, &vol)) {
        take_trap(h, EXC_ILLEGAL_INSN, u.insn, s);
        return;
      }
      if (writes) {
        uint64_t value = u.op == CSR_RW ? operand : u.op == CSR_RS ? old | operand : old & ~operand;
        if (!csr_write(h, addr, value)) {
          take_trap(h, EXC_ILLEGAL_INSN, u.insn, s);
          return;
        }
      }
      result = old;
      s->rd_volatile = vol;
      break;
    }

    case UC_SYSTEM:
      switch (u.op) {
        case SYS_ECALL:
          take_trap(h, EXC_ECALL_M, 0, s);
          return;
        case SYS_EBREAK:
          take_trap(h, EXC_BREAKPOINT, h->pc, s);
          return;
        case SYS_MRET:
          next = h->mepc;
          h->mie_bit = h->mpie_bit;
          h->mpie_bit = 1;
          break;
        default:
          break;
      }
      break;

    case UC_FP_FMA:
    case UC_FP_MISC:
    case UC_FP_DIV:
      s->fflags = rks_fpu(u.op, u.word, rm, u.size == MEM_W, u.usign, a, b, c, &result);
      s->fp_op = u.op;
      s->fp_rm = rm;
      break;

    default:
      break;
  }

  // Flags accrue and FP writes dirty the FP state
  if (s->fflags) {
    h->fflags |= s->fflags;
    h->fs = FS_DIRTY;
  }
  if (write && u.dst.rclass == RC_FP) {
    h->f[u.dst.idx] = result;
    h->fs = FS_DIRTY;
    s->frd_valid = 1;
    s->frd = u.dst.idx;
    s->frd_value = result;
  } else if (write) {
    h->x[u.dst.idx] = result;
    s->rd = u.dst.idx;
    s->rd_value = result;
  }
  h->x[0] = 0;
  h->pc = next;
}
