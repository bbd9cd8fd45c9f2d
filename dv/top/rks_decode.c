// Rakvere-SMT uop decoder

#include <string.h>

#include "rks_fpu.h"
#include "rks_model.h"

// Instruction encoders for compressed expansion
static uint32_t enc_r(uint32_t opc, uint32_t rd, uint32_t f3, uint32_t rs1,
                      uint32_t rs2, uint32_t f7) {
  return (f7 << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | opc;
}

static uint32_t enc_i(uint32_t opc, uint32_t rd, uint32_t f3, uint32_t rs1,
                      int32_t imm) {
  return ((uint32_t)(imm & 0xfff) << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | opc;
}

static uint32_t enc_s(uint32_t opc, uint32_t f3, uint32_t rs1, uint32_t rs2,
                      int32_t imm) {
  uint32_t u = (uint32_t)imm;
  return (((u >> 5) & 0x7f) << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) |
         ((u & 0x1f) << 7) | opc;
}

static uint32_t enc_b(uint32_t f3, uint32_t rs1, uint32_t rs2, int32_t imm) {
  uint32_t u = (uint32_t)imm;
  return (((u >> 12) & 1) << 31) | (((u >> 5) & 0x3f) << 25) | (rs2 << 20) |
         (rs1 << 15) | (f3 << 12) | (((u >> 1) & 0xf) << 8) |
         (((u >> 11) & 1) << 7) | 0x63;
}

static uint32_t enc_j(uint32_t rd, int32_t imm) {
  uint32_t u = (uint32_t)imm;
  return (((u >> 20) & 1) << 31) | (((u >> 1) & 0x3ff) << 21) |
         (((u >> 11) & 1) << 20) | (((u >> 12) & 0xff) << 12) | (rd << 7) | 0x6f;
}

static uint32_t enc_u(uint32_t opc, uint32_t rd, int32_t imm) {
  return ((uint32_t)imm & 0xfffff000u) | (rd << 7) | opc;
}

static uint32_t bits(uint32_t value, int hi, int lo) {
  return (value >> lo) & ((1u << (hi - lo + 1)) - 1);
}

static int32_t sext32(uint32_t value, int width) {
  uint32_t m = 1u << (width - 1);
  value &= (width == 32) ? 0xffffffffu : ((1u << width) - 1);
  return (int32_t)((value ^ m) - m);
}

// Expand a 16-bit instruction, or return 0 when it is illegal
static uint32_t expand_rvc(uint32_t c) {
  uint32_t op = c & 3;
  uint32_t f3 = bits(c, 15, 13);
  uint32_t rd = bits(c, 11, 7);
  uint32_t rs2 = bits(c, 6, 2);
  uint32_t rdp = 8 + bits(c, 4, 2);
  uint32_t rs1p = 8 + bits(c, 9, 7);
  int32_t imm6 = sext32((bits(c, 12, 12) << 5) | bits(c, 6, 2), 6);

  if (c == 0) {
    return 0;
  }

  // Quadrant 0
  if (op == 0) {
    switch (f3) {
      case 0: {
        uint32_t nz = (bits(c, 12, 11) << 4) | (bits(c, 10, 7) << 6) |
                      (bits(c, 6, 6) << 2) | (bits(c, 5, 5) << 3);
        return nz ? enc_i(0x13, rdp, 0, 2, (int32_t)nz) : 0;
      }
      case 1:
        return enc_i(0x07, rdp, 3, rs1p, (int32_t)((bits(c, 12, 10) << 3) | (bits(c, 6, 5) << 6)));
      case 2:
        return enc_i(0x03, rdp, 2, rs1p,
                     (int32_t)((bits(c, 12, 10) << 3) | (bits(c, 6, 6) << 2) | (bits(c, 5, 5) << 6)));
      case 3:
        return enc_i(0x03, rdp, 3, rs1p, (int32_t)((bits(c, 12, 10) << 3) | (bits(c, 6, 5) << 6)));
      case 5:
        return enc_s(0x27, 3, rs1p, rdp, (int32_t)((bits(c, 12, 10) << 3) | (bits(c, 6, 5) << 6)));
      case 6:
        return enc_s(0x23, 2, rs1p, rdp,
                     (int32_t)((bits(c, 12, 10) << 3) | (bits(c, 6, 6) << 2) | (bits(c, 5, 5) << 6)));
      case 7:
        return enc_s(0x23, 3, rs1p, rdp, (int32_t)((bits(c, 12, 10) << 3) | (bits(c, 6, 5) << 6)));
      default:
        return 0;
    }
  }

  // Quadrant 1
  if (op == 1) {
    switch (f3) {
      case 0:
        return enc_i(0x13, rd, 0, rd, imm6);
      case 1:
        return rd ? enc_i(0x1b, rd, 0, rd, imm6) : 0;
      case 2:
        return enc_i(0x13, rd, 0, 0, imm6);
      case 3:
        if (rd == 2) {
          int32_t nz = sext32((bits(c, 12, 12) << 9) | (bits(c, 6, 6) << 4) |
                              (bits(c, 5, 5) << 6) | (bits(c, 4, 3) << 7) |
                              (bits(c, 2, 2) << 5), 10);
          return nz ? enc_i(0x13, 2, 0, 2, nz) : 0;
        } else {
          int32_t nz = sext32((bits(c, 12, 12) << 17) | (bits(c, 6, 2) << 12), 18);
          return nz ? enc_u(0x37, rd, nz) : 0;
        }
      case 4: {
        uint32_t f2 = bits(c, 11, 10);
        uint32_t shamt = (bits(c, 12, 12) << 5) | bits(c, 6, 2);
        if (f2 == 0) {
          return enc_i(0x13, rs1p, 5, rs1p, (int32_t)shamt);
        }
        if (f2 == 1) {
          return enc_i(0x13, rs1p, 5, rs1p, (int32_t)(shamt | 0x400));
        }
        if (f2 == 2) {
          return enc_i(0x13, rs1p, 7, rs1p, imm6);
        }
        if (bits(c, 12, 12) == 0) {
          static const uint32_t f3s[4] = {0, 4, 6, 7};
          uint32_t sel = bits(c, 6, 5);
          return enc_r(0x33, rs1p, f3s[sel], rs1p, rdp, sel == 0 ? 0x20 : 0);
        }
        switch (bits(c, 6, 5)) {
          case 0:
            return enc_r(0x3b, rs1p, 0, rs1p, rdp, 0x20);
          case 1:
            return enc_r(0x3b, rs1p, 0, rs1p, rdp, 0);
          default:
            return 0;
        }
      }
      case 5: {
        int32_t off = sext32((bits(c, 12, 12) << 11) | (bits(c, 11, 11) << 4) |
                             (bits(c, 10, 9) << 8) | (bits(c, 8, 8) << 10) |
                             (bits(c, 7, 7) << 6) | (bits(c, 6, 6) << 7) |
                             (bits(c, 5, 3) << 1) | (bits(c, 2, 2) << 5), 12);
        return enc_j(0, off);
      }
      case 6:
      case 7: {
        int32_t off = sext32((bits(c, 12, 12) << 8) | (bits(c, 11, 10) << 3) |
                             (bits(c, 6, 5) << 6) | (bits(c, 4, 3) << 1) |
                             (bits(c, 2, 2) << 5), 9);
        return enc_b(f3 == 6 ? 0 : 1, rs1p, 0, off);
      }
      default:
        return 0;
    }
  }

  // Quadrant 2
  if (op == 2) {
    switch (f3) {
      case 0:
        return enc_i(0x13, rd, 1, rd, (int32_t)((bits(c, 12, 12) << 5) | bits(c, 6, 2)));
      case 1:
        return enc_i(0x07, rd, 3, 2,
                     (int32_t)((bits(c, 12, 12) << 5) | (bits(c, 6, 5) << 3) | (bits(c, 4, 2) << 6)));
      case 2:
        return rd ? enc_i(0x03, rd, 2, 2,
                          (int32_t)((bits(c, 12, 12) << 5) | (bits(c, 6, 4) << 2) | (bits(c, 3, 2) << 6)))
                  : 0;
      case 3:
        return rd ? enc_i(0x03, rd, 3, 2,
                          (int32_t)((bits(c, 12, 12) << 5) | (bits(c, 6, 5) << 3) | (bits(c, 4, 2) << 6)))
                  : 0;
      case 4:
        if (bits(c, 12, 12) == 0) {
          if (rs2 == 0) {
            return rd ? enc_i(0x67, 0, 0, rd, 0) : 0;
          }
          return enc_r(0x33, rd, 0, 0, rs2, 0);
        }
        if (rd == 0 && rs2 == 0) {
          return 0x00100073;
        }
        if (rs2 == 0) {
          return enc_i(0x67, 1, 0, rd, 0);
        }
        return enc_r(0x33, rd, 0, rd, rs2, 0);
      case 5:
        return enc_s(0x27, 3, 2, rs2, (int32_t)((bits(c, 12, 10) << 3) | (bits(c, 9, 7) << 6)));
      case 6:
        return enc_s(0x23, 2, 2, rs2, (int32_t)((bits(c, 12, 9) << 2) | (bits(c, 8, 7) << 6)));
      case 7:
        return enc_s(0x23, 3, 2, rs2, (int32_t)((bits(c, 12, 10) << 3) | (bits(c, 9, 7) << 6)));
      default:
        return 0;
    }
  }
  return 0;
}

static rks_areg_t xreg(uint32_t idx) {
  rks_areg_t r;
  r.valid = idx != 0;
  r.rclass = RC_INT;
  r.idx = (int)idx;
  r.named = 1;
  return r;
}

static rks_areg_t freg(uint32_t idx) {
  rks_areg_t r;
  r.valid = 1;
  r.rclass = RC_FP;
  r.idx = (int)idx;
  r.named = 1;
  return r;
}

static void illegal(rks_uop_t *u) {
  u->uclass = UC_NOP;
  u->op = 0;
  u->word = 0;
  u->size = 0;
  u->usign = 0;
  u->rm = 0;
  memset(&u->src1, 0, sizeof(u->src1));
  memset(&u->src2, 0, sizeof(u->src2));
  memset(&u->src3, 0, sizeof(u->src3));
  memset(&u->dst, 0, sizeof(u->dst));
  u->imm_valid = 0;
  u->imm = 0;
  u->serialize = 0;
  u->ckpt_req = 0;
  u->exc_valid = 1;
  u->exc_cause = EXC_ILLEGAL_INSN;
}

// Decode an instruction of the OP-FP major opcode; returns 0 when it is illegal
static int decode_op_fp(uint32_t i, rks_uop_t *u) {
  uint32_t rd = bits(i, 11, 7);
  uint32_t f3 = bits(i, 14, 12);
  uint32_t rs1 = bits(i, 19, 15);
  uint32_t rs2 = bits(i, 24, 20);
  uint32_t fmt = bits(i, 26, 25);
  uint32_t group = bits(i, 31, 27);

  if (fmt > 1) {
    return 0;
  }
  u->word = (int)fmt;
  u->rm = (int)f3;
  u->uclass = UC_FP_MISC;
  u->src1 = freg(rs1);
  u->dst = freg(rd);

  switch (group) {
    case 0x00:
    case 0x01:
    case 0x02:
      u->uclass = UC_FP_FMA;
      u->op = group == 0x00 ? FP_ADD : group == 0x01 ? FP_SUB : FP_MUL;
      u->src2 = freg(rs2);
      return 1;
    case 0x03:
      u->uclass = UC_FP_DIV;
      u->op = FP_DIV;
      u->src2 = freg(rs2);
      return 1;
    case 0x0b:
      u->uclass = UC_FP_DIV;
      u->op = FP_SQRT;
      return rs2 == 0;
    case 0x04:
      u->op = f3 == 0 ? FP_SGNJ : f3 == 1 ? FP_SGNJN : FP_SGNJX;
      u->src2 = freg(rs2);
      return f3 <= 2;
    case 0x05:
      u->op = f3 == 0 ? FP_MIN : FP_MAX;
      u->src2 = freg(rs2);
      return f3 <= 1;
    case 0x08:
      // fcvt.s.d (fmt S, rs2 1) and fcvt.d.s (fmt D, rs2 0); word is the destination format
      u->op = FP_CVT_F_F;
      return rs2 == (fmt ? 0u : 1u);
    case 0x14:
      u->op = f3 == 2 ? FP_EQ : f3 == 1 ? FP_LT : FP_LE;
      u->src2 = freg(rs2);
      u->dst = xreg(rd);
      return f3 <= 2;
    case 0x18:
    case 0x1a:
      if (rs2 > 3) {
        return 0;
      }
      u->size = (rs2 & 2) ? MEM_D : MEM_W;
      u->usign = (int)(rs2 & 1);
      if (group == 0x18) {
        u->op = FP_CVT_X_F;
        u->dst = xreg(rd);
      } else {
        u->op = FP_CVT_F_X;
        u->src1 = xreg(rs1);
      }
      return 1;
    case 0x1c:
      u->op = f3 == 0 ? FP_MV_X_F : FP_CLASS;
      u->dst = xreg(rd);
      return rs2 == 0 && f3 <= 1;
    case 0x1e:
      u->op = FP_MV_F_X;
      u->src1 = xreg(rs1);
      return rs2 == 0 && f3 == 0;
    default:
      return 0;
  }
}

// Decode a 32-bit instruction word into u, which already holds pc and insn
static void decode32(uint32_t i, rks_uop_t *u) {
  uint32_t opc = bits(i, 6, 0);
  uint32_t rd = bits(i, 11, 7);
  uint32_t f3 = bits(i, 14, 12);
  uint32_t rs1 = bits(i, 19, 15);
  uint32_t rs2 = bits(i, 24, 20);
  uint32_t f7 = bits(i, 31, 25);
  int32_t imm_i = (int32_t)i >> 20;
  int32_t imm_s = sext32((bits(i, 31, 25) << 5) | bits(i, 11, 7), 12);
  int32_t imm_b = sext32((bits(i, 31, 31) << 12) | (bits(i, 7, 7) << 11) |
                         (bits(i, 30, 25) << 5) | (bits(i, 11, 8) << 1), 13);
  int32_t imm_u = (int32_t)(i & 0xfffff000u);
  int32_t imm_j = sext32((bits(i, 31, 31) << 20) | (bits(i, 19, 12) << 12) |
                         (bits(i, 20, 20) << 11) | (bits(i, 30, 21) << 1), 21);

  switch (opc) {
    case 0x37:
    case 0x17:
      u->uclass = UC_ALU;
      u->op = opc == 0x37 ? ALU_LUI : ALU_AUIPC;
      u->dst = xreg(rd);
      u->imm_valid = 1;
      u->imm = (uint32_t)imm_u;
      return;

    case 0x6f:
      u->uclass = UC_JAL;
      u->dst = xreg(rd);
      u->imm = (uint32_t)imm_j;
      return;

    case 0x67:
      if (f3 != 0) {
        break;
      }
      u->uclass = UC_JALR;
      u->src1 = xreg(rs1);
      u->dst = xreg(rd);
      u->imm_valid = 1;
      u->imm = (uint32_t)imm_i;
      u->ckpt_req = 1;
      return;

    case 0x63:
      if (f3 == 2 || f3 == 3) {
        break;
      }
      u->uclass = UC_BRANCH;
      u->op = (int)f3;
      u->src1 = xreg(rs1);
      u->src2 = xreg(rs2);
      u->imm = (uint32_t)imm_b;
      u->ckpt_req = 1;
      return;

    case 0x03:
      if (f3 == 7) {
        break;
      }
      u->uclass = UC_LOAD;
      u->size = (int)(f3 & 3);
      u->usign = (int)(f3 >> 2);
      u->src1 = xreg(rs1);
      u->dst = xreg(rd);
      u->imm_valid = 1;
      u->imm = (uint32_t)imm_i;
      return;

    case 0x07:
      if (f3 != 2 && f3 != 3) {
        break;
      }
      u->uclass = UC_LOAD;
      u->size = (int)f3;
      u->src1 = xreg(rs1);
      u->dst = freg(rd);
      u->imm_valid = 1;
      u->imm = (uint32_t)imm_i;
      return;

    case 0x27:
      if (f3 != 2 && f3 != 3) {
        break;
      }
      u->uclass = UC_STORE;
      u->size = (int)f3;
      u->src1 = xreg(rs1);
      u->src2 = freg(rs2);
      u->imm_valid = 1;
      u->imm = (uint32_t)imm_s;
      return;

    case 0x43:
    case 0x47:
    case 0x4b:
    case 0x4f: {
      static const int fused[4] = {FP_MADD, FP_MSUB, FP_NMSUB, FP_NMADD};
      if (bits(i, 26, 25) > 1) {
        break;
      }
      u->uclass = UC_FP_FMA;
      u->op = fused[(opc >> 2) & 3];
      u->word = (int)bits(i, 26, 25);
      u->rm = (int)f3;
      u->src1 = freg(rs1);
      u->src2 = freg(rs2);
      u->src3 = freg(bits(i, 31, 27));
      u->dst = freg(rd);
      return;
    }

    case 0x53:
      if (decode_op_fp(i, u)) {
        return;
      }
      break;

    case 0x23:
      if (f3 > 3) {
        break;
      }
      u->uclass = UC_STORE;
      u->size = (int)f3;
      u->src1 = xreg(rs1);
      u->src2 = xreg(rs2);
      u->imm_valid = 1;
      u->imm = (uint32_t)imm_s;
      return;

    case 0x13:
    case 0x1b: {
      int word = opc == 0x1b;
      static const int ops[8] = {ALU_ADD, ALU_SLL, ALU_SLT, ALU_SLTU,
                                 ALU_XOR, ALU_SRL, ALU_OR, ALU_AND};
      if (word && f3 != 0 && f3 != 1 && f3 != 5) {
        break;
      }
      u->uclass = UC_ALU;
      u->word = word;
      u->op = ops[f3];
      u->src1 = xreg(rs1);
      u->dst = xreg(rd);
      u->imm_valid = 1;
      u->imm = (uint32_t)imm_i;
      if (f3 == 1 || f3 == 5) {
        uint32_t top = word ? bits(i, 31, 25) : bits(i, 31, 26);
        if (f3 == 1 && top != 0) {
          break;
        }
        if (f3 == 5 && top != 0 && top != (word ? 0x20u : 0x10u)) {
          break;
        }
        if (f3 == 5 && top != 0) {
          u->op = ALU_SRA;
        }

        // Pass the shift amount alone, without the SRAI selector bit
        u->imm = word ? bits(i, 24, 20) : bits(i, 25, 20);
      }
      return;
    }

    case 0x33:
    case 0x3b: {
      int word = opc == 0x3b;
      u->word = word;
      u->src1 = xreg(rs1);
      u->src2 = xreg(rs2);
      u->dst = xreg(rd);
      if (f7 == 1) {
        if (f3 < 4) {
          if (word && f3 != 0) {
            break;
          }
          u->uclass = UC_MUL;
          u->op = (int)f3;
        } else {
          u->uclass = UC_DIV;
          u->op = (int)(f3 - 4);
        }
        return;
      }
      if (f7 != 0 && f7 != 0x20) {
        break;
      }
      if (f7 == 0x20 && f3 != 0 && f3 != 5) {
        break;
      }
      if (word && f3 != 0 && f3 != 1 && f3 != 5) {
        break;
      }
      static const int ops[8] = {ALU_ADD, ALU_SLL, ALU_SLT, ALU_SLTU,
                                 ALU_XOR, ALU_SRL, ALU_OR, ALU_AND};
      u->uclass = UC_ALU;
      u->op = ops[f3];
      if (f7 == 0x20) {
        u->op = f3 == 0 ? ALU_SUB : ALU_SRA;
      }
      return;
    }

    case 0x0f:
      if (f3 == 0) {
        u->uclass = UC_SYSTEM;
        u->op = SYS_FENCE;
        u->serialize = 1;
        return;
      }
      if (f3 == 1) {
        u->uclass = UC_SYSTEM;
        u->op = SYS_FENCE_I;
        u->serialize = 1;
        return;
      }
      break;

    case 0x2f: {
      uint32_t f5 = bits(i, 31, 27);
      if (f3 != 2 && f3 != 3) {
        break;
      }
      u->uclass = UC_AMO;
      u->size = (int)f3;
      u->src1 = xreg(rs1);
      u->src2 = xreg(rs2);
      u->dst = xreg(rd);
      u->serialize = 1;
      switch (f5) {
        case 0x02:
          if (rs2 != 0) {
            goto bad;
          }
          u->op = AMO_LR;
          memset(&u->src2, 0, sizeof(u->src2));
          return;
        case 0x03: u->op = AMO_SC; return;
        case 0x01: u->op = AMO_SWAP; return;
        case 0x00: u->op = AMO_ADD; return;
        case 0x04: u->op = AMO_XOR; return;
        case 0x0c: u->op = AMO_AND; return;
        case 0x08: u->op = AMO_OR; return;
        case 0x10: u->op = AMO_MIN; return;
        case 0x14: u->op = AMO_MAX; return;
        case 0x18: u->op = AMO_MINU; return;
        case 0x1c: u->op = AMO_MAXU; return;
        default: goto bad;
      }
    }

    case 0x73:
      if (f3 == 0) {
        if (rd != 0 || rs1 != 0) {
          break;
        }
        u->uclass = UC_SYSTEM;
        u->serialize = 1;
        switch (bits(i, 31, 20)) {
          case 0x000: u->op = SYS_ECALL; return;
          case 0x001: u->op = SYS_EBREAK; return;
          case 0x302: u->op = SYS_MRET; return;
          case 0x105: u->op = SYS_WFI; return;
          default: goto bad;
        }
      }
      if (f3 == 4) {
        break;
      }
      u->uclass = UC_CSR;
      u->op = (int)(f3 & 3);
      u->dst = xreg(rd);
      u->serialize = 1;
      u->imm = bits(i, 31, 20);
      if (f3 & 4) {
        u->imm_valid = 1;
        u->imm |= rs1 << 12;
      } else {
        u->src1 = xreg(rs1);
      }
      return;

    default:
      break;
  }

bad:
  illegal(u);
}

void rks_decode(uint64_t pc, uint32_t raw, rks_uop_t *uop) {
  memset(uop, 0, sizeof(*uop));
  uop->pc = pc;
  if ((raw & 3) != 3) {
    uint32_t c = raw & 0xffff;
    uint32_t full = expand_rvc(c);
    uop->rvc = 1;
    uop->insn = c;
    if (full == 0) {
      illegal(uop);
      return;
    }
    decode32(full, uop);
  } else {
    uop->insn = raw;
    decode32(raw, uop);
  }
}

// Fetch the instruction at pc; returns 0 on an access fault
int rks_fetch(const rks_mem_t *mem, uint64_t pc, uint32_t *out) {
  if (!rks_mem_ok(mem, pc, 2)) {
    return 0;
  }
  uint32_t low = (uint32_t)rks_mem_read(mem, pc, 2);
  if ((low & 3) != 3) {
    *out = low;
    return 1;
  }
  if (!rks_mem_ok(mem, pc + 2, 2)) {
    return 0;
  }
  *out = low | ((uint32_t)rks_mem_read(mem, pc + 2, 2) << 16);
  return 1;
}
