// Rakvere-SMT top-level testbench models

#include <inttypes.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rks_fpu.h"
#include "rks_model.h"

#define MAX_THREADS 4
#define MEM_BASE 0x80000000ULL
#define MEM_SIZE 0x400000ULL
#define FE_QUEUE 32
#define RAS_DEPTH 8
#define LQ_SIZE 16
#define SQ_SIZE 16
#define RSP_PIPE 8
#define MAX_FILLS 64
#define MAX_PREG 256
#define STORE_FIFO 256
#define IRQ_HISTORY 64
#define MAX_ERRORS 20

// Configuration from plusargs
typedef struct {
  int threads;                 // threads of the build
  int rb_depth;
  uint64_t seed;
  int mispredict_permille;     // injected on conditional branches and JALR
  int jal_mispredict_permille; // injected on JAL, which recovers without a checkpoint
  int turnaround;              // cycles from redirect to the first correct-path slot
  int slot_empty_percent;      // chance that a decode slot stays empty
  int starve_percent;          // chance that a starvation period starts in a cycle
  int starve_length;
  int miss_percent;            // random misses outside the cold region
  int miss_latency;
  int release_block_percent;   // chance that st_release_ready_i is low
  int drain_delay;             // largest drain delay in cycles
  int mtime_divider;
  int ext_irq_percent;         // toggling of the external lines, never enabled
  int x0_valid;                // present x0 as a valid register 0
  int viol_permille;           // injected memory-order violations per hit
  int fill_gap;                // cycles within which the load port must fall idle
  int fe_start;                // cycles after reset before the front end presents uops
  int measure_from;            // first cycle of the IPC measurement
  int measure_cycles;          // length of the IPC measurement, 0 for none
  int progress_bound;          // longest rename gap of a thread with work, 0 for no check
  int susp_watch;              // follow suspensions through STATUS reads
  int window;                  // programmed window length
  int window_reset;            // length of the first window after reset
  int mispredict_threads;      // threads that get injected mispredicts, a bit mask
  int hold_wrong_path;         // stop fetch after an injected mispredict until the redirect
  int loss_check;              // count rename cycles lost during recoveries
  int min_recoveries;          // recoveries the loss check must judge
  int free_sample;             // FREE reads are sampled for the reserve-limit share
  int rob_part;                // ROB entries per thread with every thread active
  int shared_regs;             // integer registers beyond the architectural ones
  int queue_cap;               // per-thread issue-queue cap after reset
  int iq_size;
  int lq_size;
  int sq_size;
  int ckpt_per_thread;
  int num_ckpt;
  int has_fp;                  // the build has F and D
} tb_cfg_t;

// Front-end thread
typedef struct {
  int used;
  int credits;
  uint64_t fetch_pc;
  int fetch_stopped;
  int resume_cycle;
  rks_uop_t queue[FE_QUEUE];
  int head;
  int count;
  uint64_t ras[RAS_DEPTH];
  int ras_top;
  int injected[FE_QUEUE];
  uint64_t injected_target[FE_QUEUE];
  int starved_until;
  int held;               // fetch stopped after an injected mispredict
  uint64_t held_target;   // the redirect that mispredict will bring
  uint64_t held_pc;       // the injected branch itself
} fe_thread_t;

// Load-queue entry as seen by the LSU
typedef struct {
  int live;
  int robid;
  int amo;
  int waiting_sq;     // SQ entry whose data the load waits for, or -1
} lq_entry_t;

typedef struct {
  int addr_valid;
  int data_valid;
  int exc;
  int released;
  int robid;
  uint64_t addr;
  int size;
  uint64_t data;
  uint64_t drain_cycle;
} sq_entry_t;

typedef struct {
  int valid;
  int tid;
  int lq_idx;
  int kind;
  uint64_t data;
  int exc_valid;
  int exc_cause;
  uint64_t tval;
} ld_rsp_t;

typedef struct {
  int valid;
  int tid;
  int sq_idx;
  int exc_valid;
  int exc_cause;
  uint64_t tval;
} st_rsp_t;

typedef struct {
  int valid;
  int tid;
  int lq_idx;
  uint64_t ready_cycle;
  uint64_t addr;
  int size;
  int usign;
  int sq_idx;
  int sq_any;
} fill_t;

typedef struct {
  lq_entry_t lq[LQ_SIZE];
  int lq_head;
  sq_entry_t sq[SQ_SIZE];
  int sq_release;     // next entry to release
  int sq_drain;       // oldest released entry not yet drained
  int release_ready;
  int drain_now;
  int reservation_valid;
  uint64_t reservation_addr;
  uint64_t msip;
  uint64_t mtimecmp;
  int irq_ext;
} lsu_thread_t;

// Expected and seen stores for the release check
typedef struct {
  uint64_t addr;
  int size;
  uint64_t data;
} store_rec_t;

typedef struct {
  store_rec_t items[STORE_FIFO];
  int head;
  int count;
} store_fifo_t;

typedef struct {
  rks_hart_t hart;
  int used;
  int done;
  uint64_t tohost_value;
  uint64_t commits;
  uint64_t first_commit;
  uint64_t done_cycle;
  uint64_t last_commit;
  uint64_t irq_history[IRQ_HISTORY];
  store_fifo_t expected;
  store_fifo_t seen;
  int redirect_cycle;     // last mispredict redirect, or -1
  int redirect_pending;
  int presented_on_time;  // correct-path uops presented in the cycle after the redirect
  uint64_t redirect_pc;
  int injected_seen;      // an injected mispredict was renamed since the last redirect
  uint64_t injected_target;
  int injected_ckpt;      // and it was shown to get a checkpoint
  int judge;              // the recovery under way is of that mispredict
  int window_lost;        // idle rename cycles of the current recovery window, by class
  int window_undecided;
  int window_cycles;
  int window_offsets;     // RN1 cycles after resolution with a lost or undecided rename
} chk_thread_t;

static tb_cfg_t cfg;
static uint64_t rng_state;
static uint64_t cycle;
static int errors;
static int reported;

static rks_mem_t lsu_mem;
static rks_mem_t iss_mem;
static rks_image_t images[MAX_THREADS];
static char elf_paths[MAX_THREADS][512];

static fe_thread_t fe[MAX_THREADS];
static rks_uop_t slot_uop[4];
static int slot_valid[4];

static lsu_thread_t lsu[MAX_THREADS];
static ld_rsp_t ld_pipe[RSP_PIPE];
static st_rsp_t st_pipe[RSP_PIPE];
static int ld_issue_history[RSP_PIPE];
static fill_t fills[MAX_FILLS];
static ld_rsp_t ld_out;
static st_rsp_t st_out;
static int fill_pending_out;
static int gap_open;
static uint64_t gap_deadline;
static uint64_t gap_violations;
static int viol_valid_out;
static int viol_tid_out;
static int viol_lq_out;

static chk_thread_t chk[MAX_THREADS];
static uint64_t prf[2][MAX_PREG];
static int irq_out[MAX_THREADS];

// Measurements
static uint64_t mispredicts;
static uint64_t latency_hist[16];
static uint64_t waiting_cycles[2];
static uint64_t idle_cycles[2];
static uint64_t idle_by_offset[8];
static uint64_t recoveries_fe_late;
static int latency_hist_over;
static uint64_t redirects_by_cause[8];
static uint64_t fills_sent;
static uint64_t misses_sent;
static uint64_t releases;
static uint64_t violations;
static int buffered_prev[MAX_THREADS];
static int credit_now[MAX_THREADS];
static int64_t flushed_at[MAX_THREADS];
static uint64_t credit_starved[MAX_THREADS];

// IPC measurement over a fixed cycle budget
static uint64_t measure_commits[MAX_THREADS];
static uint64_t free_samples;
static uint64_t free_at_limit;
static uint64_t free_sum;

// Rename progress of threads with buffered uops
static uint64_t progress_gap[MAX_THREADS];
static uint64_t progress_max[MAX_THREADS];

// Suspension watch, in the block's cycle count
#define RENAME_RING 2048
#define MISPREDICT_RING 32
#define COINCIDE_FIRST (-2)
#define COINCIDE_LAST 8
#define SUSP_FIRST 5       // first window cycle of a suspension
#define PRIO_DELAY 1       // the pick reads the priority order registered a cycle earlier
#define PICK_TO_TRACE 2    // a group picked in RN0 shows on the rename trace two cycles later
typedef struct {
  int calibrated;
  int64_t offset;                          // block cycle minus model cycle
  int64_t renames[MAX_THREADS][RENAME_RING];
  int rename_head[MAX_THREADS];
  int64_t mispredicts[MAX_THREADS][MISPREDICT_RING];
  int mispredict_head[MAX_THREADS];
  int64_t last_window;                     // window of the last STATUS read, or -1
  int last_tid;                            // thread suspended in it, or -1
  int64_t block_from[MAX_THREADS];         // renames of the thread forbidden in [from, to]
  int64_t block_to[MAX_THREADS];
  int64_t resume_after[MAX_THREADS];       // first rename after this cycle is measured
  uint64_t suspensions[MAX_THREADS];
  uint64_t windows_read;
  uint64_t windows_missed;
  uint64_t coincide[MAX_THREADS][COINCIDE_LAST - COINCIDE_FIRST + 1];
  int64_t last_before_max;                 // latest rename before the blocked range, by offset
  int64_t first_after_min;                 // earliest rename after it, by offset
  int64_t first_after_max;
  uint64_t resumes;
} susp_watch_t;
static susp_watch_t sw;

// Random numbers from a fixed seed
static uint64_t rnd(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static int chance(int percent) {
  return (int)(rnd() % 100) < percent;
}

static int chance_permille(int permille) {
  return (int)(rnd() % 1000) < permille;
}

static void error(const char *format, ...) {
  va_list args;
  errors++;
  if (errors > MAX_ERRORS) {
    return;
  }
  printf("ERROR: cycle %" PRIu64 ": ", cycle);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
}

static int fifo_push(store_fifo_t *f, store_rec_t rec) {
  if (f->count == STORE_FIFO) {
    return 0;
  }
  f->items[(f->head + f->count) % STORE_FIFO] = rec;
  f->count++;
  return 1;
}

static store_rec_t fifo_pop(store_fifo_t *f) {
  store_rec_t rec = f->items[f->head];
  f->head = (f->head + 1) % STORE_FIFO;
  f->count--;
  return rec;
}

// ---------------------------------------------------------------------------
// Uop flow per thread, for the rename-loss check
// ---------------------------------------------------------------------------

// Presented uops are renamed in order, so the rename trace's counts name them.
// Counts are cumulative, and a snapshot is kept at the end of every cycle. A
// squash that kills renamed uops leaves a fence at the first uop presented
// after its redirect. The killed uops are found at the next commit, which is
// either the oldest uop not yet committed or the first uop after a fence, and
// until then the thread's counts are unsure.
#define FLOW_RING 4096
#define SNAP_RING 16
#define FENCES 8
enum {
  FLOW_DST = 1, FLOW_LOAD = 2, FLOW_STORE = 4, FLOW_INT_QUEUE = 8, FLOW_CKPT = 16,
  FLOW_INJECTED = 32, FLOW_INT_DST = 64, FLOW_SERIAL = 128
};
typedef struct {
  int64_t presented;
  int64_t renamed;
  int64_t renamed_dst;
  int64_t renamed_load;
  int64_t renamed_store;
  int64_t renamed_int;       // uops of the integer queues
  int64_t renamed_int_dst;   // of which with a destination
  int64_t renamed_ckpt;
  int64_t renamed_serial;
  int64_t committed;
  int64_t committed_dst;
  int64_t committed_load;
  int64_t committed_store;
  int64_t committed_int;
  int64_t committed_int_dst;
  int64_t committed_ckpt;
  int64_t committed_serial;
  int64_t loads_issued;
  int64_t drained;
  int64_t unsure;            // a fence is open
} flow_count_t;

static uint8_t flow_uop[MAX_THREADS][FLOW_RING];
static uint64_t flow_pc[MAX_THREADS][FLOW_RING];
static uint64_t flow_target[MAX_THREADS][FLOW_RING];   // redirect an injected mispredict brings
static int64_t flow_next[MAX_THREADS];           // oldest uop neither committed nor killed
static int64_t fence_at[MAX_THREADS][FENCES];
static int fence_count[MAX_THREADS];
static int fence_due[MAX_THREADS];
static flow_count_t flow_now[MAX_THREADS];
static flow_count_t flow_snap[SNAP_RING][MAX_THREADS];
static int64_t alu_writes_now;
static int64_t alu_writes_snap[SNAP_RING];
static int flow_exact[MAX_THREADS];
static int flow_flush[MAX_THREADS];

// Loss check results: window cycles are RN1 cycles from resolution to the
// recovering thread's first correct-path rename
static uint64_t loss_windows;
static uint64_t loss_window_cycles;
static uint64_t loss_lost;
static uint64_t loss_undecided;
static uint64_t loss_not_admissible;
static uint64_t loss_skipped;
static uint64_t loss_other_idle[3];
static uint64_t loss_by_offset[8];        // lost or undecided, by RN1 cycle after resolution
static int loss_printed;

static void flow_reset(void) {
  memset(flow_now, 0, sizeof(flow_now));
  memset(flow_snap, 0, sizeof(flow_snap));
  alu_writes_now = 0;
  memset(alu_writes_snap, 0, sizeof(alu_writes_snap));
  for (int t = 0; t < MAX_THREADS; t++) {
    flow_exact[t] = 1;
    flow_flush[t] = 0;
    flow_next[t] = 0;
    fence_count[t] = 0;
    fence_due[t] = 0;
  }
}

static void flow_present(int t, const rks_uop_t *u, int injected, uint64_t target) {
  int flags = 0;
  int int_dst = u->dst.valid && u->dst.rclass == RC_INT && u->dst.idx != 0;
  flags |= int_dst ? FLOW_DST : 0;
  flags |= u->uclass == UC_LOAD || u->uclass == UC_AMO ? FLOW_LOAD : 0;
  flags |= u->uclass == UC_STORE ? FLOW_STORE : 0;
  flags |= (flags & (FLOW_LOAD | FLOW_STORE)) ? 0 : FLOW_INT_QUEUE;
  flags |= (flags & FLOW_INT_QUEUE) && int_dst ? FLOW_INT_DST : 0;
  flags |= u->ckpt_req ? FLOW_CKPT : 0;
  flags |= injected ? FLOW_INJECTED : 0;
  flags |= u->serialize ? FLOW_SERIAL : 0;
  flow_uop[t][flow_now[t].presented % FLOW_RING] = (uint8_t)flags;
  flow_pc[t][flow_now[t].presented % FLOW_RING] = u->pc;
  flow_target[t][flow_now[t].presented % FLOW_RING] = target;
  flow_now[t].presented++;
}

static const flow_count_t *flow_at(int64_t at, int t) {
  return &flow_snap[(at % SNAP_RING + SNAP_RING) % SNAP_RING][t];
}

// Checkpoints in use can only be fewer than branches renamed and not committed,
// because a correct resolution releases its checkpoint before the commit
static int flow_ckpt_free(int t, int64_t before) {
  int64_t total = 0;
  int64_t own = 0;
  for (int u = 0; u < cfg.threads; u++) {
    int64_t renamed = u == t ? before : flow_now[u].renamed_ckpt;
    int64_t used = renamed - flow_at((int64_t)cycle - 2, u)->committed_ckpt;
    total += used;
    own = u == t ? used : own;
  }
  return own < cfg.ckpt_per_thread && total < cfg.num_ckpt;
}

// Consume the renamed uops of a trace cycle
static void flow_rename(int t, int count) {
  for (int i = 0; i < count; i++) {
    flow_count_t *f = &flow_now[t];
    if (f->renamed >= f->presented) {
      flow_exact[t] = 0;
      return;
    }
    int flags = flow_uop[t][f->renamed % FLOW_RING];
    if (flags & FLOW_INJECTED) {
      if (!chk[t].injected_seen) {
        chk[t].injected_seen = 1;
        chk[t].injected_target = flow_target[t][f->renamed % FLOW_RING];
        chk[t].injected_ckpt = (flags & FLOW_CKPT) && flow_ckpt_free(t, f->renamed_ckpt);
      }
    }
    f->renamed++;
    f->renamed_dst += (flags & FLOW_DST) != 0;
    f->renamed_load += (flags & FLOW_LOAD) != 0;
    f->renamed_store += (flags & FLOW_STORE) != 0;
    f->renamed_int += (flags & FLOW_INT_QUEUE) != 0;
    f->renamed_int_dst += (flags & FLOW_INT_DST) != 0;
    f->renamed_ckpt += (flags & FLOW_CKPT) != 0;
    f->renamed_serial += (flags & FLOW_SERIAL) != 0;
  }
}

// Count one uop as gone from the thread, retired or killed
static void flow_leave(int t, int64_t seq) {
  flow_count_t *f = &flow_now[t];
  int flags = flow_uop[t][seq % FLOW_RING];
  int load = (flags & FLOW_LOAD) != 0;
  int store = (flags & FLOW_STORE) != 0;
  f->committed++;
  f->committed_dst += (flags & FLOW_DST) != 0;
  f->committed_load += load;
  f->committed_store += store;
  f->committed_int += (flags & FLOW_INT_QUEUE) != 0;
  f->committed_int_dst += (flags & FLOW_INT_DST) != 0;
  f->committed_ckpt += (flags & FLOW_CKPT) != 0;
  f->committed_serial += (flags & FLOW_SERIAL) != 0;
}

// Find the renamed uop of a commit slot, taking every uop before it as killed
static void flow_commit(int t, uint64_t pc) {
  int64_t seq = flow_next[t];
  if (!flow_exact[t]) {
    return;
  }
  if (seq >= flow_now[t].renamed || flow_pc[t][seq % FLOW_RING] != pc) {
    int found = -1;
    for (int i = 0; i < fence_count[t] && found < 0; i++) {
      int64_t at = fence_at[t][i];
      if (at >= seq && at < flow_now[t].renamed && flow_pc[t][at % FLOW_RING] == pc) {
        found = i;
      }
    }
    if (found < 0) {
      flow_exact[t] = 0;
      return;
    }
    for (int64_t k = seq; k < fence_at[t][found]; k++) {
      flow_leave(t, k);
    }
    seq = fence_at[t][found];
  }
  flow_leave(t, seq);
  flow_next[t] = seq + 1;

  // Drop the fences now behind the oldest uop
  int kept = 0;
  for (int i = 0; i < fence_count[t]; i++) {
    if (fence_at[t][i] > seq) {
      fence_at[t][kept++] = fence_at[t][i];
    }
  }
  fence_count[t] = kept;
  flow_now[t].unsure = kept > 0;
}

static void flow_snapshot(void) {
  for (int t = 0; t < cfg.threads; t++) {
    flow_snap[cycle % SNAP_RING][t] = flow_now[t];
  }
  alu_writes_snap[cycle % SNAP_RING] = alu_writes_now;
}

// Admissibility of the head uop of thread u at RN0 cycle p, from what the
// ports showed. Returns 2 when every condition is shown, 1 when every one
// but queue room is, 0 otherwise. The conditions follow the admission rules
// of the specification with every release taken as late as it may be seen:
// picks up to p - 1 (trace p + 1), commits seen up to p - 2, ALU writes and
// load issues seen up to p + 1 and p. Not seen at the ports: the free-list
// pre-pick queue, which is taken to hold a register while many are free.
static int flow_admissible(int u, int64_t p) {
  const flow_count_t *picked = flow_at(p + 1, u);
  const flow_count_t *released = flow_at(p - 2, u);
  const flow_count_t *presented = flow_at(p - 1, u);

  // Head uop in the rename buffer, with counts that are sure
  if (!fe[u].used || !flow_exact[u] || presented->presented - picked->renamed < 1) {
    return 0;
  }
  for (int64_t at = p - 2; at <= p + 1; at++) {
    if (flow_at(at, u)->unsure) {
      return 0;
    }
  }
  int head = flow_uop[u][picked->renamed % FLOW_RING];

  // Not behind a serializing uop that has not retired
  if (picked->renamed_serial - released->committed_serial > 0) {
    return 0;
  }

  // ROB partition, one entry kept free, and the LQ and SQ without a wrap bit
  if (picked->renamed - released->committed > cfg.rob_part - 2) {
    return 0;
  }
  if ((head & FLOW_LOAD) && picked->renamed_load - released->committed_load > cfg.lq_size - 2) {
    return 0;
  }
  if ((head & FLOW_STORE) && picked->renamed_store - released->drained > cfg.sq_size - 2) {
    return 0;
  }

  // Registers: the group may take k when free - k covers every other thread's reserve
  if (head & FLOW_DST) {
    int64_t in_flight = 0;
    int64_t reserves = 0;
    for (int v = 0; v < cfg.threads; v++) {
      in_flight += flow_at(p + 1, v)->renamed_dst - flow_at(p - 2, v)->committed_dst;
      int64_t low = flow_at(p - 1, v)->renamed_dst - flow_at(p, v)->committed_dst;
      for (int64_t at = p - 2; at <= p + 1; at++) {
        low = flow_at(at, v)->unsure || !flow_exact[v] ? 0 : low;
      }
      if (v != u && low < 4) {
        reserves += 4 - low;
      }
    }
    if (cfg.shared_regs - in_flight - 1 < reserves) {
      return 0;
    }
  }

  // Queue room: entries leave the integer queues at select, seen as a write three
  // cycles later for uops with a destination, and the memory queue at issue
  int64_t own = 0;
  int64_t total = 0;
  if (head & FLOW_INT_QUEUE) {
    int64_t with_dst = 0;
    for (int v = 0; v < cfg.threads; v++) {
      const flow_count_t *a = flow_at(p + 1, v);
      const flow_count_t *b = flow_at(p - 2, v);
      int64_t mine = a->renamed_int - b->committed_int;
      int64_t no_dst = (a->renamed_int - a->renamed_int_dst) -
                       (b->committed_int - b->committed_int_dst);
      own = v == u ? mine : own;
      with_dst += a->renamed_int_dst;
      total += no_dst > 0 ? no_dst : 0;
    }
    with_dst -= alu_writes_snap[((p + 1) % SNAP_RING + SNAP_RING) % SNAP_RING];
    total += with_dst;
  } else {
    for (int v = 0; v < cfg.threads; v++) {
      const flow_count_t *a = flow_at(p + 1, v);
      int64_t mine = (a->renamed_load - flow_at(p, v)->loads_issued) +
                     (a->renamed_store - flow_at(p - 2, v)->committed_store);
      own = v == u ? mine : own;
      total += mine;
    }
  }
  own = own < total ? own : total;
  return own <= cfg.queue_cap - 1 && total <= cfg.iq_size - 1 ? 2 : 1;
}

// Judge one trace cycle: inside a recovery window of a thread, an idle cycle
// is lost when another thread was shown admissible at its RN0 cycle
static void loss_cycle(int valid, int count) {
  int64_t p = (int64_t)cycle - 2;
  int idle = !(valid && count > 0);
  int rec = -1;
  for (int t = 0; t < cfg.threads; t++) {
    if (chk[t].redirect_pending && (int64_t)cycle >= chk[t].redirect_cycle) {
      rec = t;
    }
  }
  if (p < SNAP_RING) {
    return;
  }
  int best = 0;
  if (idle) {
    for (int u = 0; u < cfg.threads; u++) {
      if (u != rec) {
        int shown = flow_admissible(u, p);
        best = shown > best ? shown : best;
      }
    }
  }
  if (rec < 0) {
    loss_other_idle[best] += idle;
    return;
  }
  chk_thread_t *c = &chk[rec];
  int offset = (int)cycle - c->redirect_cycle;
  c->window_cycles++;
  if (idle && best > 0) {
    c->window_offsets |= 1 << (offset < 7 ? offset : 7);
  }
  if (idle && best == 2) {
    c->window_lost++;
  } else if (idle && best == 1) {
    c->window_undecided++;
  } else if (idle) {
    loss_not_admissible++;
  }
}

// Close a recovery window at the recovering thread's first correct-path rename
static void loss_close(int t, int judged) {
  chk_thread_t *c = &chk[t];
  if (!judged) {
    loss_skipped++;
  } else {
    loss_windows++;
    loss_window_cycles += (uint64_t)c->window_cycles;
    loss_lost += (uint64_t)c->window_lost;
    loss_undecided += (uint64_t)c->window_undecided;
    for (int k = 0; k < 8; k++) {
      loss_by_offset[k] += (uint64_t)((c->window_offsets >> k) & 1);
    }
    if ((c->window_lost || c->window_undecided) && loss_printed++ < 5) {
      printf("INFO: cycle %" PRIu64 ": recovery of thread %d (redirect at cycle %d) lost %d and "
             "left %d undecided of %d rename cycles\n", cycle, t, c->redirect_cycle,
             c->window_lost, c->window_undecided, c->window_cycles);
    }
  }
  c->window_lost = 0;
  c->window_undecided = 0;
  c->window_cycles = 0;
  c->window_offsets = 0;
}

// ---------------------------------------------------------------------------
// Configuration and reset
// ---------------------------------------------------------------------------

void tb_config(const char *key, long long value) {
  struct { const char *name; int *field; } table[] = {
    {"threads", &cfg.threads},
    {"rb_depth", &cfg.rb_depth},
    {"mispredict", &cfg.mispredict_permille},
    {"jal_mispredict", &cfg.jal_mispredict_permille},
    {"turnaround", &cfg.turnaround},
    {"slot_empty", &cfg.slot_empty_percent},
    {"starve", &cfg.starve_percent},
    {"starve_length", &cfg.starve_length},
    {"miss", &cfg.miss_percent},
    {"miss_latency", &cfg.miss_latency},
    {"release_block", &cfg.release_block_percent},
    {"drain_delay", &cfg.drain_delay},
    {"mtime_divider", &cfg.mtime_divider},
    {"ext_irq", &cfg.ext_irq_percent},
    {"x0_valid", &cfg.x0_valid},
    {"viol", &cfg.viol_permille},
    {"fill_gap", &cfg.fill_gap},
    {"fe_start", &cfg.fe_start},
    {"measure_from", &cfg.measure_from},
    {"measure_cycles", &cfg.measure_cycles},
    {"progress_bound", &cfg.progress_bound},
    {"susp_watch", &cfg.susp_watch},
    {"window", &cfg.window},
    {"window_reset", &cfg.window_reset},
    {"mispredict_threads", &cfg.mispredict_threads},
    {"hold_wrong_path", &cfg.hold_wrong_path},
    {"loss_check", &cfg.loss_check},
    {"min_recoveries", &cfg.min_recoveries},
    {"free_sample", &cfg.free_sample},
    {"rob_part", &cfg.rob_part},
    {"shared_regs", &cfg.shared_regs},
    {"queue_cap", &cfg.queue_cap},
    {"iq_size", &cfg.iq_size},
    {"lq_size", &cfg.lq_size},
    {"sq_size", &cfg.sq_size},
    {"ckpt_per_thread", &cfg.ckpt_per_thread},
    {"num_ckpt", &cfg.num_ckpt},
    {"has_fp", &cfg.has_fp},
  };
  if (strcmp(key, "seed") == 0) {
    cfg.seed = (uint64_t)value;
    return;
  }
  for (size_t i = 0; i < sizeof(table) / sizeof(table[0]); i++) {
    if (strcmp(key, table[i].name) == 0) {
      *table[i].field = (int)value;
      return;
    }
  }
  error("unknown configuration key %s", key);
}

void tb_defaults(void) {
  memset(&cfg, 0, sizeof(cfg));
  cfg.threads = 4;
  cfg.rb_depth = 8;
  cfg.seed = 1;
  cfg.mispredict_permille = 20;
  cfg.jal_mispredict_permille = 0;
  cfg.slot_empty_percent = 10;
  cfg.starve_length = 40;
  cfg.miss_percent = 2;
  cfg.miss_latency = 300;
  cfg.release_block_percent = 10;
  cfg.drain_delay = 8;
  cfg.mtime_divider = 16;
  cfg.fill_gap = 3;
  cfg.window = 8000;
  cfg.window_reset = 8000;
  cfg.mispredict_threads = 0xf;
  for (int t = 0; t < MAX_THREADS; t++) {
    elf_paths[t][0] = 0;
  }
}

// Name the program of a thread; an empty name leaves the thread idle
void tb_program(int tid, const char *path) {
  if (tid < 0 || tid >= MAX_THREADS) {
    error("program for thread %d out of range", tid);
    return;
  }
  snprintf(elf_paths[tid], sizeof(elf_paths[tid]), "%s", path);
}

static int load_all(rks_mem_t *mem) {
  memset(mem->bytes, 0, mem->size);
  for (int t = 0; t < MAX_THREADS; t++) {
    if (elf_paths[t][0] && !rks_elf_load(elf_paths[t], mem, &images[t])) {
      return 0;
    }
  }
  return 1;
}

// ---------------------------------------------------------------------------
// FP pipes
// ---------------------------------------------------------------------------

#define FP_PORTS 2
#define FP_RING 32
#define FP0_LATENCY 4
#define FP1_LATENCY 2
#define FPDIV_LATENCY 20

typedef struct {
  int valid;
  uint64_t data;
  int fflags;
} fp_result_t;

static fp_result_t fp_pipe[FP_PORTS][FP_RING];
static fp_result_t fp_out[FP_PORTS];
static int64_t fp_div_cycle;
static uint64_t fp_requests[FP_PORTS];

// Latest request of each ROB id, for the commit check
typedef struct {
  int valid;
  int op;
  int rm;
  int fflags;
} fp_issued_t;

static fp_issued_t fp_issued[MAX_THREADS][256];
static uint64_t fp_divides;

static void fp_reset(void) {
  memset(fp_pipe, 0, sizeof(fp_pipe));
  memset(fp_out, 0, sizeof(fp_out));
  memset(fp_requests, 0, sizeof(fp_requests));
  memset(fp_issued, 0, sizeof(fp_issued));
  fp_div_cycle = -1;
  fp_divides = 0;
}

static int fp_int_result(int op) {
  return op == FP_EQ || op == FP_LT || op == FP_LE || op == FP_CLASS || op == FP_MV_X_F ||
         op == FP_CVT_X_F;
}

// A request in cycle c is answered in c + latency, whatever the block does later
void tb_fp_issue(int port, int valid, int tid, int robid, int op, int dbl, int rm, int usign,
                 int word, long long a, long long b, long long c, int pdst_valid,
                 int pdst_rclass, int pdst_preg) {
  (void)pdst_preg;
  if (!valid) {
    return;
  }
  if (tid >= cfg.threads || !fe[tid].used) {
    error("FP port %d issue of idle thread %d", port, tid);
    return;
  }
  if (op < FP_ADD || op > FP_CVT_F_X) {
    error("FP port %d issue of unknown operation %d", port, op);
    return;
  }

  // Port rules: operations by port, resolved rounding mode, result class
  if ((op <= FP_NMADD) != (port == 0)) {
    error("FP operation %d issued to port %d", op, port);
  }
  if (rks_fpu_uses_rm(op) && rm > RM_RMM) {
    error("FP port %d operation %d issued with rounding mode %d", port, op, rm);
  }
  if (pdst_valid && pdst_rclass != (fp_int_result(op) ? RC_INT : RC_FP)) {
    error("FP port %d operation %d writes register class %d", port, op, pdst_rclass);
  }
  int divide = op == FP_DIV || op == FP_SQRT;
  int latency = port == 0 ? FP0_LATENCY : divide ? FPDIV_LATENCY : FP1_LATENCY;
  if (divide) {
    if (fp_div_cycle >= 0 && (int64_t)cycle - fp_div_cycle < FPDIV_LATENCY) {
      error("FP divide or square root issued %" PRId64 " cycles after the previous one",
            (int64_t)cycle - fp_div_cycle);
    }
    fp_div_cycle = (int64_t)cycle;
    fp_divides++;
  }
  fp_result_t *r = &fp_pipe[port][(cycle + (uint64_t)latency) % FP_RING];
  if (r->valid) {
    error("FP port %d: two results fall in cycle %" PRIu64, port, cycle + (uint64_t)latency);
  }
  r->valid = 1;
  r->fflags = rks_fpu(op, dbl, rm, word, usign, (uint64_t)a, (uint64_t)b, (uint64_t)c, &r->data);
  fp_issued_t issued = {1, op, rm, r->fflags};
  fp_issued[tid][robid & 255] = issued;
  fp_requests[port]++;
}

// A retiring FP operation must have been issued with the model's operation and
// resolved rounding mode, and the pipe's flags for it must be the model's
static void fp_commit(int tid, int robid, uint64_t pc, const rks_step_t *step) {
  if (step->uclass != UC_FP_FMA && step->uclass != UC_FP_MISC && step->uclass != UC_FP_DIV) {
    return;
  }
  fp_issued_t seen = fp_issued[tid][robid & 255];
  fp_issued[tid][robid & 255].valid = 0;
  if (!seen.valid) {
    error("thread %d pc 0x%" PRIx64 ": FP operation retired without an FP port request", tid, pc);
    return;
  }
  if (seen.op != step->fp_op) {
    error("thread %d pc 0x%" PRIx64 ": FP port request of operation %d, expected %d", tid, pc,
          seen.op, step->fp_op);
  } else if (rks_fpu_uses_rm(seen.op) && seen.rm != step->fp_rm) {
    error("thread %d pc 0x%" PRIx64 ": FP port request with rounding mode %d, expected %d", tid,
          pc, seen.rm, step->fp_rm);
  }
  if (seen.fflags != step->fflags) {
    error("thread %d pc 0x%" PRIx64 ": FP port returned fflags 0x%02x, expected 0x%02x", tid, pc,
          seen.fflags, step->fflags);
  }
}

void tb_fp_rsp(int port, int *valid, long long *data, int *fflags) {
  *valid = fp_out[port].valid;
  *data = (long long)fp_out[port].data;
  *fflags = fp_out[port].fflags;
}

static void fp_cycle_end(uint64_t now) {
  for (int p = 0; p < FP_PORTS; p++) {
    fp_out[p] = fp_pipe[p][now % FP_RING];
    memset(&fp_pipe[p][now % FP_RING], 0, sizeof(fp_result_t));
  }
}

// Reset every model, as the block is reset
int tb_reset(void) {
  static int allocated;
  if (!allocated) {
    if (!rks_mem_init(&lsu_mem, MEM_BASE, MEM_SIZE) ||
        !rks_mem_init(&iss_mem, MEM_BASE, MEM_SIZE)) {
      error("out of memory");
      return 0;
    }
    allocated = 1;
  }
  rng_state = cfg.seed * 0x9e3779b97f4a7c15ULL + 1;
  if (!load_all(&lsu_mem) || !load_all(&iss_mem)) {
    error("cannot load the programs");
    return 0;
  }

  memset(fe, 0, sizeof(fe));
  memset(lsu, 0, sizeof(lsu));
  memset(chk, 0, sizeof(chk));
  for (int t = 0; t < MAX_THREADS; t++) {
    buffered_prev[t] = 0;
    credit_now[t] = 0;
    flushed_at[t] = -1;
  }
  memset(ld_pipe, 0, sizeof(ld_pipe));
  memset(st_pipe, 0, sizeof(st_pipe));
  memset(ld_issue_history, 0, sizeof(ld_issue_history));
  memset(fills, 0, sizeof(fills));
  memset(slot_valid, 0, sizeof(slot_valid));
  memset(&ld_out, 0, sizeof(ld_out));
  memset(&st_out, 0, sizeof(st_out));
  memset(irq_out, 0, sizeof(irq_out));
  fill_pending_out = 0;
  gap_open = 0;
  viol_valid_out = 0;
  fp_reset();
  cycle = 0;
  memset(measure_commits, 0, sizeof(measure_commits));
  free_samples = 0;
  free_at_limit = 0;
  free_sum = 0;
  memset(progress_gap, 0, sizeof(progress_gap));
  memset(&sw, 0, sizeof(sw));
  flow_reset();
  sw.last_window = -1;
  sw.last_tid = -1;
  sw.last_before_max = INT64_MIN;
  sw.first_after_min = INT64_MAX;
  sw.first_after_max = INT64_MIN;
  for (int t = 0; t < MAX_THREADS; t++) {
    sw.block_from[t] = -1;
    sw.block_to[t] = -2;
    sw.resume_after[t] = -1;
  }

  for (int t = 0; t < cfg.threads; t++) {
    int used = elf_paths[t][0] != 0;
    fe[t].used = used;
    fe[t].credits = cfg.rb_depth;
    fe[t].resume_cycle = cfg.fe_start;
    fe[t].fetch_pc = used ? images[t].entry : 0;
    fe[t].fetch_stopped = !used;
    lsu[t].mtimecmp = ~0ULL;
    lsu[t].release_ready = 1;
    for (int i = 0; i < LQ_SIZE; i++) {
      lsu[t].lq[i].waiting_sq = -1;
    }
    chk[t].used = used;
    chk[t].redirect_cycle = -1;
    if (used) {
      rks_hart_reset(&chk[t].hart, &iss_mem, &images[t], (uint64_t)t);
      chk[t].hart.has_fp = cfg.has_fp;
    }
  }
  return 1;
}

// ---------------------------------------------------------------------------
// Front end
// ---------------------------------------------------------------------------

static int is_link(int idx) {
  return idx == 1 || idx == 5;
}

// Decode along the predicted path until the queue is full
static void fe_fill(int t) {
  fe_thread_t *f = &fe[t];
  while (f->used && !f->fetch_stopped && f->count < FE_QUEUE && (int)cycle >= f->resume_cycle) {
    rks_uop_t *u = &f->queue[(f->head + f->count) % FE_QUEUE];
    uint32_t raw;
    uint64_t pc = f->fetch_pc;

    if (pc == images[t].halt) {
      f->fetch_stopped = 1;
      return;
    }
    // Fetch from the LSU's memory, so code written by released stores is seen after fence.i
    if (!rks_fetch(&lsu_mem, pc, &raw)) {
      memset(u, 0, sizeof(*u));
      u->pc = pc;
      u->uclass = UC_NOP;
      u->exc_valid = 1;
      u->exc_cause = EXC_INSN_ACCESS;
      u->pred_npc = pc + 4;
      u->tid = t;
      f->count++;
      f->fetch_stopped = 1;
      return;
    }
    rks_decode(pc, raw, u);
    u->tid = t;
    uint64_t len = u->rvc ? 2 : 4;
    uint64_t seq = pc + len;
    uint64_t imm = rks_sext(u->imm, 32);
    uint64_t npc = seq;

    // Draw every injection, so that the thread mask leaves the random sequence alone
    int inject = (cfg.mispredict_threads >> t) & 1;
    int injected = 0;
    uint64_t correct = 0;
    switch (u->uclass) {
      case UC_BRANCH: {
        int taken = (int64_t)imm < 0;
        if (chance_permille(cfg.mispredict_permille) && inject) {
          correct = taken ? pc + imm : seq;
          taken = !taken;
          injected = 1;
        }
        npc = taken ? pc + imm : seq;
        break;
      }
      case UC_JAL:
        npc = pc + imm;
        if (chance_permille(cfg.jal_mispredict_permille) && inject) {
          correct = npc;
          npc = seq;
          injected = 1;
        }
        if (u->dst.valid && is_link(u->dst.idx)) {
          f->ras[f->ras_top % RAS_DEPTH] = seq;
          f->ras_top++;
        }
        break;
      case UC_JALR: {
        int ret = u->src1.valid && is_link(u->src1.idx) && !(u->dst.valid && is_link(u->dst.idx));
        if (ret && f->ras_top > 0) {
          f->ras_top--;
          npc = f->ras[f->ras_top % RAS_DEPTH];
        }
        if (chance_permille(cfg.mispredict_permille) && inject) {
          injected = npc != seq;
          correct = npc;
          npc = seq;
        }
        if (u->dst.valid && is_link(u->dst.idx)) {
          f->ras[f->ras_top % RAS_DEPTH] = seq;
          f->ras_top++;
        }
        break;
      }
      default:
        break;
    }
    u->pred_npc = npc;
    f->injected[(f->head + f->count) % FE_QUEUE] = injected;
    f->injected_target[(f->head + f->count) % FE_QUEUE] = correct;

    f->count++;
    f->fetch_pc = npc;

    // Hold the wrong path, as a front end would after a miss on the predicted path
    if (injected && cfg.hold_wrong_path) {
      f->fetch_stopped = 1;
      f->held = 1;
      f->held_target = correct;
      f->held_pc = pc;
      return;
    }
    if (u->exc_valid) {
      f->fetch_stopped = 1;
      return;
    }
  }
}

// Choose the decode slots of this cycle
static void fe_slots(void) {
  for (int t = 0; t < cfg.threads; t++) {
    fe_fill(t);
    if (fe[t].starved_until <= (int)cycle && chance(cfg.starve_percent)) {
      fe[t].starved_until = (int)cycle + 1 + (int)(rnd() % (uint64_t)(cfg.starve_length + 1));
    }
  }
  for (int t = 0; t < cfg.threads; t++) {
    if (fe[t].used && fe[t].count > 0 && fe[t].credits == 0 && (int)cycle >= fe[t].resume_cycle) {
      credit_starved[t]++;
    }
  }
  for (int s = 0; s < 4; s++) {
    int candidates[MAX_THREADS];
    int n = 0;
    slot_valid[s] = 0;
    if (chance(cfg.slot_empty_percent)) {
      continue;
    }
    for (int t = 0; t < cfg.threads; t++) {
      if (fe[t].count > 0 && fe[t].credits > 0 && fe[t].starved_until <= (int)cycle &&
          (int)cycle >= fe[t].resume_cycle) {
        candidates[n++] = t;
      }
    }
    if (n == 0) {
      continue;
    }

    // A thread resuming after a redirect goes first, so recovery is measured from R + 2
    int t = candidates[rnd() % (uint64_t)n];
    for (int i = 0; i < n; i++) {
      if (fe[candidates[i]].resume_cycle == (int)cycle) {
        t = candidates[i];
        chk[t].presented_on_time = 1;
        break;
      }
    }
    slot_uop[s] = fe[t].queue[fe[t].head];
    slot_valid[s] = 1;
    flow_present(t, &slot_uop[s], fe[t].injected[fe[t].head], fe[t].injected_target[fe[t].head]);
    fe[t].head = (fe[t].head + 1) % FE_QUEUE;
    fe[t].count--;
    fe[t].credits--;
  }
}

// ---------------------------------------------------------------------------
// Suspension watch and rename progress
// ---------------------------------------------------------------------------

// Window of a block cycle: 0 is the first window after reset, then one per
// programmed length, which takes effect at the first window boundary
static int64_t window_of(int64_t block) {
  if (block < cfg.window_reset) {
    return 0;
  }
  return 1 + (block - cfg.window_reset) / cfg.window;
}

static int64_t window_start(int64_t window) {
  return window == 0 ? 0 : cfg.window_reset + (window - 1) * (int64_t)cfg.window;
}

long long tb_now(void) {
  return (long long)cycle;
}

// Ask for a STATUS read once per window, halfway through it
int tb_status_due(void) {
  if (!cfg.susp_watch || !sw.calibrated) {
    return 0;
  }
  int64_t block = (int64_t)cycle + sw.offset;
  return block >= cfg.window_reset && (block - cfg.window_reset) % cfg.window == cfg.window / 2;
}

static void watch_status(int64_t block, uint32_t data) {
  int64_t window = window_of(block);
  if (window < 1) {
    return;
  }
  int64_t start = window_start(window);
  int valid = (int)(data & 1);
  int t = (int)((data >> 4) & 3);
  sw.windows_read++;
  if (sw.last_window >= 0 && window != sw.last_window + 1) {
    sw.windows_missed += (uint64_t)(window - sw.last_window - 1);
  }
  if (valid && t < cfg.threads) {
    if (sw.last_window == window - 1 && sw.last_tid == t) {
      error("thread %d suspended in two windows in a row (windows starting at block cycles "
            "%" PRId64 " and %" PRId64 ")", t, window_start(window - 1), start);
    }
    sw.suspensions[t]++;

    // Mispredicts of the thread resolved around the boundary that suspends it
    for (int i = 0; i < MISPREDICT_RING; i++) {
      int64_t redirect = sw.mispredicts[t][i];
      if (redirect <= 0) {
        continue;
      }
      int64_t offset = redirect - 1 + sw.offset - start;
      if (offset >= COINCIDE_FIRST && offset <= COINCIDE_LAST) {
        sw.coincide[t][offset - COINCIDE_FIRST]++;
      }
    }

    // Renames of the thread already seen inside its suspension, and the last one before it
    int64_t from = start + SUSP_FIRST + PRIO_DELAY + PICK_TO_TRACE;
    int64_t to = start + cfg.window + SUSP_FIRST - 1 + PRIO_DELAY + PICK_TO_TRACE;
    for (int i = 0; i < RENAME_RING; i++) {
      int64_t r = sw.renames[t][i];
      if (r >= from && r <= block) {
        error("thread %d renamed at block cycle %" PRId64 ", inside its suspension in the "
              "window starting at %" PRId64, t, r, start);
      } else if (r >= start - 16 && r < from && r - start > sw.last_before_max) {
        sw.last_before_max = r - start;
      }
    }
    sw.block_from[t] = from;
    sw.block_to[t] = to;
    sw.resume_after[t] = block;
  }
  sw.last_window = window;
  sw.last_tid = valid ? t : -1;
}

// Free integer registers sampled through FREE in the measurement interval. A
// sample is at the reserve limit when no more than every thread's reserve is
// free, so a thread past its own reserve can take almost nothing
static void free_sample(uint64_t setup, uint32_t count) {
  uint64_t end = (uint64_t)cfg.measure_from + (uint64_t)cfg.measure_cycles;
  if (setup < (uint64_t)cfg.measure_from || setup >= end) {
    return;
  }
  free_samples++;
  free_sum += count;
  free_at_limit += count <= 4u * (uint32_t)cfg.threads;
}

// Completed APB reads: the cycle counter calibrates the window count, STATUS
// shows the suspended thread of the setup cycle
void tb_apb_read(int addr, int data, long long setup) {
  if (addr == 0x01C && cfg.free_sample) {
    free_sample((uint64_t)setup, (uint32_t)data & 0xffff);
    return;
  }
  if (!cfg.susp_watch) {
    return;
  }
  if (addr == 0x030 && !sw.calibrated) {
    sw.offset = (int64_t)(uint32_t)data - (int64_t)setup;
    sw.calibrated = 1;
    printf("INFO: suspension watch: block cycle = model cycle %+" PRId64 "\n", sw.offset);
  } else if (addr == 0x018) {
    if (!sw.calibrated) {
      error("STATUS read before the cycle counter was read");
      return;
    }
    watch_status((int64_t)setup + sw.offset, (uint32_t)data);
  }
}

static void watch_rename(int valid, int tid, int count) {
  int renamed = valid && count > 0;

  // Rename gap of every thread with uops in the rename buffer
  for (int t = 0; t < cfg.threads; t++) {
    int buffered = cfg.rb_depth - fe[t].credits;
    if (renamed && tid == t) {
      progress_gap[t] = 0;
    } else if (fe[t].used && buffered > 0) {
      progress_gap[t]++;
    } else {
      progress_gap[t] = 0;
    }
    if (progress_gap[t] > progress_max[t]) {
      progress_max[t] = progress_gap[t];
    }
    if (cfg.progress_bound > 0 && progress_gap[t] == (uint64_t)cfg.progress_bound + 1) {
      error("thread %d had uops buffered for %d cycles without a rename", t, cfg.progress_bound);
    }
  }
  if (!renamed || !cfg.susp_watch || !sw.calibrated || tid >= cfg.threads) {
    return;
  }

  // No rename inside a suspension; measure the first one after it
  int64_t block = (int64_t)cycle + sw.offset;
  sw.renames[tid][sw.rename_head[tid]] = block;
  sw.rename_head[tid] = (sw.rename_head[tid] + 1) % RENAME_RING;
  if (block >= sw.block_from[tid] && block <= sw.block_to[tid]) {
    error("thread %d renamed at block cycle %" PRId64 ", inside its suspension %" PRId64
          " to %" PRId64, tid, block, sw.block_from[tid], sw.block_to[tid]);
  }
  if (sw.resume_after[tid] >= 0 && block > sw.block_to[tid]) {
    int64_t offset = block - (sw.block_to[tid] - (SUSP_FIRST - 1 + PRIO_DELAY + PICK_TO_TRACE));
    sw.first_after_min = offset < sw.first_after_min ? offset : sw.first_after_min;
    sw.first_after_max = offset > sw.first_after_max ? offset : sw.first_after_max;
    sw.resumes++;
    sw.resume_after[tid] = -1;
  }
}

static void watch_report(void) {
  if (cfg.measure_cycles > 0) {
    uint64_t end = (uint64_t)cfg.measure_from + (uint64_t)cfg.measure_cycles;
    for (int t = 0; t < cfg.threads; t++) {
      if (!chk[t].used) {
        continue;
      }
      printf("INFO: measure: thread %d: %" PRIu64 " commits in %d cycles from cycle %d\n", t,
             measure_commits[t], cfg.measure_cycles, cfg.measure_from);
      if (chk[t].done && chk[t].done_cycle < end) {
        error("thread %d ended at cycle %" PRIu64 ", before the measurement ended at %" PRIu64,
              t, chk[t].done_cycle, end);
      }
    }
    if (cycle < end) {
      error("the run ended at cycle %" PRIu64 ", before the measurement ended", cycle);
    }
  }
  if (cfg.free_sample) {
    if (free_samples == 0) {
      error("no FREE read completed in the measurement interval");
    } else {
      printf("INFO: measure: free list at the reserve limit (at most %d free) in %" PRIu64
             " of %" PRIu64 " samples, %.1f%%, mean %.1f free\n", 4 * cfg.threads,
             free_at_limit, free_samples, 100.0 * (double)free_at_limit / (double)free_samples,
             (double)free_sum / (double)free_samples);
    }
  }
  if (cfg.progress_bound > 0) {
    printf("INFO: progress: longest run of cycles with uops buffered and no rename:");
    for (int t = 0; t < cfg.threads; t++) {
      if (chk[t].used) {
        printf(" thread %d %" PRIu64, t, progress_max[t]);
      }
    }
    printf(", bound %d\n", cfg.progress_bound);
  }
  if (!cfg.susp_watch) {
    return;
  }
  if (!sw.calibrated || sw.windows_read == 0) {
    error("suspension watch: no cycle counter or STATUS read completed");
    return;
  }
  printf("INFO: suspension: %" PRIu64 " windows read, %" PRIu64 " missed, suspensions per"
         " thread", sw.windows_read, sw.windows_missed);
  for (int t = 0; t < cfg.threads; t++) {
    printf(" %" PRIu64, sw.suspensions[t]);
  }
  printf("\n");
  if (sw.last_before_max != INT64_MIN) {
    printf("INFO: suspension: last rename before a suspension at window cycle %" PRId64 "\n",
           sw.last_before_max);
  }
  if (sw.resumes) {
    printf("INFO: suspension: first rename after a suspension at window cycle %" PRId64
           " to %" PRId64 " of the next window (%" PRIu64 " resumes)\n", sw.first_after_min,
           sw.first_after_max, sw.resumes);
  }
  printf("INFO: coincidence: mispredicts of the suspended thread resolved in window cycle N of"
         " the window that suspends it:");
  for (int k = 0; k <= COINCIDE_LAST - COINCIDE_FIRST; k++) {
    uint64_t n = 0;
    for (int t = 0; t < cfg.threads; t++) {
      n += sw.coincide[t][k];
    }
    printf(" %d:%" PRIu64, k + COINCIDE_FIRST, n);
  }
  printf("\n");
}

int tb_coincidences(int offset) {
  int n = 0;
  if (offset < COINCIDE_FIRST || offset > COINCIDE_LAST) {
    return 0;
  }
  for (int t = 0; t < cfg.threads; t++) {
    n += (int)sw.coincide[t][offset - COINCIDE_FIRST];
  }
  return n;
}

int tb_suspensions(void) {
  uint64_t n = 0;
  for (int t = 0; t < cfg.threads; t++) {
    n += sw.suspensions[t];
  }
  return (int)n;
}

// Rename trace: a group shown in cycle c was renamed in c - 1. The redirect
// of a mispredict resolved in R is seen in R + 1, so the latency from
// resolution to the rename is c - redirect cycle.
void tb_rename(int valid, int tid, int count) {
  watch_rename(valid, tid, count);
  if (cfg.loss_check) {
    if (valid && tid < cfg.threads) {
      flow_rename(tid, count);
    }
    for (int t = 0; t < cfg.threads; t++) {
      if (flow_flush[t]) {
        flow_now[t].presented = flow_now[t].renamed;
        flow_flush[t] = 0;
        if (fence_due[t] && fence_count[t] == FENCES) {
          flow_exact[t] = 0;
        } else if (fence_due[t]) {
          fence_at[t][fence_count[t]++] = flow_now[t].renamed;
          flow_now[t].unsure = 1;
        }
        fence_due[t] = 0;
      }
    }
    int closing = 0;
    for (int t = 0; t < cfg.threads; t++) {
      closing |= chk[t].redirect_pending && (int)cycle > chk[t].redirect_cycle && valid &&
                 tid == t && count > 0;
    }
    if (!closing) {
      loss_cycle(valid, count);
    }
  }
  for (int t = 0; t < cfg.threads; t++) {
    chk_thread_t *c = &chk[t];
    if (c->redirect_pending && (int)cycle > c->redirect_cycle) {
      if (valid && tid == t && count > 0) {
        int latency = (int)cycle - c->redirect_cycle;
        if (cfg.loss_check) {
          loss_close(t, c->judge && flow_exact[t] && c->presented_on_time);
        }
        if (c->presented_on_time) {
          latency_hist[latency < 15 ? latency : 15]++;
          if (latency > 4 && latency_hist_over++ < 5) {
            printf("INFO: cycle %" PRIu64 ": thread %d renamed its correct path %d cycles after"
                   " the mispredict resolved (redirect to 0x%" PRIx64 ")\n", cycle, t, latency,
                   c->redirect_pc);
          }
        } else {
          recoveries_fe_late++;
        }
        c->redirect_pending = 0;
      }
    }
  }

  // Count RN0 cycles without a pick while a thread other than the recovering
  // one had uops in its rename buffer, in the RN0 cycles R + 1 to R + 3 of a
  // mispredict resolved in R and outside them. The credits of this cycle show
  // the pick of the previous cycle, except for a thread flushed in that cycle,
  // and the buffer counts RN0 saw then were taken at the previous call. Whether
  // the buffered group was admissible (ROB, queue, LQ, SQ and register room,
  // serialization) is not modelled, so a count here is not yet a lost cycle.
  int rn0 = (int)cycle - 1;
  int picked = 0;
  int rec_tid = -1;
  int rec_offset = 0;
  int waiting = 0;
  for (int t = 0; t < cfg.threads; t++) {
    if (credit_now[t] > 0 && flushed_at[t] != (int64_t)rn0) {
      picked = 1;
    }
    if (chk[t].redirect_cycle >= 0 && rn0 >= chk[t].redirect_cycle &&
        rn0 < chk[t].redirect_cycle + 3) {
      rec_tid = t;
      rec_offset = rn0 - chk[t].redirect_cycle + 1;
    }
  }
  for (int t = 0; t < cfg.threads; t++) {
    if (t != rec_tid && fe[t].used && buffered_prev[t] > 0) {
      waiting = 1;
    }
  }
  if (waiting && rn0 >= 0) {
    int window = rec_tid >= 0 ? 1 : 0;
    waiting_cycles[window]++;
    idle_cycles[window] += !picked;
    if (window && !picked) {
      idle_by_offset[rec_offset]++;
    }
  }
  for (int t = 0; t < cfg.threads; t++) {
    buffered_prev[t] = cfg.rb_depth - fe[t].credits;
  }
}

void tb_credit(int tid, int count) {
  credit_now[tid] = count;
  fe[tid].credits += count;
  if (fe[tid].credits > cfg.rb_depth) {
    error("thread %d holds %d decode credits, more than the rename buffer depth %d", tid,
          fe[tid].credits, cfg.rb_depth);
    fe[tid].credits = cfg.rb_depth;
  }
}

// Redirect: drop the thread's uops and fetch from the new PC
void tb_redirect(int tid, int valid, long long pc, int cause) {
  if (!valid) {
    return;
  }
  if (tid >= cfg.threads || !fe[tid].used) {
    error("redirect of idle thread %d", tid);
    return;
  }
  redirects_by_cause[cause & 7]++;
  flushed_at[tid] = (int64_t)cycle;
  flow_flush[tid] = 1;
  // An older mispredict can redirect while a younger one holds the wrong path
  int held = cause == RDR_MISPREDICT && fe[tid].held && (uint64_t)pc == fe[tid].held_target;
  fence_due[tid] = !held;

  // Judge the recovery of the oldest injected mispredict renamed since the last
  // redirect when the redirect is its own and its branch was shown a checkpoint
  chk_thread_t *c = &chk[tid];
  c->judge = cause == RDR_MISPREDICT && c->injected_seen && c->injected_ckpt &&
             (uint64_t)pc == c->injected_target;
  c->injected_seen = 0;
  fe[tid].held = 0;
  progress_gap[tid] = 0;
  if (cause == RDR_MISPREDICT) {
    sw.mispredicts[tid][sw.mispredict_head[tid]] = (int64_t)cycle;
    sw.mispredict_head[tid] = (sw.mispredict_head[tid] + 1) % MISPREDICT_RING;
  }
  fe[tid].head = 0;
  fe[tid].count = 0;
  fe[tid].fetch_pc = (uint64_t)pc;
  fe[tid].fetch_stopped = 0;
  // Slots of this cycle are dropped, so present again from the next cycle on
  fe[tid].resume_cycle = (int)cycle + 1 + cfg.turnaround;
  if (cause == RDR_MISPREDICT) {
    mispredicts++;
    chk[tid].redirect_cycle = (int)cycle;
    chk[tid].redirect_pending = 1;
    chk[tid].presented_on_time = 0;
    chk[tid].redirect_pc = (uint64_t)pc;
  }
}

// Slot getters for the SystemVerilog side
int tb_slot_valid(int s) {
  return slot_valid[s];
}

void tb_slot(int s, int *tid, long long *pc, int *rvc, int *insn, int *uclass, int *op, int *word,
             int *size, int *usign, int *rm, int *src1, int *src2, int *src3, int *dst,
             int *imm_valid, int *imm, long long *pred_npc, int *exc_valid, int *exc_cause,
             int *serialize, int *ckpt_req) {
  const rks_uop_t *u = &slot_uop[s];
  const rks_areg_t *regs[4] = {&u->src1, &u->src2, &u->src3, &u->dst};
  int *outs[4] = {src1, src2, src3, dst};
  *tid = u->tid;
  *pc = (long long)u->pc;
  *rvc = u->rvc;
  *insn = (int)u->insn;
  *uclass = u->uclass;
  *op = u->op;
  *word = u->word;
  *size = u->size;
  *usign = u->usign;
  *rm = u->rm;

  // Packed areg_t: valid, class, index
  for (int i = 0; i < 4; i++) {
    // Present a named x0 as valid register 0 when asked; it still reads as zero
    int valid = regs[i]->valid || (cfg.x0_valid && regs[i]->named);
    *outs[i] = (valid << 6) | (regs[i]->rclass << 5) | (regs[i]->idx & 31);
  }
  *imm_valid = u->imm_valid;
  *imm = (int)u->imm;
  *pred_npc = (long long)u->pred_npc;
  *exc_valid = u->exc_valid;
  *exc_cause = u->exc_cause;
  *serialize = u->serialize;
  *ckpt_req = u->ckpt_req;
}

// ---------------------------------------------------------------------------
// Load-store unit
// ---------------------------------------------------------------------------

static int size_bytes(int size) {
  return 1 << size;
}

static int in_cold(int t, uint64_t addr) {
  return addr >= images[t].cold_start && addr < images[t].cold_end;
}

// Build load data from memory and older stores; returns 0 when a matching
// store's data is missing and reports that entry
static int load_value(int t, uint64_t addr, int size, int usign, int sq_any, int sq_idx,
                      uint64_t *value, int *wait_entry) {
  int bytes = size_bytes(size);
  uint8_t data[8];
  int have[8] = {0};
  for (int i = 0; i < bytes; i++) {
    data[i] = (uint8_t)rks_mem_read(&lsu_mem, addr + (uint64_t)i, 1);
  }

  // Walk older stores from the youngest back to the oldest undrained one
  if (sq_any) {
    int idx = sq_idx;
    for (int k = 0; k < SQ_SIZE; k++) {
      sq_entry_t *e = &lsu[t].sq[idx];
      if (!e->addr_valid) {
        break;
      }
      int sbytes = size_bytes(e->size);
      for (int i = 0; i < bytes; i++) {
        uint64_t a = addr + (uint64_t)i;
        if (!have[i] && a >= e->addr && a < e->addr + (uint64_t)sbytes) {
          if (!e->data_valid) {
            *wait_entry = idx;
            return 0;
          }
          data[i] = (uint8_t)(e->data >> (8 * (a - e->addr)));
          have[i] = 1;
        }
      }
      if (idx == lsu[t].sq_drain) {
        break;
      }
      idx = (idx + SQ_SIZE - 1) % SQ_SIZE;
    }
  }

  uint64_t v = 0;
  for (int i = bytes - 1; i >= 0; i--) {
    v = (v << 8) | data[i];
  }
  *value = usign ? v : rks_sext(v, 8 * bytes);
  return 1;
}

static int lq_age(int t, int idx) {
  return (idx - lsu[t].lq_head + LQ_SIZE) % LQ_SIZE;
}

void tb_load_issue(int valid, int tid, int robid, int lq_idx, int sq_idx, int sq_any,
                   long long base, int imm, int size, int usign, int amo, int amo_op,
                   long long amo_operand) {
  ld_rsp_t *r = &ld_pipe[(cycle + 4) % RSP_PIPE];
  ld_issue_history[cycle % RSP_PIPE] = valid;
  memset(r, 0, sizeof(*r));

  // Fill pending seen high at the end of cycle c: the load port must be idle
  // in one of the cycles c + 1 to c + fill_gap
  if (!gap_open && fill_pending_out) {
    gap_open = 1;
    gap_deadline = cycle + (uint64_t)cfg.fill_gap - 1;
  }
  if (gap_open && !valid) {
    gap_open = 0;
  } else if (gap_open && cycle >= gap_deadline) {
    gap_violations++;
    if (gap_violations == 1) {
      error("loads issued in every one of the %d cycles after ld_fill_pending_i was high",
            cfg.fill_gap);
    }
    gap_open = 0;
  }
  if (!valid) {
    return;
  }
  if (tid >= cfg.threads || !fe[tid].used) {
    error("load issue of idle thread %d", tid);
    return;
  }
  flow_now[tid].loads_issued++;
  lsu_thread_t *l = &lsu[tid];
  uint64_t addr = (uint64_t)base + rks_sext((uint32_t)imm, 32);
  int bytes = size_bytes(size);
  r->valid = 1;
  r->tid = tid;
  r->lq_idx = lq_idx;
  l->lq[lq_idx].live = 1;
  l->lq[lq_idx].robid = robid;
  l->lq[lq_idx].amo = amo;
  l->lq[lq_idx].waiting_sq = -1;

  // Exceptions are reported in the response and get no fill
  if (amo) {
    addr = (uint64_t)base;
  }
  if (addr & (uint64_t)(bytes - 1)) {
    r->kind = LD_HIT;
    r->exc_valid = 1;
    r->exc_cause = (amo && amo_op != AMO_LR) ? EXC_STORE_MISALIGNED : EXC_LOAD_MISALIGNED;
    r->tval = addr;
    return;
  }
  if (!rks_mem_ok(&lsu_mem, addr, bytes)) {
    r->kind = LD_HIT;
    r->exc_valid = 1;
    r->exc_cause = (amo && amo_op != AMO_LR) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
    r->tval = addr;
    return;
  }

  // Atomics run at issue; they are serialized at the head of their thread
  if (amo) {
    uint64_t old = rks_mem_read(&lsu_mem, addr, bytes);
    uint64_t src = (uint64_t)amo_operand;
    uint64_t result = rks_sext(old, 8 * bytes);
    if (amo_op == AMO_LR) {
      l->reservation_valid = 1;
      l->reservation_addr = addr;
    } else if (amo_op == AMO_SC) {
      int ok = l->reservation_valid && l->reservation_addr == addr;
      if (ok) {
        rks_mem_write(&lsu_mem, addr, bytes, src);
      }
      result = ok ? 0 : 1;
      l->reservation_valid = 0;
    } else {
      int sbits = 8 * bytes;
      uint64_t a = rks_sext(old, sbits), b = rks_sext(src, sbits);
      uint64_t ua = bytes == 4 ? (uint32_t)old : old, ub = bytes == 4 ? (uint32_t)src : src;
      uint64_t w;
      switch (amo_op) {
        case AMO_SWAP: w = src; break;
        case AMO_ADD: w = old + src; break;
        case AMO_XOR: w = old ^ src; break;
        case AMO_AND: w = old & src; break;
        case AMO_OR: w = old | src; break;
        case AMO_MIN: w = (int64_t)a < (int64_t)b ? old : src; break;
        case AMO_MAX: w = (int64_t)a > (int64_t)b ? old : src; break;
        case AMO_MINU: w = ua < ub ? old : src; break;
        default: w = ua > ub ? old : src; break;
      }
      rks_mem_write(&lsu_mem, addr, bytes, w);
    }
    r->kind = LD_HIT;
    r->data = result;
    return;
  }

  uint64_t value = 0;
  int wait_entry = -1;
  int forwarded = load_value(tid, addr, size, usign, sq_any, sq_idx, &value, &wait_entry);
  int miss = !forwarded || in_cold(tid, addr) || chance(cfg.miss_percent);
  if (!miss) {
    r->kind = LD_HIT;
    r->data = value;
    // Name the load in the cycle of its hit result, which is before it can commit
    if (chance_permille(cfg.viol_permille) && !viol_valid_out) {
      viol_valid_out = 6;
      violations++;
      viol_tid_out = tid;
      viol_lq_out = lq_idx;
    }
    return;
  }

  // Miss: the fill comes after the memory latency, or once the store data issued
  r->kind = LD_MISS;
  misses_sent++;
  for (int i = 0; i < MAX_FILLS; i++) {
    if (!fills[i].valid) {
      fills[i].valid = 1;
      fills[i].tid = tid;
      fills[i].lq_idx = lq_idx;
      fills[i].ready_cycle = cycle + 4 + (forwarded ? (uint64_t)cfg.miss_latency : 2);
      fills[i].addr = addr;
      fills[i].size = size;
      fills[i].usign = usign;
      fills[i].sq_idx = sq_idx;
      fills[i].sq_any = sq_any;
      l->lq[lq_idx].waiting_sq = forwarded ? -1 : wait_entry;
      return;
    }
  }
  error("more than %d fills outstanding", MAX_FILLS);
}

void tb_store_issue(int valid, int data_part, int tid, int robid, int sq_idx, long long base,
                    int imm, int size, long long data) {
  st_rsp_t *r = &st_pipe[(cycle + 4) % RSP_PIPE];
  memset(r, 0, sizeof(*r));
  if (!valid) {
    return;
  }
  if (tid >= cfg.threads || !fe[tid].used) {
    error("store issue of idle thread %d", tid);
    return;
  }
  sq_entry_t *e = &lsu[tid].sq[sq_idx];
  if (e->released) {
    error("store part for released SQ entry %d of thread %d", sq_idx, tid);
    return;
  }
  if (data_part) {
    if (e->data_valid) {
      error("second data part for SQ entry %d of thread %d", sq_idx, tid);
    }
    e->data_valid = 1;
    e->data = (uint64_t)data;
    return;
  }
  if (e->addr_valid) {
    error("second address part for SQ entry %d of thread %d", sq_idx, tid);
  }
  uint64_t addr = (uint64_t)base + rks_sext((uint32_t)imm, 32);
  int bytes = size_bytes(size);
  e->addr_valid = 1;
  e->robid = robid;
  e->addr = addr;
  e->size = size;
  r->valid = 1;
  r->tid = tid;
  r->sq_idx = sq_idx;
  if (addr & (uint64_t)(bytes - 1)) {
    r->exc_valid = 1;
    r->exc_cause = EXC_STORE_MISALIGNED;
    r->tval = addr;
  } else if (!rks_mem_ok(&lsu_mem, addr, bytes) &&
             !(rks_is_clint(addr) && rks_is_clint(addr + (uint64_t)bytes - 1))) {
    r->exc_valid = 1;
    r->exc_cause = EXC_STORE_ACCESS;
    r->tval = addr;
  }
  e->exc = r->exc_valid;
}

static void check_store(int t) {
  chk_thread_t *c = &chk[t];
  while (c->expected.count > 0 && c->seen.count > 0) {
    store_rec_t want = fifo_pop(&c->expected);
    store_rec_t got = fifo_pop(&c->seen);
    if (want.addr != got.addr || want.size != got.size || want.data != got.data) {
      error("thread %d store release: expected %d bytes 0x%016" PRIx64 " at 0x%" PRIx64
            ", released %d bytes 0x%016" PRIx64 " at 0x%" PRIx64,
            t, 1 << want.size, want.data, want.addr, 1 << got.size, got.data, got.addr);
    }
  }
}

// Release the thread's oldest stores into memory
void tb_release(int tid, int count) {
  lsu_thread_t *l = &lsu[tid];
  if (count == 0) {
    return;
  }
  if (!l->release_ready) {
    error("thread %d released %d stores while st_release_ready_i was low", tid, count);
  }
  for (int k = 0; k < count; k++) {
    sq_entry_t *e = &l->sq[l->sq_release];
    if (!e->addr_valid || !e->data_valid || e->exc || e->released) {
      error("thread %d released SQ entry %d before it completed (address %d, data %d, "
            "exception %d)", tid, l->sq_release, e->addr_valid, e->data_valid, e->exc);
    }
    int bytes = size_bytes(e->size);
    uint64_t data = bytes == 8 ? e->data : e->data & ((1ULL << (8 * bytes)) - 1);
    if (rks_is_clint(e->addr)) {
      if (e->addr == RKS_CLINT_MSIP + 4 * (uint64_t)tid) {
        l->msip = data & 1;
      } else if (e->addr == RKS_CLINT_MTIMECMP + 8 * (uint64_t)tid) {
        l->mtimecmp = data;
      }
    } else if (rks_mem_ok(&lsu_mem, e->addr, bytes)) {
      rks_mem_write(&lsu_mem, e->addr, bytes, data);
    }
    e->released = 1;
    e->drain_cycle = cycle + 1 + rnd() % (uint64_t)(cfg.drain_delay + 1);
    store_rec_t rec = {e->addr, e->size, data};
    if (!fifo_push(&chk[tid].seen, rec)) {
      error("thread %d released stores overflow the check queue", tid);
    }
    l->sq_release = (l->sq_release + 1) % SQ_SIZE;
    releases++;
  }
  check_store(tid);
}

// Squash: drop younger LQ and SQ entries and their pending results
void tb_lsu_squash(int valid, int tid, int lq_tail, int lq_none, int sq_tail, int sq_none) {
  if (!valid) {
    return;
  }
  lsu_thread_t *l = &lsu[tid];
  if (!lq_none) {
    int first = lq_age(tid, lq_tail);
    for (int i = 0; i < LQ_SIZE; i++) {
      if (l->lq[i].live && lq_age(tid, i) >= first) {
        l->lq[i].live = 0;
        l->lq[i].waiting_sq = -1;
        for (int p = 0; p < RSP_PIPE; p++) {
          if (ld_pipe[p].valid && ld_pipe[p].tid == tid && ld_pipe[p].lq_idx == i) {
            ld_pipe[p].valid = 0;
          }
        }
        for (int f = 0; f < MAX_FILLS; f++) {
          if (fills[f].valid && fills[f].tid == tid && fills[f].lq_idx == i) {
            fills[f].valid = 0;
          }
        }
      }
    }
  }
  if (!sq_none) {
    if (l->sq[sq_tail].released) {
      error("squash of thread %d names released SQ entry %d", tid, sq_tail);
      return;
    }
    int first = (sq_tail - l->sq_release + SQ_SIZE) % SQ_SIZE;
    for (int k = first; k < SQ_SIZE; k++) {
      int i = (l->sq_release + k) % SQ_SIZE;
      if (l->sq[i].released) {
        break;
      }
      memset(&l->sq[i], 0, sizeof(l->sq[i]));
      for (int p = 0; p < RSP_PIPE; p++) {
        if (st_pipe[p].valid && st_pipe[p].tid == tid && st_pipe[p].sq_idx == i) {
          st_pipe[p].valid = 0;
        }
      }
    }
  }
}

// ---------------------------------------------------------------------------
// Commit checker
// ---------------------------------------------------------------------------

void tb_writeback(int port, int valid, int rclass, int preg, long long data) {
  alu_writes_now += valid && port < 3;
  if (valid && preg >= 0 && preg < MAX_PREG) {
    prf[rclass & 1][preg] = (uint64_t)data;
  }
}

static uint64_t irq_seen(int t) {
  uint64_t lines = 0;
  for (int i = 0; i < IRQ_HISTORY; i++) {
    lines |= chk[t].irq_history[i];
  }
  return lines;
}

void tb_commit(int valid, int tid, int robid, long long pc, int dst_valid, int rclass, int areg,
               int preg, int store, int trap, int cause) {
  rks_step_t step;
  if (!valid) {
    return;
  }
  if (tid >= cfg.threads || !chk[tid].used) {
    error("commit of idle thread %d at pc 0x%llx", tid, (unsigned long long)pc);
    return;
  }
  chk_thread_t *c = &chk[tid];
  rks_hart_t *h = &c->hart;
  if (c->done) {
    error("thread %d commits pc 0x%llx after its end", tid, (unsigned long long)pc);
    return;
  }
  if (c->commits == 0) {
    c->first_commit = cycle;
  }
  c->commits++;
  if (!trap && cfg.measure_cycles > 0 && cycle >= (uint64_t)cfg.measure_from &&
      cycle < (uint64_t)cfg.measure_from + (uint64_t)cfg.measure_cycles) {
    measure_commits[tid]++;
  }
  c->last_commit = cycle;

  // Retire the load-queue entry of a committed load
  for (int i = 0; i < LQ_SIZE; i++) {
    lq_entry_t *e = &lsu[tid].lq[i];
    if (e->live && e->robid == robid) {
      e->live = 0;
      lsu[tid].lq_head = (i + 1) % LQ_SIZE;
    }
  }

  if (trap) {
    flow_commit(tid, (uint64_t)pc);
  }
  if (trap && (cause & 0x20)) {
    int code = cause & 0x1f;
    int line = code == IRQ_EXTERNAL_M ? 2 : code == IRQ_SOFTWARE_M ? 1 : code == IRQ_TIMER_M ? 0 : -1;
    if ((uint64_t)pc != h->pc) {
      error("thread %d interrupt at pc 0x%llx, model pc 0x%" PRIx64, tid,
            (unsigned long long)pc, h->pc);
    }
    if (line < 0 || !((irq_seen(tid) >> line) & 1)) {
      error("thread %d took interrupt %d that was not pending", tid, code);
    }
    if (line >= 0 && !rks_hart_irq_enabled(h, code)) {
      error("thread %d took interrupt %d while disabled", tid, code);
    }
    rks_hart_interrupt(h, code, &step);
    return;
  }

  rks_hart_step(h, &step);
  if ((uint64_t)pc != step.pc) {
    error("thread %d commit pc 0x%llx, expected 0x%" PRIx64, tid, (unsigned long long)pc,
          step.pc);
    return;
  }
  if (trap) {
    if (!step.trap || step.cause != (uint64_t)(cause & 0x1f)) {
      error("thread %d pc 0x%llx: trap cause %d, expected %s %" PRIu64, tid,
            (unsigned long long)pc, cause, step.trap ? "cause" : "no trap", step.cause);
    }
    return;
  }
  if (step.trap) {
    error("thread %d pc 0x%llx retired, expected trap cause %" PRIu64, tid,
          (unsigned long long)pc, step.cause);
    return;
  }
  flow_commit(tid, (uint64_t)pc);
  fp_commit(tid, robid, (uint64_t)pc, &step);

  // Release a hold whose injected branch turned out to be predicted right,
  // because no redirect will come for it
  if (fe[tid].held && (uint64_t)pc == fe[tid].held_pc && h->pc == fe[tid].fetch_pc) {
    fe[tid].held = 0;
    fe[tid].fetch_stopped = 0;
    c->injected_seen = 0;
  }
  if (step.frd_valid) {
    if (!dst_valid || rclass != RC_FP || areg != step.frd) {
      error("thread %d pc 0x%llx: destination %s class %d register %d, expected f%d", tid,
            (unsigned long long)pc, dst_valid ? "valid" : "missing", rclass, areg, step.frd);
    } else if (prf[RC_FP][preg] != step.frd_value) {
      error("thread %d pc 0x%llx: f%d = 0x%016" PRIx64 ", expected 0x%016" PRIx64, tid,
            (unsigned long long)pc, step.frd, prf[RC_FP][preg], step.frd_value);
    }
  } else if (step.rd != 0) {
    if (!dst_valid || rclass != RC_INT || areg != step.rd) {
      error("thread %d pc 0x%llx: destination %s x%d, expected x%d", tid,
            (unsigned long long)pc, dst_valid ? "valid" : "missing", areg, step.rd);
    } else if (step.rd_volatile) {
      // Take counters and mip from the block; mip may only show the three lines
      uint32_t csr = step.insn >> 20;
      if (csr == CSR_MIP && (prf[RC_INT][preg] & ~0x888ULL) != 0) {
        error("thread %d pc 0x%llx: mip reads 0x%016" PRIx64, tid, (unsigned long long)pc,
              prf[RC_INT][preg]);
      }
      h->x[step.rd] = prf[RC_INT][preg];
    } else if (prf[RC_INT][preg] != step.rd_value) {
      error("thread %d pc 0x%llx: x%d = 0x%016" PRIx64 ", expected 0x%016" PRIx64, tid,
            (unsigned long long)pc, step.rd, prf[RC_INT][preg], step.rd_value);
    }
  } else if (dst_valid && !(rclass == RC_INT && areg == 0)) {
    error("thread %d pc 0x%llx: unexpected destination x%d", tid, (unsigned long long)pc, areg);
  }
  if (store != (step.uclass == UC_STORE)) {
    error("thread %d pc 0x%llx: store flag %d, expected %d", tid, (unsigned long long)pc, store,
          step.uclass == UC_STORE);
  }
  if (step.store && step.uclass == UC_STORE) {
    store_rec_t rec = {step.store_addr, step.store_size, step.store_data};
    if (!fifo_push(&c->expected, rec)) {
      error("thread %d expected stores overflow the check queue", tid);
    }
    check_store(tid);
  }
  if (step.done) {
    c->done = 1;
    c->done_cycle = cycle;
    c->tohost_value = step.tohost_value;
    printf("INFO: cycle %" PRIu64 ": thread %d wrote tohost 0x%" PRIx64 " after %" PRIu64
           " commits\n", cycle, tid, step.tohost_value, c->commits);
  }
}

// ---------------------------------------------------------------------------
// Cycle end: compute the inputs of the cycle whose outputs were just seen.
// They are driven at the falling edge and sampled at the end of that cycle.
// ---------------------------------------------------------------------------

void tb_cycle_end(void) {
  uint64_t now = cycle;

  // Load results: hit or miss due, else a ready fill
  ld_out = ld_pipe[now % RSP_PIPE];
  ld_pipe[now % RSP_PIPE].valid = 0;
  if (ld_out.valid && !lsu[ld_out.tid].lq[ld_out.lq_idx].live) {
    ld_out.valid = 0;
  }
  int slot_free = !ld_issue_history[(now + RSP_PIPE - 4) % RSP_PIPE];
  int waiting_fill = 0;
  for (int i = 0; i < MAX_FILLS; i++) {
    fill_t *f = &fills[i];
    if (!f->valid || f->ready_cycle > now) {
      continue;
    }
    lsu_thread_t *l = &lsu[f->tid];
    uint64_t value;
    int wait_entry = -1;

    // A fill waiting for store data becomes ready once the data part issued
    if (!load_value(f->tid, f->addr, f->size, f->usign, f->sq_any, f->sq_idx, &value, &wait_entry)) {
      continue;
    }
    if (slot_free && !ld_out.valid) {
      memset(&ld_out, 0, sizeof(ld_out));
      ld_out.valid = 1;
      ld_out.tid = f->tid;
      ld_out.lq_idx = f->lq_idx;
      ld_out.kind = LD_FILL;
      ld_out.data = value;
      f->valid = 0;
      l->lq[f->lq_idx].waiting_sq = -1;
      fills_sent++;
    } else {
      waiting_fill = 1;
    }
  }
  fill_pending_out = waiting_fill;

  // Store responses
  st_out = st_pipe[now % RSP_PIPE];
  st_pipe[now % RSP_PIPE].valid = 0;

  // Memory-order violation countdown
  if (viol_valid_out > 0) {
    viol_valid_out--;
    if (viol_valid_out == 1 && !lsu[viol_tid_out].lq[viol_lq_out].live) {
      viol_valid_out = 0;
    }
  }

  // Release backpressure and drains, both from flops
  for (int t = 0; t < cfg.threads; t++) {
    lsu_thread_t *l = &lsu[t];
    l->release_ready = !chance(cfg.release_block_percent);
    l->drain_now = 0;
    sq_entry_t *e = &l->sq[l->sq_drain];
    if (e->released && e->drain_cycle <= now) {
      memset(e, 0, sizeof(*e));
      l->sq_drain = (l->sq_drain + 1) % SQ_SIZE;
      l->drain_now = 1;
      flow_now[t].drained++;
    }

    // Interrupt lines: bit 2 external, bit 1 software, bit 0 timer
    int timer = (now / (uint64_t)(cfg.mtime_divider > 0 ? cfg.mtime_divider : 1)) >= l->mtimecmp;
    if (chance(cfg.ext_irq_percent)) {
      l->irq_ext = !l->irq_ext;
    }
    irq_out[t] = (l->irq_ext << 2) | ((int)l->msip << 1) | timer;
    chk[t].irq_history[now % IRQ_HISTORY] = (uint64_t)irq_out[t];
  }

  fp_cycle_end(now);
  fe_slots();
  flow_snapshot();
  cycle = now + 1;
}

// Getters for the inputs of this cycle
void tb_ld_rsp(int *valid, int *tid, int *lq_idx, int *kind, long long *data, int *exc_valid,
               int *exc_cause, long long *tval) {
  *valid = ld_out.valid;
  *tid = ld_out.tid;
  *lq_idx = ld_out.lq_idx;
  *kind = ld_out.kind;
  *data = (long long)ld_out.data;
  *exc_valid = ld_out.exc_valid;
  *exc_cause = ld_out.exc_cause;
  *tval = (long long)ld_out.tval;
}

int tb_fill_pending(void) {
  return fill_pending_out;
}

void tb_viol(int *valid, int *tid, int *lq_idx) {
  *valid = viol_valid_out == 1;
  *tid = viol_tid_out;
  *lq_idx = viol_lq_out;
}

void tb_st_rsp(int *valid, int *tid, int *sq_idx, int *exc_valid, int *exc_cause,
               long long *tval) {
  *valid = st_out.valid;
  *tid = st_out.tid;
  *sq_idx = st_out.sq_idx;
  *exc_valid = st_out.exc_valid;
  *exc_cause = st_out.exc_cause;
  *tval = (long long)st_out.tval;
}

int tb_release_ready(int tid) {
  return lsu[tid].release_ready;
}

int tb_drain(int tid) {
  return lsu[tid].drain_now;
}

int tb_irq(int tid) {
  return irq_out[tid];
}

// ---------------------------------------------------------------------------
// Status and report
// ---------------------------------------------------------------------------

// Cycles since the last commit of any thread
long long tb_since_commit(void) {
  uint64_t last = 0;
  for (int t = 0; t < cfg.threads; t++) {
    if (chk[t].last_commit > last) {
      last = chk[t].last_commit;
    }
  }
  return (long long)(cycle - last);
}

int tb_done(void) {
  for (int t = 0; t < cfg.threads; t++) {
    if (!chk[t].used) {
      continue;
    }
    if (!chk[t].done || chk[t].expected.count || chk[t].seen.count ||
        lsu[t].sq_drain != lsu[t].sq_release) {
      return 0;
    }
  }
  return 1;
}

int tb_errors(void) {
  return errors;
}

void tb_report(void) {
  uint64_t total = 0;
  if (reported) {
    return;
  }
  reported = 1;
  watch_report();
  if (cfg.has_fp) {
    printf("INFO: FP requests: %" PRIu64 " on port 0, %" PRIu64 " on port 1 (%" PRIu64
           " divides and square roots)\n", fp_requests[0], fp_requests[1], fp_divides);
  }
  for (int t = 0; t < cfg.threads; t++) {
    chk_thread_t *c = &chk[t];
    if (!c->used) {
      continue;
    }
    uint64_t span = c->done ? c->done_cycle - c->first_commit + 1 : cycle - c->first_commit + 1;
    total += c->commits;
    printf("INFO: thread %d: %" PRIu64 " commits in %" PRIu64 " cycles, %.3f commits a cycle%s, "
           "%" PRIu64 " cycles with uops ready but no decode credit\n",
           t, c->commits, span, (double)c->commits / (double)span,
           c->done ? "" : " (not finished)", credit_starved[t]);
    if (c->done && c->tohost_value != 1) {
      error("thread %d program reported failure code %" PRIu64, t, c->tohost_value >> 1);
    }
    // Check that nothing is left behind once the program ended
    if (c->done) {
      int live_loads = 0;
      for (int i = 0; i < LQ_SIZE; i++) {
        live_loads += lsu[t].lq[i].live;
      }
      if (fe[t].credits != cfg.rb_depth) {
        error("thread %d holds %d of %d decode credits at the end", t, fe[t].credits,
              cfg.rb_depth);
      }
      if (live_loads) {
        error("thread %d has %d issued loads that never committed or were squashed", t,
              live_loads);
      }
    }
    if (c->expected.count || c->seen.count) {
      error("thread %d: %d committed stores never released, %d released stores never committed",
            t, c->expected.count, c->seen.count);
    }
  }
  printf("INFO: %" PRIu64 " commits in %" PRIu64 " cycles, %.3f commits a cycle\n", total, cycle,
         cycle ? (double)total / (double)cycle : 0.0);
  printf("INFO: redirects: mispredict %" PRIu64 ", trap %" PRIu64 ", return %" PRIu64
         ", fence.i %" PRIu64 ", refetch %" PRIu64 "\n",
         redirects_by_cause[RDR_MISPREDICT], redirects_by_cause[RDR_TRAP],
         redirects_by_cause[RDR_TRAP_RET], redirects_by_cause[RDR_FENCE_I],
         redirects_by_cause[RDR_REFETCH]);
  printf("INFO: loads missed %" PRIu64 ", fills %" PRIu64 ", stores released %" PRIu64
         ", violations raised %" PRIu64 "\n", misses_sent, fills_sent, releases, violations);
  if (gap_violations) {
    error("%" PRIu64 " times the load port stayed busy for %d cycles after fill pending",
          gap_violations, cfg.fill_gap);
  }
  if (mispredicts) {
    uint64_t within = 0, measured = 0;
    printf("INFO: mispredict recovery, resolution to first correct-path rename:");
    for (int i = 0; i < 16; i++) {
      if (latency_hist[i]) {
        printf(" %d%s cycles x%" PRIu64, i, i == 15 ? "+" : "", latency_hist[i]);
      }
      measured += latency_hist[i];
      within += i <= 4 ? latency_hist[i] : 0;
    }
    printf("\nINFO: %" PRIu64 " of %" PRIu64 " recoveries within 4 cycles, %" PRIu64
           " not measured because the front end had no uop or credit in the cycle after the"
           " redirect\n", within, measured, recoveries_fe_late);
    printf("INFO: RN0 cycles without a pick while another thread had uops buffered: %.1f%%"
           " of %" PRIu64 " in the cycles R + 1 to R + 3, %.1f%% of %" PRIu64 " otherwise\n",
           waiting_cycles[1] ? 100.0 * (double)idle_cycles[1] / (double)waiting_cycles[1] : 0.0,
           waiting_cycles[1],
           waiting_cycles[0] ? 100.0 * (double)idle_cycles[0] / (double)waiting_cycles[0] : 0.0,
           waiting_cycles[0]);
    printf("INFO: of those without a pick in the cycles R + 1 to R + 3, by RN0 cycle after"
           " the resolution R:");
    for (int i = 1; i < 8; i++) {
      if (idle_by_offset[i]) {
        printf(" R + %d x%" PRIu64, i, idle_by_offset[i]);
      }
    }
    printf("\n");
  }
}

// Throughput and latency figures for target checks
double tb_ipc(int tid) {
  chk_thread_t *c = &chk[tid];
  uint64_t span = c->done ? c->done_cycle - c->first_commit + 1 : cycle - c->first_commit + 1;
  return c->commits ? (double)c->commits / (double)span : 0.0;
}

// Violations raised, and refetch redirects seen
int tb_violations(void) {
  return (int)violations;
}

int tb_refetches(void) {
  return (int)redirects_by_cause[RDR_REFETCH];
}

// Rename-loss verdict: judged recovery windows must lose no rename cycle and
// leave none undecided
int tb_loss_failed(void) {
  if (!cfg.loss_check) {
    return 0;
  }
  printf("INFO: target: recovery rename loss: %" PRIu64 " lost and %" PRIu64 " undecided of %"
         PRIu64 " rename cycles in %" PRIu64 " judged recoveries, target none lost; %" PRIu64
         " idle cycles without another thread shown admissible, %" PRIu64 " recoveries not"
         " judged\n", loss_lost, loss_undecided, loss_window_cycles, loss_windows,
         loss_not_admissible, loss_skipped);
  printf("INFO: target: idle rename cycles outside recoveries: %" PRIu64 " with a thread shown"
         " admissible, %" PRIu64 " shown admissible but for queue room, %" PRIu64 " with none\n",
         loss_other_idle[2], loss_other_idle[1], loss_other_idle[0]);
  if (loss_lost || loss_undecided) {
    printf("INFO: target: lost or undecided, by RN1 cycle after the resolution R:");
    for (int k = 0; k < 8; k++) {
      if (loss_by_offset[k]) {
        printf(" R + %d%s x%" PRIu64, k, k == 7 ? " or later" : "", loss_by_offset[k]);
      }
    }
    printf("\n");
  }
  if (loss_windows < (uint64_t)cfg.min_recoveries) {
    printf("ERROR: %" PRIu64 " recoveries judged, fewer than %d\n", loss_windows,
           cfg.min_recoveries);
    return 1;
  }
  return loss_lost > 0 || loss_undecided > 0;
}

int tb_recoveries_over(int limit) {
  int over = 0;
  for (int i = limit + 1; i < 16; i++) {
    over += (int)latency_hist[i];
  }
  return over;
}
