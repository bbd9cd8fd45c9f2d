// Rakvere-SMT decoder field check

#include <stdio.h>
#include <string.h>

#include "rks_model.h"

// Expected uop fields of one instruction; -1 leaves a field unchecked
typedef struct {
  const char *text;
  uint32_t bits;
  int uclass;
  int op;
  int word;
  int size;
  int usign;
  int src1;       // register number, 0 for none or x0
  int src2;
  int dst;
  int imm_valid;
  int64_t imm;
  int serialize;
  int ckpt_req;
  int exc;
} decode_case_t;

#define N -1

static const decode_case_t cases[] = {
  // Integer ALU
  {"addi a0, a1, -5", 0xffb58513, UC_ALU, ALU_ADD, 0, N, N, 11, 0, 10, 1, -5, 0, 0, 0},
  {"add a0, a1, a2", 0x00c58533, UC_ALU, ALU_ADD, 0, N, N, 11, 12, 10, 0, N, 0, 0, 0},
  {"sub a0, a1, a2", 0x40c58533, UC_ALU, ALU_SUB, 0, N, N, 11, 12, 10, 0, N, 0, 0, 0},
  {"sraiw a0, a1, 3", 0x4035d51b, UC_ALU, ALU_SRA, 1, N, N, 11, 0, 10, 1, 3, 0, 0, 0},
  {"srai a0, a1, 40", 0x4285d513, UC_ALU, ALU_SRA, 0, N, N, 11, 0, 10, 1, 40, 0, 0, 0},
  {"sltu a0, a1, a2", 0x00c5b533, UC_ALU, ALU_SLTU, 0, N, N, 11, 12, 10, 0, N, 0, 0, 0},
  {"lui a0, 0x12345", 0x12345537, UC_ALU, ALU_LUI, 0, N, N, 0, 0, 10, 1, 0x12345000, 0, 0, 0},
  {"auipc a0, 0xfffff", 0xfffff517, UC_ALU, ALU_AUIPC, 0, N, N, 0, 0, 10, 1, -4096, 0, 0, 0},
  {"addw a0, a1, a2", 0x00c5853b, UC_ALU, ALU_ADD, 1, N, N, 11, 12, 10, 0, N, 0, 0, 0},

  // Multiply and divide
  {"mulhsu a0, a1, a2", 0x02c5a533, UC_MUL, MUL_MULHSU, 0, N, N, 11, 12, 10, 0, N, 0, 0, 0},
  {"mulw a0, a1, a2", 0x02c5853b, UC_MUL, MUL_MUL, 1, N, N, 11, 12, 10, 0, N, 0, 0, 0},
  {"remuw a0, a1, a2", 0x02c5f53b, UC_DIV, DIV_REMU, 1, N, N, 11, 12, 10, 0, N, 0, 0, 0},
  {"div a0, a1, a2", 0x02c5c533, UC_DIV, DIV_DIV, 0, N, N, 11, 12, 10, 0, N, 0, 0, 0},

  // Control transfer
  {"beq a0, a1, -8", 0xfeb50ce3, UC_BRANCH, BR_EQ, N, N, N, 10, 11, 0, 0, -8, 0, 1, 0},
  {"bgeu a0, a1, 16", 0x00b57863, UC_BRANCH, BR_GEU, N, N, N, 10, 11, 0, 0, 16, 0, 1, 0},
  {"jal ra, 2048", 0x001000ef, UC_JAL, N, N, N, N, 0, 0, 1, N, 2048, 0, 0, 0},
  {"jalr zero, 0(ra)", 0x00008067, UC_JALR, N, N, N, N, 1, 0, 0, 1, 0, 0, 1, 0},

  // Memory
  {"lbu a0, 7(a1)", 0x0075c503, UC_LOAD, N, N, MEM_B, 1, 11, 0, 10, 1, 7, 0, 0, 0},
  {"lw a0, -4(a1)", 0xffc5a503, UC_LOAD, N, N, MEM_W, 0, 11, 0, 10, 1, -4, 0, 0, 0},
  {"sd a2, 24(a1)", 0x00c5bc23, UC_STORE, N, N, MEM_D, N, 11, 12, 0, 1, 24, 0, 0, 0},
  {"amoadd.w a0, a2, (a1)", 0x00c5a52f, UC_AMO, AMO_ADD, N, MEM_W, N, 11, 12, 10, N, N, 1, 0, 0},
  {"lr.d a0, (a1)", 0x1005b52f, UC_AMO, AMO_LR, N, MEM_D, N, 11, 0, 10, N, N, 1, 0, 0},
  {"sc.d a0, a2, (a1)", 0x18c5b52f, UC_AMO, AMO_SC, N, MEM_D, N, 11, 12, 10, N, N, 1, 0, 0},
  {"amomaxu.d a0, a2, (a1)", 0xe0c5b52f, UC_AMO, AMO_MAXU, N, MEM_D, N, 11, 12, 10, N, N, 1, 0, 0},

  // CSR: address in imm[11:0], zimm in imm[16:12]
  {"csrrw a0, mscratch, a1", 0x34059573, UC_CSR, CSR_RW, N, N, N, 11, 0, 10, 0, 0x340, 1, 0, 0},
  {"csrrsi a0, mstatus, 8", 0x30046573, UC_CSR, CSR_RS, N, N, N, 0, 0, 10, 1, 0x8300, 1, 0, 0},
  {"csrrc zero, mie, a1", 0x3045b073, UC_CSR, CSR_RC, N, N, N, 11, 0, 0, 0, 0x304, 1, 0, 0},

  // System
  {"ecall", 0x00000073, UC_SYSTEM, SYS_ECALL, N, N, N, 0, 0, 0, N, N, 1, 0, 0},
  {"ebreak", 0x00100073, UC_SYSTEM, SYS_EBREAK, N, N, N, 0, 0, 0, N, N, 1, 0, 0},
  {"mret", 0x30200073, UC_SYSTEM, SYS_MRET, N, N, N, 0, 0, 0, N, N, 1, 0, 0},
  {"wfi", 0x10500073, UC_SYSTEM, SYS_WFI, N, N, N, 0, 0, 0, N, N, 1, 0, 0},
  {"fence", 0x0ff0000f, UC_SYSTEM, SYS_FENCE, N, N, N, 0, 0, 0, N, N, 1, 0, 0},
  {"fence.i", 0x0000100f, UC_SYSTEM, SYS_FENCE_I, N, N, N, 0, 0, 0, N, N, 1, 0, 0},

  // Compressed forms expand to the same uop
  {"c.addi a0, -1", 0x157d, UC_ALU, ALU_ADD, 0, N, N, 10, 0, 10, 1, -1, 0, 0, 0},
  {"c.ld a0, 8(a1)", 0x6588, UC_LOAD, N, N, MEM_D, 0, 11, 0, 10, 1, 8, 0, 0, 0},
  {"c.sw a0, 4(a1)", 0xc1c8, UC_STORE, N, N, MEM_W, N, 11, 10, 0, 1, 4, 0, 0, 0},
  {"c.beqz a0, 6", 0xc119, UC_BRANCH, BR_EQ, N, N, N, 10, 0, 0, 0, 6, 0, 1, 0},
  {"c.jr ra", 0x8082, UC_JALR, N, N, N, N, 1, 0, 0, 1, 0, 0, 1, 0},
  {"c.jalr a0", 0x9502, UC_JALR, N, N, N, N, 10, 0, 1, 1, 0, 0, 1, 0},
  {"c.subw a0, a1", 0x9d0d, UC_ALU, ALU_SUB, 1, N, N, 10, 11, 10, 0, N, 0, 0, 0},
  {"c.lui a0, 0x1f", 0x657d, UC_ALU, ALU_LUI, 0, N, N, 0, 0, 10, 1, 0x1f000, 0, 0, 0},
  {"c.addi16sp -64", 0x7139, UC_ALU, ALU_ADD, 0, N, N, 2, 0, 2, 1, -64, 0, 0, 0},
  {"c.ebreak", 0x9002, UC_SYSTEM, SYS_EBREAK, N, N, N, 0, 0, 0, N, N, 1, 0, 0},

  // Illegal instructions carry the exception
  {"c.unimp", 0x0000, UC_NOP, N, N, N, N, 0, 0, 0, N, N, 0, 0, 1},
  {"custom-0", 0x0000000b, UC_NOP, N, N, N, N, 0, 0, 0, N, N, 0, 0, 1},
  {"ecall with rd", 0x00000573, UC_NOP, N, N, N, N, 0, 0, 0, N, N, 0, 0, 1},
  {"c.addiw zero", 0x2001, UC_NOP, N, N, N, N, 0, 0, 0, N, N, 0, 0, 1},
};

static int check(const decode_case_t *c, const char *field, int64_t want, int64_t got) {
  if (want == N || want == got) {
    return 0;
  }
  printf("FAIL: %s: %s is %lld, expected %lld\n", c->text, field, (long long)got,
         (long long)want);
  return 1;
}

int main(void) {
  int failures = 0;
  size_t count = sizeof(cases) / sizeof(cases[0]);

  for (size_t i = 0; i < count; i++) {
    const decode_case_t *c = &cases[i];
    rks_uop_t u;
    int bad = 0;
    rks_decode(0x80000000ULL, c->bits, &u);
    bad += check(c, "uclass", c->uclass, u.uclass);
    bad += check(c, "exc_valid", c->exc, u.exc_valid);
    if (!c->exc) {
      bad += check(c, "op", c->op, u.op);
      bad += check(c, "word", c->word, u.word);
      bad += check(c, "size", c->size, u.size);
      bad += check(c, "usign", c->usign, u.usign);
      bad += check(c, "src1", c->src1, u.src1.valid ? u.src1.idx : 0);
      bad += check(c, "src2", c->src2, u.src2.valid ? u.src2.idx : 0);
      bad += check(c, "dst", c->dst, u.dst.valid ? u.dst.idx : 0);
      bad += check(c, "imm_valid", c->imm_valid, u.imm_valid);
      bad += check(c, "imm", c->imm, (int64_t)(int32_t)u.imm);
      bad += check(c, "serialize", c->serialize, u.serialize);
      bad += check(c, "ckpt_req", c->ckpt_req, u.ckpt_req);
      bad += check(c, "rvc", (c->bits & 3) != 3, u.rvc);
    } else {
      bad += check(c, "exc_cause", EXC_ILLEGAL_INSN, u.exc_cause);
    }
    failures += bad != 0;
  }
  printf("%s: decoder fields of %zu instructions, %d wrong\n", failures ? "FAIL" : "PASS", count,
         failures);
  return failures != 0;
}
