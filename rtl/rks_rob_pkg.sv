// ROB internal types

package rks_rob_pkg;
  import rks_pkg::*;

  localparam int unsigned CMT_CNT_W = $clog2(COMMIT_WIDTH + 1);
  localparam int unsigned OUTST_W = $clog2(SQ_PER_THREAD + 1);
  localparam int unsigned ROB_BANKS = 4;
  localparam int unsigned ROB_ROW_W = ROB_ID_W - 2;

  // Row of each entry bank in a four-entry window
  typedef logic [ROB_BANKS-1:0][ROB_ROW_W-1:0] rob_rows_t;

  // Entry payload, written once at DS
  typedef struct packed {
    xlen_t       pc;
    logic        rvc;
    logic [31:0] insn;
    logic        load;
    logic        store;
    logic        serialize;
    logic        fence;
    logic        fence_i;
    logic        mret;
    logic        dst_valid;
    reg_class_e  rclass;
    areg_idx_t   areg;
    preg_t       preg;
    preg_t       preg_old;
  } rob_info_t;

  // Entry status, cleared at RN1 and written at DS, completion, refetch mark
  // and squash
  typedef struct packed {
    logic       written;
    logic       done;
    logic       killed;
    logic       exc;
    exc_cause_e cause;
    logic       refetch;
  } rob_status_t;

  typedef enum logic [2:0] {
    TRAP_EXCEPTION = 3'd0,
    TRAP_INTERRUPT = 3'd1,
    TRAP_MRET      = 3'd2,
    TRAP_FENCE_I   = 3'd3,
    TRAP_REFETCH   = 3'd4
  } trap_kind_e;

  // Trap chosen at a head, registered with its squash
  typedef struct packed {
    logic       valid;
    tid_t       tid;
    trap_kind_e kind;
    logic       entry;   // exception or interrupt, takes a trap slot
    logic       retire;  // mret or fence.i, retires in slot 0
    logic [5:0] cause;
    xlen_t      pc;
    xlen_t      tval;
  } trap_t;

  // Request to the walk engine
  typedef struct packed {
    logic   valid;
    tid_t   tid;
    robid_t stop;   // oldest entry to walk
    logic   empty;  // nothing younger to walk
  } walk_req_t;

  // End of a walk, for the tail and release update
  typedef struct packed {
    logic   valid;
    tid_t   tid;
    logic   trap;
    robid_t stop;
  } walk_done_t;


  // Partition of thread t for an active set: equal power-of-two shares in
  // thread order
  function automatic part_t part_of(tmask_t act, int unsigned t);
    int unsigned count;
    int unsigned rank;
    int unsigned shift;
    part_t       part;
    count = 0;
    rank  = 0;
    for (int unsigned u = 0; u < NUM_THREADS; u++) begin
      count += 32'(act[u]);
      if (u < t) begin
        rank += 32'(act[u]);
      end
    end
    shift     = (count > 2) ? 2 : ((count > 1) ? 1 : 0);
    part.mask = robid_t'((ROB_SIZE >> shift) - 1);
    part.base = act[t] ? robid_t'(rank << (ROB_ID_W - shift)) : '0;
    return part;
  endfunction

  // Index k entries after idx, wrapping inside the partition
  function automatic robid_t rob_step(robid_t idx, robid_t k, robid_t mask);
    return (idx & ~mask) | ((idx + k) & mask);
  endfunction

  // Bank rows of the window that starts at start. Four consecutive entries
  // fall in four different banks.
  function automatic rob_rows_t rob_rows(robid_t start, robid_t mask);
    rob_rows_t rows;
    for (int unsigned b = 0; b < ROB_BANKS; b++) begin
      logic [1:0] offset;
      offset  = 2'(b) - start[1:0];
      rows[b] = ROB_ROW_W'(rob_step(start, robid_t'(offset), mask) >> 2);
    end
    return rows;
  endfunction

endpackage
