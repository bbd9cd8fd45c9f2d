/* Register header table for the register bank testbench */

#include "svdpi.h"
#include "../../../sw/rks_regs.h"

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Register kinds, numbered as in tb_rks_regs.sv */
enum {
  KIND_ID,
  KIND_CTRL,
  KIND_THREAD_EN,
  KIND_WINDOW,
  KIND_TH_O,
  KIND_TH_IH,
  KIND_STATUS,
  KIND_FREE,
  KIND_QUEUE_CAP,
  KIND_CYCLE_LO,
  KIND_CYCLE_HI,
  KIND_INT_OCC,
  KIND_FP_OCC,
  KIND_ACC_LAST,
  KIND_SUSP_COUNT,
  KIND_COMMIT_LO,
  KIND_COMMIT_HI
};

typedef struct {
  const char *name;
  int kind;
  int index;
  unsigned offset;
  unsigned reset;
  int has_reset;
  unsigned range_min;
  unsigned range_max;
} entry_t;

#define MAX_ENTRIES 64
static entry_t table[MAX_ENTRIES];
static int entries;

static void add(const char *name, int kind, int index, unsigned offset, unsigned reset,
                int has_reset, unsigned range_min, unsigned range_max) {
  entry_t *e = &table[entries++];
  e->name = name;
  e->kind = kind;
  e->index = index;
  e->offset = offset;
  e->reset = reset;
  e->has_reset = has_reset;
  e->range_min = range_min;
  e->range_max = range_max;
}

/* Fill the table from the header once */
static void build(void) {
  unsigned q;
  unsigned t;
  static const char *queue_names[] = {"QUEUE_CAP_INT0", "QUEUE_CAP_INT1", "QUEUE_CAP_MEM",
                                      "QUEUE_CAP_FP"};
  static const char *thread_names[4][6] = {
      {"T0_INT_OCC", "T0_FP_OCC", "T0_ACC_LAST", "T0_SUSP_COUNT", "T0_COMMIT_LO", "T0_COMMIT_HI"},
      {"T1_INT_OCC", "T1_FP_OCC", "T1_ACC_LAST", "T1_SUSP_COUNT", "T1_COMMIT_LO", "T1_COMMIT_HI"},
      {"T2_INT_OCC", "T2_FP_OCC", "T2_ACC_LAST", "T2_SUSP_COUNT", "T2_COMMIT_LO", "T2_COMMIT_HI"},
      {"T3_INT_OCC", "T3_FP_OCC", "T3_ACC_LAST", "T3_SUSP_COUNT", "T3_COMMIT_LO", "T3_COMMIT_HI"}};

  if (entries > 0) {
    return;
  }
  add("ID", KIND_ID, 0, RKS_ID, RKS_ID_RESET, 1, 0, 0);
  add("CTRL", KIND_CTRL, 0, RKS_CTRL, RKS_CTRL_RESET, 1, 0, RKS_CTRL_SUSP_EN | RKS_CTRL_ICOUNT_EN);
  add("THREAD_EN", KIND_THREAD_EN, 0, RKS_THREAD_EN, RKS_THREAD_EN_RESET, 1, 1,
      RKS_THREAD_EN_RESET);
  add("WINDOW", KIND_WINDOW, 0, RKS_WINDOW, RKS_WINDOW_RESET, 1, RKS_WINDOW_MIN, RKS_WINDOW_MAX);
  add("TH_O", KIND_TH_O, 0, RKS_TH_O, RKS_TH_O_RESET, 1, 0, 255);
  add("TH_IH", KIND_TH_IH, 0, RKS_TH_IH, RKS_TH_IH_RESET, 1, 0, 255);
  add("STATUS", KIND_STATUS, 0, RKS_STATUS, 0, 0, 0, 0);
  add("FREE", KIND_FREE, 0, RKS_FREE, 0, 0, 0, 0);
  for (q = 0; q < RKS_NUM_QUEUES; q++) {
    add(queue_names[q], KIND_QUEUE_CAP, (int)q, RKS_QUEUE_CAP(q), RKS_QUEUE_CAP_RESET, 1, 1,
        RKS_IQ_SIZE);
  }
  add("CYCLE_LO", KIND_CYCLE_LO, 0, RKS_CYCLE_LO, 0, 0, 0, 0xFFFFFFFFu);
  add("CYCLE_HI", KIND_CYCLE_HI, 0, RKS_CYCLE_HI, 0, 1, 0, 0xFFFFFFFFu);
  for (t = 0; t < RKS_NUM_THREADS; t++) {
    add(thread_names[t][0], KIND_INT_OCC, (int)t, RKS_THREAD(t) + RKS_TH_INT_OCC, 0, 0, 0, 0);
    add(thread_names[t][1], KIND_FP_OCC, (int)t, RKS_THREAD(t) + RKS_TH_FP_OCC, 0, 0, 0, 0);
    add(thread_names[t][2], KIND_ACC_LAST, (int)t, RKS_THREAD(t) + RKS_TH_ACC_LAST, 0, 0, 0, 0);
    add(thread_names[t][3], KIND_SUSP_COUNT, (int)t, RKS_THREAD(t) + RKS_TH_SUSP_COUNT, 0, 0, 0,
        0);
    add(thread_names[t][4], KIND_COMMIT_LO, (int)t, RKS_THREAD(t) + RKS_TH_COMMIT_LO, 0, 0, 0,
        0xFFFFFFFFu);
    add(thread_names[t][5], KIND_COMMIT_HI, (int)t, RKS_THREAD(t) + RKS_TH_COMMIT_HI, 0, 1, 0,
        0xFFFFFFFFu);
  }
}

int rks_hdr_count(void) {
  build();
  return entries;
}

const char *rks_hdr_name(int i) { return table[i].name; }
int rks_hdr_kind(int i) { return table[i].kind; }
int rks_hdr_index(int i) { return table[i].index; }
unsigned rks_hdr_offset(int i) { return table[i].offset; }
unsigned rks_hdr_reset(int i) { return table[i].reset; }
int rks_hdr_has_reset(int i) { return table[i].has_reset; }
unsigned rks_hdr_range_min(int i) { return table[i].range_min; }
unsigned rks_hdr_range_max(int i) { return table[i].range_max; }

unsigned rks_hdr_threads(void) { return RKS_NUM_THREADS; }
unsigned rks_hdr_has_fp(void) { return RKS_HAS_FP; }
unsigned rks_hdr_queues(void) { return RKS_NUM_QUEUES; }

/* Compose field values with the header's masks and shifts */
unsigned rks_hdr_ctrl(int susp_en, int icount_en) {
  return (susp_en ? RKS_CTRL_SUSP_EN : 0u) | (icount_en ? RKS_CTRL_ICOUNT_EN : 0u);
}

unsigned rks_hdr_status(int susp_valid, unsigned susp_tid, int drain, unsigned active) {
  return (susp_valid ? RKS_STATUS_SUSP_VALID : 0u) |
         ((susp_tid << RKS_STATUS_SUSP_TID_SHIFT) & RKS_STATUS_SUSP_TID_MASK) |
         (drain ? RKS_STATUS_DRAIN : 0u) |
         ((active << RKS_STATUS_ACTIVE_SHIFT) & RKS_STATUS_ACTIVE_MASK);
}

unsigned rks_hdr_free(unsigned int_free, unsigned fp_free) {
  return ((int_free << RKS_FREE_INT_SHIFT) & RKS_FREE_INT_MASK) |
         ((fp_free << RKS_FREE_FP_SHIFT) & RKS_FREE_FP_MASK);
}

#ifdef __cplusplus
}
#endif
