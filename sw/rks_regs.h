/* Rakvere-SMT register map */

#ifndef RKS_REGS_H
#define RKS_REGS_H

/* Build sizes. Define RKS_BUILD_MGMT for the management build. */
#ifdef RKS_BUILD_MGMT
#define RKS_NUM_THREADS      2u
#define RKS_HAS_FP           0u
#define RKS_NUM_QUEUES       3u
#else
#define RKS_NUM_THREADS      4u
#define RKS_HAS_FP           1u
#define RKS_NUM_QUEUES       4u
#endif
#define RKS_IQ_SIZE          16u
#define RKS_WINDOW_MIN       256u
#define RKS_WINDOW_MAX       65536u

/* Global registers */
#define RKS_ID               0x000u
#define RKS_CTRL             0x004u
#define RKS_THREAD_EN        0x008u
#define RKS_WINDOW           0x00Cu
#define RKS_TH_O             0x010u
#define RKS_TH_IH            0x014u
#define RKS_STATUS           0x018u
#define RKS_FREE             0x01Cu
#define RKS_QUEUE_CAP(q)     (0x020u + 0x4u * (q))
#define RKS_CYCLE_LO         0x030u
#define RKS_CYCLE_HI         0x034u

/* Queue numbers for RKS_QUEUE_CAP */
#define RKS_QUEUE_INT0       0u
#define RKS_QUEUE_INT1       1u
#define RKS_QUEUE_MEM        2u
#define RKS_QUEUE_FP         3u

/* Per-thread registers at RKS_THREAD(t) plus the offset below */
#define RKS_THREAD(t)        (0x100u + 0x40u * (t))
#define RKS_TH_INT_OCC       0x00u
#define RKS_TH_FP_OCC        0x04u
#define RKS_TH_ACC_LAST      0x08u
#define RKS_TH_SUSP_COUNT    0x0Cu
#define RKS_TH_COMMIT_LO     0x10u
#define RKS_TH_COMMIT_HI     0x14u

/* ID fields */
#define RKS_ID_THREADS_MASK  0x0000000Fu
#define RKS_ID_THREADS_SHIFT 0u
#define RKS_ID_FP            0x00000100u
#define RKS_ID_IDENT_MASK    0xFFFF0000u
#define RKS_ID_IDENT_SHIFT   16u
#define RKS_ID_IDENT         0x524Bu

/* CTRL fields */
#define RKS_CTRL_SUSP_EN     0x00000001u
#define RKS_CTRL_ICOUNT_EN   0x00000002u

/* STATUS fields */
#define RKS_STATUS_SUSP_VALID      0x00000001u
#define RKS_STATUS_SUSP_TID_MASK   0x00000030u
#define RKS_STATUS_SUSP_TID_SHIFT  4u
#define RKS_STATUS_DRAIN           0x00000100u
#define RKS_STATUS_ACTIVE_MASK     0x000F0000u
#define RKS_STATUS_ACTIVE_SHIFT    16u

/* FREE fields */
#define RKS_FREE_INT_MASK    0x0000FFFFu
#define RKS_FREE_INT_SHIFT   0u
#define RKS_FREE_FP_MASK     0xFFFF0000u
#define RKS_FREE_FP_SHIFT    16u

/* Reset values */
#define RKS_ID_RESET \
  ((RKS_ID_IDENT << RKS_ID_IDENT_SHIFT) | (RKS_HAS_FP << 8) | RKS_NUM_THREADS)
#define RKS_CTRL_RESET       RKS_CTRL_ICOUNT_EN
#define RKS_THREAD_EN_RESET  ((1u << RKS_NUM_THREADS) - 1u)
#define RKS_WINDOW_RESET     8000u
#define RKS_TH_O_RESET       184u
#define RKS_TH_IH_RESET      154u
#define RKS_QUEUE_CAP_RESET  10u

#endif
