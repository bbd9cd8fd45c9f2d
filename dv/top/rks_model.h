// Rakvere-SMT reference model

#ifndef RKS_MODEL_H
#define RKS_MODEL_H

#include <stdint.h>
#include <stddef.h>

// Uop classes and operations, numbered as in rks_pkg
enum {
  UC_ALU = 0, UC_BRANCH = 1, UC_JAL = 2, UC_JALR = 3, UC_MUL = 4, UC_DIV = 5,
  UC_LOAD = 6, UC_STORE = 7, UC_AMO = 8, UC_CSR = 9, UC_SYSTEM = 10,
  UC_FP_FMA = 11, UC_FP_MISC = 12, UC_FP_DIV = 13, UC_NOP = 14
};

enum {
  ALU_ADD = 0, ALU_SUB = 1, ALU_SLL = 2, ALU_SLT = 3, ALU_SLTU = 4, ALU_XOR = 5,
  ALU_SRL = 6, ALU_SRA = 7, ALU_OR = 8, ALU_AND = 9, ALU_LUI = 10, ALU_AUIPC = 11
};

enum { BR_EQ = 0, BR_NE = 1, BR_LT = 4, BR_GE = 5, BR_LTU = 6, BR_GEU = 7 };
enum { MUL_MUL = 0, MUL_MULH = 1, MUL_MULHSU = 2, MUL_MULHU = 3 };
enum { DIV_DIV = 0, DIV_DIVU = 1, DIV_REM = 2, DIV_REMU = 3 };

enum {
  AMO_LR = 0, AMO_SC = 1, AMO_SWAP = 2, AMO_ADD = 3, AMO_XOR = 4, AMO_AND = 5,
  AMO_OR = 6, AMO_MIN = 7, AMO_MAX = 8, AMO_MINU = 9, AMO_MAXU = 10
};

enum { CSR_RW = 1, CSR_RS = 2, CSR_RC = 3 };

enum {
  SYS_ECALL = 0, SYS_EBREAK = 1, SYS_MRET = 2, SYS_WFI = 3, SYS_FENCE = 4,
  SYS_FENCE_I = 5
};

enum { MEM_B = 0, MEM_H = 1, MEM_W = 2, MEM_D = 3 };

enum {
  EXC_INSN_MISALIGNED = 0, EXC_INSN_ACCESS = 1, EXC_ILLEGAL_INSN = 2,
  EXC_BREAKPOINT = 3, EXC_LOAD_MISALIGNED = 4, EXC_LOAD_ACCESS = 5,
  EXC_STORE_MISALIGNED = 6, EXC_STORE_ACCESS = 7, EXC_ECALL_M = 11
};

enum { IRQ_SOFTWARE_M = 3, IRQ_TIMER_M = 7, IRQ_EXTERNAL_M = 11 };

enum {
  RDR_MISPREDICT = 0, RDR_TRAP = 1, RDR_TRAP_RET = 2, RDR_FENCE_I = 3,
  RDR_REFETCH = 4
};

enum { LD_HIT = 0, LD_MISS = 1, LD_FILL = 2 };

enum { RC_INT = 0, RC_FP = 1 };

// Machine-mode CSR addresses
enum {
  CSR_FFLAGS = 0x001, CSR_FRM = 0x002, CSR_FCSR = 0x003, CSR_MSTATUS = 0x300, CSR_MISA = 0x301, CSR_MIE = 0x304, CSR_MTVEC = 0x305,
  CSR_MSCRATCH = 0x340, CSR_MEPC = 0x341, CSR_MCAUSE = 0x342,
  CSR_MTVAL = 0x343, CSR_MIP = 0x344, CSR_MCYCLE = 0xB00,
  CSR_MINSTRET = 0xB02, CSR_CYCLE = 0xC00, CSR_INSTRET = 0xC02,
  CSR_MHARTID = 0xF14
};

// Core-local interruptor addresses shared with Spike
#define RKS_CLINT_MSIP     0x02000000ULL
#define RKS_CLINT_MTIMECMP 0x02004000ULL
#define RKS_CLINT_HARTS    4

// Architectural register specifier
typedef struct {
  int valid;
  int rclass;
  int idx;
  int named;               // the instruction names it, x0 included
} rks_areg_t;

// Decoded uop, field for field as dec_uop_t
typedef struct {
  int tid;
  uint64_t pc;
  int rvc;
  uint32_t insn;
  int uclass;
  int op;
  int word;
  int size;
  int usign;
  int rm;
  rks_areg_t src1;
  rks_areg_t src2;
  rks_areg_t src3;
  rks_areg_t dst;
  int imm_valid;
  uint32_t imm;
  uint64_t pred_npc;
  int exc_valid;
  int exc_cause;
  int serialize;
  int ckpt_req;
} rks_uop_t;

// Flat memory image
typedef struct {
  uint64_t base;
  uint64_t size;
  uint8_t *bytes;
} rks_mem_t;

// Symbols of one program image
typedef struct {
  uint64_t entry;
  uint64_t tohost;
  uint64_t halt;
  uint64_t cold_start;
  uint64_t cold_end;
} rks_image_t;

// Result of one model step
typedef struct {
  uint64_t pc;
  uint32_t insn;
  int uclass;
  int trap;
  uint64_t cause;          // mcause value, bit 63 for an interrupt
  uint64_t tval;
  int rd;                  // 0 when no integer register is written
  uint64_t rd_value;
  int rd_volatile;         // value the model cannot know (counters, mip)
  int frd_valid;           // an FP register is written
  int frd;
  uint64_t frd_value;
  int fflags;              // flags this instruction accrues
  int fp_op;               // FP operation and its resolved rounding mode
  int fp_rm;
  int store;
  uint64_t store_addr;
  int store_size;
  uint64_t store_data;
  int done;                // this step wrote tohost
  uint64_t tohost_value;
} rks_step_t;

// Machine state of one hart
typedef struct {
  uint64_t x[32];
  uint64_t pc;
  int mie_bit;             // mstatus.MIE
  int mpie_bit;            // mstatus.MPIE
  uint64_t mie;
  uint64_t mtvec;
  uint64_t mepc;
  uint64_t mcause;
  uint64_t mtval;
  uint64_t mscratch;
  uint64_t hartid;
  int reservation_valid;
  uint64_t reservation_addr;
  uint64_t msip;
  uint64_t mtimecmp;
  uint64_t f[32];
  int has_fp;              // F and D present; else every FP instruction is illegal
  int fs;                  // mstatus.FS
  int frm;
  int fflags;
  int done;
  rks_mem_t *mem;
  const rks_image_t *image;
} rks_hart_t;

// Memory
int rks_mem_init(rks_mem_t *mem, uint64_t base, uint64_t size);
void rks_mem_free(rks_mem_t *mem);
int rks_mem_ok(const rks_mem_t *mem, uint64_t addr, int bytes);
uint64_t rks_mem_read(const rks_mem_t *mem, uint64_t addr, int bytes);
void rks_mem_write(rks_mem_t *mem, uint64_t addr, int bytes, uint64_t value);
int rks_is_clint(uint64_t addr);

// ELF loading
int rks_elf_load(const char *path, rks_mem_t *mem, rks_image_t *image);

// Decoding
void rks_decode(uint64_t pc, uint32_t bits, rks_uop_t *uop);
int rks_fetch(const rks_mem_t *mem, uint64_t pc, uint32_t *bits);

// Reference model
void rks_hart_reset(rks_hart_t *hart, rks_mem_t *mem, const rks_image_t *image,
                    uint64_t hartid);
void rks_hart_step(rks_hart_t *hart, rks_step_t *step);
int rks_hart_irq_enabled(const rks_hart_t *hart, int cause);
void rks_hart_interrupt(rks_hart_t *hart, int cause, rks_step_t *step);
uint64_t rks_sext(uint64_t value, int bits);
int rks_hart_csr(rks_hart_t *hart, unsigned addr, uint64_t *value);

#endif
