// Rakvere-SMT FP arithmetic

#ifndef RKS_FPU_H
#define RKS_FPU_H

#include <stdint.h>

// Operations, numbered as fp_op_e in rks_pkg
enum {
  FP_ADD = 0, FP_SUB = 1, FP_MUL = 2, FP_MADD = 3, FP_MSUB = 4, FP_NMSUB = 5,
  FP_NMADD = 6, FP_DIV = 7, FP_SQRT = 8, FP_SGNJ = 9, FP_SGNJN = 10, FP_SGNJX = 11,
  FP_MIN = 12, FP_MAX = 13, FP_EQ = 14, FP_LT = 15, FP_LE = 16, FP_CLASS = 17,
  FP_MV_X_F = 18, FP_MV_F_X = 19, FP_CVT_F_F = 20, FP_CVT_X_F = 21, FP_CVT_F_X = 22
};

// Rounding modes and fflags bits
enum { RM_RNE = 0, RM_RTZ = 1, RM_RDN = 2, RM_RUP = 3, RM_RMM = 4, RM_DYN = 7 };
enum { FF_NX = 1, FF_UF = 2, FF_OF = 4, FF_DZ = 8, FF_NV = 16 };

#define RKS_F32_QNAN 0x7fc00000ULL
#define RKS_F64_QNAN 0x7ff8000000000000ULL
#define RKS_F32_BOX  0xffffffff00000000ULL

// One FP operation on register contents.
//   dbl    double-precision format; for FP_CVT_F_F the destination format
//   word   32-bit integer operand or result of a conversion
//   usign  unsigned integer operand or result of a conversion
//   a b c  sources as read from the register files, single values NaN-boxed
// Returns the fflags raised and the result: FP results of single format are
// NaN-boxed, integer results are sign-extended to 64 bits. The rounding mode
// must be resolved (0 to 4).
int rks_fpu(int op, int dbl, int rm, int word, int usign, uint64_t a, uint64_t b, uint64_t c,
            uint64_t *result);

// The same for SystemVerilog through DPI-C
int rks_fpu_dpi(int op, int dbl, int rm, int word, int usign, long long a, long long b,
                long long c, long long *result);

// Whether op rounds and so needs a valid rounding mode
int rks_fpu_uses_rm(int op);

#endif
