// Rakvere-SMT decoder field check

#include <stdio.h>
#include <string.h>

#include "rks_fpu.h"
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

// FP cases: registers as class x 32 + number, or NONE when not valid
typedef struct {
  const char *text;
  uint32_t bits;
  int uclass;
  int op;
  int word;
  int size;
  int usign;
  int rm;
  int src1;
  int src2;
  int src3;
  int dst;
  int exc;
} fp_case_t;

#define NONE 0x100
#define X(n) (n)
#define F(n) (32 + (n))

static const fp_case_t fp_cases[] = {
  // Loads and stores, 32-bit and compressed
  {"flw fa0, -8(a1)", 0xff85a507, UC_LOAD, N, N, MEM_W, N, N, X(11), NONE, NONE, F(10), 0},
  {"fld fs1, 16(sp)", 0x01013487, UC_LOAD, N, N, MEM_D, N, N, X(2), NONE, NONE, F(9), 0},
  {"fsw fa2, 4(a1)", 0x00c5a227, UC_STORE, N, N, MEM_W, N, N, X(11), F(12), NONE, NONE, 0},
  {"fsd fs3, -16(a0)", 0xff353827, UC_STORE, N, N, MEM_D, N, N, X(10), F(19), NONE, NONE, 0},
  {"c.fld fs0, 8(a1)", 0x2580, UC_LOAD, N, N, MEM_D, N, N, X(11), NONE, NONE, F(8), 0},
  {"c.fsd fa5, 248(a0)", 0xbd7c, UC_STORE, N, N, MEM_D, N, N, X(10), F(15), NONE, NONE, 0},
  {"c.fldsp ft0, 504(sp)", 0x307e, UC_LOAD, N, N, MEM_D, N, N, X(2), NONE, NONE, F(0), 0},
  {"c.fldsp fs1, 16(sp)", 0x24c2, UC_LOAD, N, N, MEM_D, N, N, X(2), NONE, NONE, F(9), 0},
  {"c.fsdsp fs11, 8(sp)", 0xa46e, UC_STORE, N, N, MEM_D, N, N, X(2), F(27), NONE, NONE, 0},

  // Port 0 and the divider; rm is the field, 7 for dynamic
  {"fadd.s rne", 0x00c58553, UC_FP_FMA, FP_ADD, 0, N, N, 0, F(11), F(12), NONE, F(10), 0},
  {"fsub.d dyn", 0x0ac5f553, UC_FP_FMA, FP_SUB, 1, N, N, 7, F(11), F(12), NONE, F(10), 0},
  {"fmul.d rtz", 0x12209053, UC_FP_FMA, FP_MUL, 1, N, N, 1, F(1), F(2), NONE, F(0), 0},
  {"fdiv.s rup", 0x18c5b553, UC_FP_DIV, FP_DIV, 0, N, N, 3, F(11), F(12), NONE, F(10), 0},
  {"fsqrt.d rdn", 0x5a05a553, UC_FP_DIV, FP_SQRT, 1, N, N, 2, F(11), NONE, NONE, F(10), 0},
  {"fmadd.s rmm", 0x68c5c543, UC_FP_FMA, FP_MADD, 0, N, N, 4, F(11), F(12), F(13), F(10), 0},
  {"fmsub.d", 0x6ac5f547, UC_FP_FMA, FP_MSUB, 1, N, N, 7, F(11), F(12), F(13), F(10), 0},
  {"fnmsub.s", 0x1820f04b, UC_FP_FMA, FP_NMSUB, 0, N, N, 7, F(1), F(2), F(3), F(0), 0},
  {"fnmadd.d f31", 0xe3df7fcf, UC_FP_FMA, FP_NMADD, 1, N, N, 7, F(30), F(29), F(28), F(31), 0},
  {"fadd.s rm 5", 0x00c5d553, UC_FP_FMA, FP_ADD, 0, N, N, 5, F(11), F(12), NONE, F(10), 0},

  // Port 1, short operations
  {"fsgnj.s", 0x20c58553, UC_FP_MISC, FP_SGNJ, 0, N, N, N, F(11), F(12), NONE, F(10), 0},
  {"fsgnjn.d", 0x22c59553, UC_FP_MISC, FP_SGNJN, 1, N, N, N, F(11), F(12), NONE, F(10), 0},
  {"fsgnjx.s", 0x20c5a553, UC_FP_MISC, FP_SGNJX, 0, N, N, N, F(11), F(12), NONE, F(10), 0},
  {"fmin.d", 0x2ac58553, UC_FP_MISC, FP_MIN, 1, N, N, N, F(11), F(12), NONE, F(10), 0},
  {"fmax.s", 0x28c59553, UC_FP_MISC, FP_MAX, 0, N, N, N, F(11), F(12), NONE, F(10), 0},
  {"feq.d a0", 0xa2c5a553, UC_FP_MISC, FP_EQ, 1, N, N, N, F(11), F(12), NONE, X(10), 0},
  {"flt.s a0", 0xa0c59553, UC_FP_MISC, FP_LT, 0, N, N, N, F(11), F(12), NONE, X(10), 0},
  {"fle.d a0", 0xa2c58553, UC_FP_MISC, FP_LE, 1, N, N, N, F(11), F(12), NONE, X(10), 0},
  {"fclass.s a0", 0xe0059553, UC_FP_MISC, FP_CLASS, 0, N, N, N, F(11), NONE, NONE, X(10), 0},
  {"fmv.x.w a0", 0xe0058553, UC_FP_MISC, FP_MV_X_F, 0, N, N, N, F(11), NONE, NONE, X(10), 0},
  {"fmv.x.d a0", 0xe2058553, UC_FP_MISC, FP_MV_X_F, 1, N, N, N, F(11), NONE, NONE, X(10), 0},
  {"fmv.w.x fa0", 0xf0058553, UC_FP_MISC, FP_MV_F_X, 0, N, N, N, X(11), NONE, NONE, F(10), 0},
  {"fmv.d.x fa0, zero", 0xf2000553, UC_FP_MISC, FP_MV_F_X, 1, N, N, N, NONE, NONE, NONE, F(10),
   0},
  {"fcvt.s.d rtz", 0x40159553, UC_FP_MISC, FP_CVT_F_F, 0, N, N, 1, F(11), NONE, NONE, F(10), 0},
  {"fcvt.d.s", 0x42058553, UC_FP_MISC, FP_CVT_F_F, 1, N, N, 0, F(11), NONE, NONE, F(10), 0},
  {"fcvt.w.s rtz", 0xc0059553, UC_FP_MISC, FP_CVT_X_F, 0, MEM_W, 0, 1, F(11), NONE, NONE, X(10),
   0},
  {"fcvt.wu.d", 0xc2158553, UC_FP_MISC, FP_CVT_X_F, 1, MEM_W, 1, 0, F(11), NONE, NONE, X(10), 0},
  {"fcvt.l.s rdn", 0xc025a553, UC_FP_MISC, FP_CVT_X_F, 0, MEM_D, 0, 2, F(11), NONE, NONE, X(10),
   0},
  {"fcvt.lu.d rup", 0xc235b553, UC_FP_MISC, FP_CVT_X_F, 1, MEM_D, 1, 3, F(11), NONE, NONE, X(10),
   0},
  {"fcvt.s.w rmm", 0xd005c553, UC_FP_MISC, FP_CVT_F_X, 0, MEM_W, 0, 4, X(11), NONE, NONE, F(10),
   0},
  {"fcvt.d.wu", 0xd2158553, UC_FP_MISC, FP_CVT_F_X, 1, MEM_W, 1, 0, X(11), NONE, NONE, F(10), 0},
  {"fcvt.s.l dyn", 0xd025f553, UC_FP_MISC, FP_CVT_F_X, 0, MEM_D, 0, 7, X(11), NONE, NONE, F(10),
   0},
  {"fcvt.d.lu zero", 0xd2301553, UC_FP_MISC, FP_CVT_F_X, 1, MEM_D, 1, 1, NONE, NONE, NONE, F(10),
   0},

  // Encodings that are not RV64FD
  {"fadd.h", 0x04c58553, UC_NOP, N, N, N, N, N, NONE, NONE, NONE, NONE, 1},
  {"flh", 0x00059507, UC_NOP, N, N, N, N, N, NONE, NONE, NONE, NONE, 1},
  {"fsqrt.s rs2 1", 0x5a15a553, UC_NOP, N, N, N, N, N, NONE, NONE, NONE, NONE, 1},
  {"fcvt.s.d rs2 0", 0x40059553, UC_NOP, N, N, N, N, N, NONE, NONE, NONE, NONE, 1},
  {"fmin.d funct3 2", 0x2ac5a553, UC_NOP, N, N, N, N, N, NONE, NONE, NONE, NONE, 1},
  {"fcvt.w.s rs2 4", 0xc0459553, UC_NOP, N, N, N, N, N, NONE, NONE, NONE, NONE, 1},
  {"fmv.x.w funct3 2", 0xe005a553, UC_NOP, N, N, N, N, N, NONE, NONE, NONE, NONE, 1},
  {"fmadd.q", 0x6ec5c543, UC_NOP, N, N, N, N, N, NONE, NONE, NONE, NONE, 1},
};

static int reg_code(const rks_areg_t *r) {
  return r->valid ? r->rclass * 32 + r->idx : NONE;
}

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

  // FP cases compare every register with its class; an invalid one must be RC_INT
  size_t fp_count = sizeof(fp_cases) / sizeof(fp_cases[0]);
  for (size_t i = 0; i < fp_count; i++) {
    const fp_case_t *f = &fp_cases[i];
    decode_case_t c = {f->text, f->bits, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    rks_uop_t u;
    int bad = 0;
    rks_decode(0x80000000ULL, f->bits, &u);
    const rks_areg_t *regs[4] = {&u.src1, &u.src2, &u.src3, &u.dst};
    const char *names[4] = {"src1", "src2", "src3", "dst"};
    int want[4] = {f->src1, f->src2, f->src3, f->dst};
    bad += check(&c, "uclass", f->uclass, u.uclass);
    bad += check(&c, "exc_valid", f->exc, u.exc_valid);
    bad += check(&c, "op", f->op, u.op);
    bad += check(&c, "word", f->word, u.word);
    bad += check(&c, "size", f->size, u.size);
    bad += check(&c, "usign", f->usign, u.usign);
    bad += check(&c, "rm", f->rm, u.rm);
    bad += check(&c, "rvc", (f->bits & 3) != 3, u.rvc);
    for (int r = 0; r < 4; r++) {
      bad += check(&c, names[r], want[r], reg_code(regs[r]));
      bad += check(&c, "class of an invalid register", RC_INT,
                   regs[r]->valid ? RC_INT : regs[r]->rclass);
    }
    if (!f->exc) {
      bad += check(&c, "serialize", 0, u.serialize);
      bad += check(&c, "ckpt_req", 0, u.ckpt_req);
    }
    failures += bad != 0;
  }
  count += fp_count;
  printf("%s: decoder fields of %zu instructions, %d wrong\n", failures ? "FAIL" : "PASS", count,
         failures);
  return failures != 0;
}
