// Rakvere-SMT uop flow and rename-loss check

// Presented uops are renamed in order, so the rename trace's counts name them.
// Counts are cumulative, and a snapshot is kept at the end of every cycle. A
// squash that kills renamed uops leaves a fence at the first uop presented
// after its redirect. The killed uops are found at the next commit, which is
// either the oldest uop not yet committed or the first uop after a fence, and
// until then the thread's counts are unsure.
//
// Queue room is judged later, once every uop that could hold an entry in the
// idle cycle has retired or was found killed. Each uop then has a latest cycle
// from which admission sees its entry released: from its ALU write, load issue
// or last store part, matched to its commit by register or ROB id, else from
// its commit, or from the squash that killed it. Its earliest such cycle is
// the one after its earliest select, unless the release is seen at the ports.

typedef struct packed {
  longint presented;
  longint renamed;
  longint renamed_dst;
  longint renamed_load;
  longint renamed_store;
  longint renamed_int;
  longint renamed_int_dst;
  longint renamed_ckpt;
  longint renamed_serial;
  longint committed;
  longint committed_dst;
  longint committed_load;
  longint committed_store;
  longint committed_int;
  longint committed_int_dst;
  longint committed_ckpt;
  longint committed_serial;
  longint loads_issued;
  longint drained;
  bit     unsure;
} rks_tb_flow_count_t;

// An idle RN1 cycle whose RN0 cycle p had threads admissible but for queue room
typedef struct {
  longint    p;
  int        window;
  bit [15:0] head[NUM_THREADS];
  bit        candidate[NUM_THREADS];
  longint    renamed[NUM_THREADS];
  int        unseen_group;
  int        offset;
} rks_tb_flow_idle_t;

// A recovery past the target, waiting for its thread's commits to show whether
// a register was free for its first correct-path uop at RN0 cycle R + 3
typedef struct {
  int     thread;
  int     latency;
  longint first_uop;
  longint oldest;
  longint others;
  longint reserves;
} rks_tb_flow_reg_check_t;

// A recovery window, finished when it is closed and its idle cycles are judged
typedef struct {
  int     thread;
  bit     closed;
  bit     judged;
  bit     nested;
  bit     mark_pending;
  int     gap;
  longint first_redirect;
  longint redirect;
  longint close_cycle;
  int     cycles;
  int     lost;
  int     undecided;
  int     offsets;
  int     open_idle;
} rks_tb_flow_window_t;

class rks_tb_flow;
  localparam int FLOW_RING = 4096;
  localparam int SNAP_RING = 16;
  localparam int FENCES = 8;
  localparam int LOOKBACK = 512;

  // Uop flags
  localparam bit [15:0] FLOW_DST = 16'd1;
  localparam bit [15:0] FLOW_LOAD = 16'd2;
  localparam bit [15:0] FLOW_STORE = 16'd4;
  localparam bit [15:0] FLOW_INT_QUEUE = 16'd8;
  localparam bit [15:0] FLOW_CKPT = 16'd16;
  localparam bit [15:0] FLOW_INJECTED = 16'd32;
  localparam bit [15:0] FLOW_INT_DST = 16'd64;
  localparam bit [15:0] FLOW_SERIAL = 16'd128;
  localparam bit [15:0] FLOW_ALU0 = 16'd256;
  localparam bit [15:0] FLOW_ALU2 = 16'd512;
  localparam bit [15:0] FLOW_FP_QUEUE = 16'd1024;
  localparam bit [15:0] FLOW_KILLED = 16'd2048;
  localparam bit [15:0] FLOW_DIV = 16'd4096;

  // Queues of the room check, and the uop queue when not one of them
  localparam int Q_INT0 = 0;
  localparam int Q_INT1 = 1;
  localparam int Q_MEM = 2;
  localparam int Q_COUNT = 3;
  localparam int Q_INT_EITHER = -1;
  localparam int Q_OTHER = -2;

  rks_tb_cfg                     cfg;
  rks_tb_log                     log;
  rks_tb_fe                      fe;
  rks_tb_stats                   stats;

  bit                     [15:0] uop_flags           [NUM_THREADS] [  FLOW_RING];
  bit                     [63:0] uop_pc              [NUM_THREADS] [  FLOW_RING];
  bit                     [63:0] uop_target          [NUM_THREADS] [  FLOW_RING];
  longint                        next_uop            [NUM_THREADS];
  longint                        fence_at            [NUM_THREADS] [     FENCES];
  longint                        fence_cycle         [NUM_THREADS] [     FENCES];
  longint                        redirect_seen       [NUM_THREADS] [          4];
  int                            fence_count         [NUM_THREADS];
  bit                            fence_due           [NUM_THREADS];
  rks_tb_flow_count_t            now                 [NUM_THREADS];
  rks_tb_flow_count_t            snap                [  SNAP_RING] [NUM_THREADS];
  bit                            exact               [NUM_THREADS];
  bit                            flush               [NUM_THREADS];

  // Per uop: trace cycle of its rename, its queue, and the latest and earliest
  // cycles from which admission sees its queue entry released
  longint                        uop_shown           [NUM_THREADS] [  FLOW_RING];
  int                            uop_queue           [NUM_THREADS] [  FLOW_RING];
  longint                        uop_left            [NUM_THREADS] [  FLOW_RING];
  longint                        uop_left_early      [NUM_THREADS] [  FLOW_RING];

  // Last ALU write of each integer register, and last issue of each ROB id
  longint                        write_cycle         [   MAX_PREG];
  int                            write_port          [   MAX_PREG];
  longint                        load_cycle          [NUM_THREADS] [   ROB_SIZE];
  longint                        store_cycle         [NUM_THREADS] [   ROB_SIZE] [2];

  // Recoveries past the target waiting for the register check, and their results
  rks_tb_flow_reg_check_t        reg_checks          [          $];
  longint                        aside_no_register;
  longint                        aside_judged_late;

  // Idle cycles waiting for their queue-room judgment, and the recovery windows
  rks_tb_flow_idle_t             idle_queue          [          $];
  rks_tb_flow_window_t           windows[int];
  int                            window_id           [NUM_THREADS];
  int                            next_window;

  // Recovery under judgment, per thread
  bit                            injected_seen       [NUM_THREADS];
  bit                     [63:0] injected_target     [NUM_THREADS];
  bit                            injected_ckpt       [NUM_THREADS];
  bit                            judge               [NUM_THREADS];

  // Injected mispredicts renamed and not yet resolved, oldest first, and the
  // window of a thread whose older mispredict resolved before it renamed after
  // a younger one's restore
  bit                     [63:0] pending_target      [NUM_THREADS] [          $];
  bit                            pending_ckpt        [NUM_THREADS] [          $];
  bit                            window_open         [NUM_THREADS];
  longint                        window_redirect     [NUM_THREADS];
  bit                            window_nested       [NUM_THREADS];
  longint                        window_first        [NUM_THREADS];
  int                            window_gap          [NUM_THREADS];
  bit                            renamed_at_redirect [NUM_THREADS];

  // Results: window cycles are RN1 cycles from resolution to the recovering
  // thread's first correct-path rename
  longint                        loss_windows;
  longint                        loss_window_cycles;
  longint                        loss_lost;
  longint                        loss_undecided;
  longint                        loss_not_admissible;
  longint                        loss_skipped;
  longint                        loss_other_idle     [          3];
  longint                        loss_by_offset      [          8];
  longint                        loss_deferred;
  longint                        loss_unresolved;
  int                            loss_printed;
  longint                        nested_windows;
  longint                        nested_pending;
  longint                        nested_lost;
  longint                        nested_undecided;
  longint                        nested_by_gap       [          8];
  int                            nested_printed;
  int                            undecided_printed;
  int                            lost_printed;
  string                         undecided_reason;

  function new(rks_tb_cfg cfg, rks_tb_log log);
    this.cfg = cfg;
    this.log = log;
  endfunction

  function void reset();
    for (int t = 0; t < NUM_THREADS; t++) begin
      now[t] = '0;
      for (int k = 0; k < SNAP_RING; k++) snap[k][t] = '0;
      exact[t] = 1'b1;
      flush[t] = 1'b0;
      next_uop[t] = 0;
      fence_count[t] = 0;
      fence_due[t] = 1'b0;
      for (int k = 0; k < 4; k++) redirect_seen[t][k] = -1;
      injected_seen[t] = 1'b0;
      injected_target[t] = '0;
      injected_ckpt[t] = 1'b0;
      judge[t] = 1'b0;
      window_id[t] = -1;
      pending_target[t].delete();
      pending_ckpt[t].delete();
      window_open[t] = 1'b0;
      window_redirect[t] = -1;
      window_nested[t] = 1'b0;
      window_first[t] = -1;
      window_gap[t] = 0;
      renamed_at_redirect[t] = 1'b0;
      for (int r = 0; r < ROB_SIZE; r++) begin
        load_cycle[t][r] = -1;
        store_cycle[t][r][0] = -1;
        store_cycle[t][r][1] = -1;
      end
    end
    for (int r = 0; r < MAX_PREG; r++) begin
      write_cycle[r] = -1;
      write_port[r]  = -1;
    end
    idle_queue.delete();
    windows.delete();
    reg_checks.delete();
  endfunction

  function void present(int t, dec_uop_t u, bit injected, bit [63:0] target);
    bit [15:0] flags;
    bit        int_dst;
    int        at;
    int_dst = u.dst.valid && u.dst.rclass == RC_INT && u.dst.idx != 0;
    flags   = int_dst ? FLOW_DST : 16'd0;
    flags |= u.uclass == UC_LOAD || u.uclass == UC_AMO ? FLOW_LOAD : 16'd0;
    flags |= u.uclass == UC_STORE ? FLOW_STORE : 16'd0;
    flags |= u.uclass inside {UC_FP_FMA, UC_FP_MISC, UC_FP_DIV} ? FLOW_FP_QUEUE : 16'd0;
    flags |= (flags & (FLOW_LOAD | FLOW_STORE | FLOW_FP_QUEUE)) != 0 ? 16'd0 : FLOW_INT_QUEUE;
    flags |= (flags & FLOW_INT_QUEUE) != 0 && int_dst ? FLOW_INT_DST : 16'd0;
    flags |= u.uclass inside {UC_BRANCH, UC_JAL, UC_JALR, UC_CSR, UC_SYSTEM} ? FLOW_ALU0 : 16'd0;
    flags |= u.uclass inside {UC_MUL, UC_DIV} ? FLOW_ALU2 : 16'd0;
    flags |= u.uclass == UC_DIV ? FLOW_DIV : 16'd0;
    flags |= u.ckpt_req ? FLOW_CKPT : 16'd0;
    flags |= injected ? FLOW_INJECTED : 16'd0;
    flags |= u.serialize ? FLOW_SERIAL : 16'd0;
    at = int'(now[t].presented % FLOW_RING);
    uop_flags[t][at] = flags;
    uop_pc[t][at] = u.pc;
    uop_target[t][at] = target;
    now[t].presented++;
  endfunction

  // Record the issue cycles that release memory-queue entries
  function void load_issue(int t, int robid);
    now[t].loads_issued++;
    load_cycle[t][robid%ROB_SIZE] = log.cycle;
  endfunction

  function void store_part(int t, int robid, bit data_part);
    store_cycle[t][robid%ROB_SIZE][int'(data_part)] = log.cycle;
  endfunction

  function void drained(int t);
    now[t].drained++;
  endfunction

  function void alu_write(int port, wb_t wb);
    if (!wb.valid || port >= 3 || wb.rclass != RC_INT) return;
    write_cycle[int'(wb.preg)%MAX_PREG] = log.cycle;
    write_port[int'(wb.preg)%MAX_PREG]  = port;
  endfunction

  function rks_tb_flow_count_t at(longint cycle, int t);
    return snap[int'((cycle%SNAP_RING+SNAP_RING)%SNAP_RING)][t];
  endfunction

  // Checkpoints in use can only be fewer than branches renamed and not committed,
  // because a correct resolution releases its checkpoint before the commit
  function bit ckpt_free(int t, longint own_renamed);
    longint total = 0;
    longint own = 0;
    longint renamed;
    longint used;
    for (int u = 0; u < cfg.threads; u++) begin
      renamed = u == t ? own_renamed : now[u].renamed_ckpt;
      used = renamed - at(log.cycle - 2, u).committed_ckpt;
      total += used;
      own = u == t ? used : own;
    end
    return own < cfg.ckpt_per_thread && total < cfg.num_ckpt;
  endfunction

  // Queue of a uop from its class, before any port has shown it
  function int queue_of(bit [15:0] flags);
    if ((flags & (FLOW_LOAD | FLOW_STORE)) != 0) return Q_MEM;
    if ((flags & FLOW_ALU0) != 0) return Q_INT0;
    if ((flags & FLOW_ALU2) != 0) return Q_INT1;
    if ((flags & FLOW_INT_QUEUE) != 0) return Q_INT_EITHER;
    return Q_OTHER;
  endfunction

  // Consume the renamed uops of a trace cycle
  function void rename(int t, int count);
    bit [15:0] flags;
    int        idx;
    for (int i = 0; i < count; i++) begin
      if (now[t].renamed >= now[t].presented) begin
        exact[t] = 1'b0;
        return;
      end
      idx   = int'(now[t].renamed % FLOW_RING);
      flags = uop_flags[t][idx];
      if ((flags & FLOW_INJECTED) != 0 && !injected_seen[t]) begin
        injected_seen[t]   = 1'b1;
        injected_target[t] = uop_target[t][idx];
        injected_ckpt[t]   = (flags & FLOW_CKPT) != 0 && ckpt_free(t, now[t].renamed_ckpt);
      end
      if ((flags & FLOW_INJECTED) != 0 && cfg.two_pending != 0) begin
        pending_target[t].push_back(uop_target[t][idx]);
        pending_ckpt[t].push_back((flags & FLOW_CKPT) != 0 && ckpt_free(t, now[t].renamed_ckpt));
      end
      uop_shown[t][idx] = log.cycle;
      uop_queue[t][idx] = queue_of(flags);
      uop_left[t][idx] = -1;
      uop_left_early[t][idx] = log.cycle + 2;
      now[t].renamed++;
      now[t].renamed_dst += longint'((flags & FLOW_DST) != 0);
      now[t].renamed_load += longint'((flags & FLOW_LOAD) != 0);
      now[t].renamed_store += longint'((flags & FLOW_STORE) != 0);
      now[t].renamed_int += longint'((flags & FLOW_INT_QUEUE) != 0);
      now[t].renamed_int_dst += longint'((flags & FLOW_INT_DST) != 0);
      now[t].renamed_ckpt += longint'((flags & FLOW_CKPT) != 0);
      now[t].renamed_serial += longint'((flags & FLOW_SERIAL) != 0);
    end
  endfunction

  // Count one uop as gone from the thread, retired or killed
  function void leave(int t, longint seq);
    bit [15:0] flags;
    flags = uop_flags[t][int'(seq%FLOW_RING)];
    now[t].committed++;
    now[t].committed_dst += longint'((flags & FLOW_DST) != 0);
    now[t].committed_load += longint'((flags & FLOW_LOAD) != 0);
    now[t].committed_store += longint'((flags & FLOW_STORE) != 0);
    now[t].committed_int += longint'((flags & FLOW_INT_QUEUE) != 0);
    now[t].committed_int_dst += longint'((flags & FLOW_INT_DST) != 0);
    now[t].committed_ckpt += longint'((flags & FLOW_CKPT) != 0);
    now[t].committed_serial += longint'((flags & FLOW_SERIAL) != 0);
  endfunction

  // Cycles from a select to its write on an ALU port, by the uop's class
  static function int write_delay(bit [15:0] flags);
    if ((flags & FLOW_DIV) != 0) return 2 + DIV_LATENCY;
    if ((flags & FLOW_ALU2) != 0) return 2 + MUL_LATENCY;
    return 3;
  endfunction

  // Set the release cycles of a retired uop. A select in s is seen at the ports
  // in s + 3 (a multiply's write in s + 5 and a divide's in s + 68) and by
  // admission from s + 2 at the latest and s + 1 at the earliest. A release that
  // no port shows is taken at the commit, seen in m.
  function void retire(int t, longint seq, commit_trace_t c);
    int            idx;
    int            robid;
    bit     [15:0] flags;
    longint        shown;
    longint        selected;
    idx = int'(seq % FLOW_RING);
    flags = uop_flags[t][idx];
    shown = uop_shown[t][idx];
    robid = int'(c.robid) % ROB_SIZE;
    selected = -1;
    if ((flags & FLOW_INT_DST) != 0 && !c.trap && c.dst_valid && c.rclass == RC_INT &&
        write_cycle[int'(c.preg) % MAX_PREG] >= shown + 1 + write_delay(
            flags
        )) begin
      selected = write_cycle[int'(c.preg)%MAX_PREG] - write_delay(flags);
      uop_queue[t][idx] = write_port[int'(c.preg)%MAX_PREG] == 2 ? Q_INT1 : Q_INT0;
    end else if ((flags & FLOW_LOAD) != 0 && !c.trap && load_cycle[t][robid] >= shown + 4) begin
      selected = load_cycle[t][robid] - 3;
    end else if ((flags & FLOW_STORE) != 0 && !c.trap && store_cycle[t][robid][0] >= shown + 4 &&
                 store_cycle[t][robid][1] >= shown + 4) begin
      selected = (store_cycle[t][robid][0] > store_cycle[t][robid][1] ? store_cycle[t][robid][0] :
                  store_cycle[t][robid][1]) - 3;
    end
    if (selected >= 0) begin
      uop_left[t][idx] = selected + 2;
      uop_left_early[t][idx] = selected + 1;
    end else begin
      uop_left[t][idx] = log.cycle + 2;
    end
  endfunction

  // Find the renamed uop of a commit slot, taking every uop before it as killed
  function void commit(int t, bit [63:0] pc, commit_trace_t c);
    longint seq;
    int     found;
    int     kept;
    seq = next_uop[t];
    if (!exact[t]) return;
    if (seq >= now[t].renamed || uop_pc[t][int'(seq%FLOW_RING)] != pc) begin
      found = -1;
      for (int i = 0; i < fence_count[t] && found < 0; i++) begin
        if (fence_at[t][i] >= seq && fence_at[t][i] < now[t].renamed &&
            uop_pc[t][int'(fence_at[t][i] % FLOW_RING)] == pc) begin
          found = i;
        end
      end
      if (found < 0) begin
        exact[t] = 1'b0;
        return;
      end

      // A killed uop released its entry in the squash cycle of its fence at the latest
      for (longint k = seq; k < fence_at[t][found]; k++) begin
        leave(t, k);
        uop_left[t][int'(k%FLOW_RING)] = fence_cycle[t][found] + 2;
        uop_flags[t][int'(k%FLOW_RING)] |= FLOW_KILLED;
      end
      seq = fence_at[t][found];
    end
    leave(t, seq);
    retire(t, seq, c);
    next_uop[t] = seq + 1;
    finish_register_checks(t);

    // Drop the fences now behind the oldest uop
    kept = 0;
    for (int i = 0; i < fence_count[t]; i++) begin
      if (fence_at[t][i] > seq) begin
        fence_cycle[t][kept] = fence_cycle[t][i];
        fence_at[t][kept++]  = fence_at[t][i];
      end
    end
    fence_count[t] = kept;
    now[t].unsure  = kept > 0;
  endfunction

  // Keep a recovery past the target for the register check, with the counts
  // that admission saw at RN0 cycle P = R + 3: groups picked up to P - 1 and
  // commits seen up to P - 2. Every other thread's counts must be sure, and the
  // first correct-path uop must have an integer destination. The thread's own
  // destinations in flight at P are found once its commits pass that uop.
  function bit defer_register_check(int t, int latency);
    rks_tb_flow_reg_check_t check;
    longint                 p;
    longint                 held;
    if (cfg.aside_no_register == 0 || !exact[t]) return 1'b0;
    p = stats.redirect_cycle[t] + 2;
    check.thread = t;
    check.latency = latency;
    check.first_uop = at(p + 1, t).renamed;
    check.oldest = at(p - 2, t).committed;
    if (check.first_uop >= at(
            p + 1, t
        ).presented || (uop_flags[t][int'(check.first_uop%FLOW_RING)] & FLOW_DST) == 0) begin
      return 1'b0;
    end
    check.others   = 0;
    check.reserves = 0;
    for (int v = 0; v < cfg.threads; v++) begin
      if (v == t) continue;
      if (!exact[v]) return 1'b0;
      for (longint c = p - 2; c <= p + 1; c++) begin
        if (at(c, v).unsure) return 1'b0;
      end
      held = at(p + 1, v).renamed_dst - at(p - 2, v).committed_dst;
      check.others += held;
      check.reserves += held < 4 ? 4 - held : 0;
    end
    reg_checks.push_back(check);
    return 1'b1;
  endfunction

  // Judge the checks of thread t whose first correct-path uop has left. The
  // thread's uops from the oldest one not committed by P - 2 up to that uop
  // held their registers at P unless a squash killed them. Counting every
  // killed one as released can only raise the free count, so a recovery is set
  // aside only when no register was free for certain.
  function void finish_register_checks(int t);
    longint own;
    longint free;
    for (int i = reg_checks.size() - 1; i >= 0; i--) begin
      if (reg_checks[i].thread != t || next_uop[t] <= reg_checks[i].first_uop) continue;
      own = 0;
      for (longint k = reg_checks[i].oldest; k < reg_checks[i].first_uop; k++) begin
        if ((uop_flags[t][int'(k%FLOW_RING)] & (FLOW_DST | FLOW_KILLED)) == FLOW_DST) own++;
      end
      free = cfg.shared_regs - reg_checks[i].others - own;
      if (free - 1 < reg_checks[i].reserves) begin
        aside_no_register++;
        if (aside_no_register <= 5) begin
          $display(
              "INFO: thread %0d: a recovery of %0d cycles set aside, because in R + 3 the shared registers less %0d in flight left none for its first correct-path uop beyond the other threads' reserves of %0d",
              t, reg_checks[i].latency, reg_checks[i].others + own, reg_checks[i].reserves);
        end
      end else begin
        aside_judged_late++;
        stats.count_latency(reg_checks[i].latency);
      end
      reg_checks.delete(i);
    end
  endfunction

  // Count the checks still open at the end as late recoveries
  function void flush_register_checks();
    foreach (reg_checks[i]) begin
      aside_judged_late++;
      stats.count_latency(reg_checks[i].latency);
    end
    reg_checks.delete();
    if (cfg.aside_no_register != 0) begin
      $display(
          "INFO: target: %0d recoveries past four cycles set aside because no register was free for the first correct-path uop in R + 3, %0d past four cycles with one free or undecided",
          aside_no_register, aside_judged_late);
    end
  endfunction

  function void snapshot();
    for (int t = 0; t < cfg.threads; t++) snap[int'(log.cycle%SNAP_RING)][t] = now[t];
  endfunction

  // A redirect leaves a fence unless it is the one a held wrong path waits for,
  // and starts the judgment of the oldest injected mispredict renamed since the
  // last redirect when the redirect is its own and its branch got a checkpoint
  function void redirect(int t, bit [63:0] pc, redirect_cause_e cause);
    bit held;
    flush[t] = 1'b1;
    redirect_seen[t][int'(log.cycle%4)] = log.cycle;
    held = cause == RDR_MISPREDICT && fe.held[t] && pc == fe.held_target[t];
    fence_due[t] = !held;
    if (cfg.two_pending != 0) begin
      redirect_pending(t, pc, cause);
    end else begin
      judge[t] = cause == RDR_MISPREDICT && injected_seen[t] && injected_ckpt[t] &&
                 pc == injected_target[t];
    end
    injected_seen[t] = 1'b0;
  endfunction

  // With two pending mispredicts a redirect may be that of any injected branch
  // still in flight. It resolves that branch and kills every younger one, and a
  // redirect that arrives before the thread renamed after the previous one
  // extends that recovery window, judged only when both branches had a
  // checkpoint.
  function void redirect_pending(int t, bit [63:0] pc, redirect_cause_e cause);
    int found;
    bit nested;
    found = -1;
    if (cause == RDR_MISPREDICT) begin
      foreach (pending_target[t][i]) begin
        if (found < 0 && pending_target[t][i] == pc) found = i;
      end
    end
    nested   = cause == RDR_MISPREDICT && window_open[t];
    judge[t] = found >= 0 && pending_ckpt[t][found] && (!nested || judge[t]);

    // Keep only the older branches, none after a trap or an unknown redirect
    if (found < 0) found = 0;
    while (pending_target[t].size() > found) begin
      void'(pending_target[t].pop_back());
      void'(pending_ckpt[t].pop_back());
    end

    if (cause != RDR_MISPREDICT) return;
    if (nested) begin
      window_nested[t] = 1'b1;
      window_gap[t] = int'(log.cycle - window_redirect[t]);
    end else begin
      window_first[t] = log.cycle;
    end
    window_open[t] = 1'b1;
    window_redirect[t] = log.cycle;
    renamed_at_redirect[t] = 1'b0;
  endfunction

  // Every condition but queue room for the head uop of thread u at RN0 cycle p,
  // from what the ports showed. Every release is taken as late as it may be
  // seen: picks up to p - 1 (trace p + 1), commits seen up to p - 2. The
  // free-list pre-pick queue is not seen, and is taken to hold a register while
  // many are free. A thread in its squash cycle in p may hold a group that the
  // trace never shows, counted as four uops with destinations (unseen).
  function bit admissible_but_queue(int u, longint p, int unseen);
    rks_tb_flow_count_t        picked;
    rks_tb_flow_count_t        released;
    rks_tb_flow_count_t        presented;
    bit                 [15:0] head;
    longint                    in_flight;
    longint                    reserves;
    longint                    low;
    bit                        lq_room;
    bit                        sq_room;

    picked = at(p + 1, u);
    released = at(p - 2, u);
    presented = at(p - 1, u);

    // Head uop in the rename buffer, with counts that are sure
    if (!fe.used[u] || !exact[u] || presented.presented - picked.renamed < 1) return 1'b0;
    for (longint c = p - 2; c <= p + 1; c++) begin
      if (at(c, u).unsure) return 1'b0;
    end
    head = uop_flags[u][int'(picked.renamed%FLOW_RING)];

    // Not behind a serializing uop that has not retired
    if (picked.renamed_serial - released.committed_serial > 0) return 1'b0;

    // ROB partition, one entry kept free, and the LQ and SQ without a wrap bit. A
    // uop steered to ALU0 needs an LQ and an SQ entry free.
    if (picked.renamed - released.committed > cfg.rob_part - 2) return 1'b0;
    lq_room = picked.renamed_load - released.committed_load <= cfg.lq_size - 2;
    sq_room = picked.renamed_store - released.drained <= cfg.sq_size - 2;
    if ((head & (FLOW_LOAD | FLOW_ALU0)) != 0 && !lq_room) return 1'b0;
    if ((head & (FLOW_STORE | FLOW_ALU0)) != 0 && !sq_room) return 1'b0;

    // Registers: the group may take k when free - k covers every other thread's reserve
    if ((head & FLOW_DST) != 0) begin
      in_flight = unseen;
      reserves  = 0;
      for (int v = 0; v < cfg.threads; v++) begin
        in_flight += at(p + 1, v).renamed_dst - at(p - 2, v).committed_dst;
        low = at(p - 1, v).renamed_dst - at(p, v).committed_dst;
        for (longint c = p - 2; c <= p + 1; c++) begin
          if (at(c, v).unsure || !exact[v]) low = 0;
        end
        if (v != u && low < 4) reserves += 4 - low;
      end
      if (cfg.shared_regs - in_flight - 1 < reserves) return 1'b0;
    end
    return 1'b1;
  endfunction

  // An idle cycle can be judged once every uop renamed by its trace cycle p + 1
  // has retired or was found killed
  function bit resolved(rks_tb_flow_idle_t idle);
    for (int v = 0; v < cfg.threads; v++) begin
      if (fe.used[v] && (!exact[v] || next_uop[v] < idle.renamed[v])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Entries each thread holds in each queue at RN0 cycle p, counted high and low
  function void held(rks_tb_flow_idle_t idle, output int high[NUM_THREADS][Q_COUNT],
                     output int low[NUM_THREADS][Q_COUNT]);
    int     idx;
    int     where;
    longint first;
    for (int v = 0; v < NUM_THREADS; v++) begin
      for (int q = 0; q < Q_COUNT; q++) begin
        high[v][q] = 0;
        low[v][q]  = 0;
      end
    end
    for (int v = 0; v < cfg.threads; v++) begin
      if (!fe.used[v]) continue;
      first = idle.renamed[v] > LOOKBACK ? idle.renamed[v] - LOOKBACK : 0;
      for (longint k = first; k < idle.renamed[v]; k++) begin
        idx   = int'(k % FLOW_RING);
        where = uop_queue[v][idx];
        if (where == Q_OTHER) continue;
        if (uop_left[v][idx] < 0 || uop_left[v][idx] > idle.p) begin
          if (where == Q_INT_EITHER) begin
            high[v][Q_INT0]++;
            high[v][Q_INT1]++;
          end else begin
            high[v][where]++;
          end
        end
        if (where >= 0 && uop_left_early[v][idx] > idle.p) low[v][where]++;
      end
      if (idle.unseen_group != 0 && v == idle.unseen_group - 1) begin
        for (int q = 0; q < Q_COUNT; q++) high[v][q] += RENAME_WIDTH;
      end
    end
  endfunction

  // Room for one uop of thread u in queue q: 2 when shown, 0 when ruled out, 1
  // when neither. A thread below QUEUE_RESERVE always has room. Otherwise the
  // free entries less one must cover the other threads' reserves, which may be
  // raised up to QUEUE_RESERVE_SHORT, and the thread must be under its cap.
  function int queue_room(int u, int q, int high[NUM_THREADS][Q_COUNT],
                          int low[NUM_THREADS][Q_COUNT]);
    int total_high;
    int total_low;
    int reserve_high;
    int reserve_low;
    int cap;
    total_high = 0;
    total_low = 0;
    reserve_high = 0;
    reserve_low = 0;
    cap = cfg.threads > 1 ? cfg.queue_cap : cfg.iq_size;
    for (int v = 0; v < cfg.threads; v++) begin
      total_high += high[v][q];
      total_low += low[v][q];
      if (v == u) continue;
      reserve_high += low[v][q] < QUEUE_RESERVE_SHORT ? QUEUE_RESERVE_SHORT - low[v][q] : 0;
      reserve_low += high[v][q] < QUEUE_RESERVE ? QUEUE_RESERVE - high[v][q] : 0;
    end
    if (high[u][q] < QUEUE_RESERVE) return 2;
    if (high[u][q] <= cap - 1 && cfg.iq_size - total_high - 1 >= reserve_high) return 2;
    if (low[u][q] >= cap) return 0;
    if (low[u][q] >= QUEUE_RESERVE_SHORT && cfg.iq_size - total_low - 1 < reserve_low) return 0;
    return 1;
  endfunction

  // Judge an idle cycle: 2 when some candidate was admissible, 1 when one may
  // have been, 0 when none was. The entries behind an undecided judgment are kept
  // for the report.
  function int judge_idle(rks_tb_flow_idle_t idle);
    int high[NUM_THREADS][Q_COUNT];
    int low[NUM_THREADS][Q_COUNT];
    int best;
    int room;
    int where;
    held(idle, high, low);
    best = 0;
    undecided_reason = "";
    for (int u = 0; u < cfg.threads; u++) begin
      if (!idle.candidate[u]) continue;
      where = queue_of(idle.head[u]);
      if (where == Q_INT_EITHER) begin
        room = queue_room(u, Q_INT0, high, low);
        room = room == 2 ? 2 : queue_room(u, Q_INT1, high, low) == 2 ? 2 :
            room == 0 && queue_room(u, Q_INT1, high, low) == 0 ? 0 : 1;
      end else if (where >= 0) begin
        room = queue_room(u, where, high, low);
      end else begin
        room = (idle.head[u] & FLOW_FP_QUEUE) != 0 ? 1 : 2;
      end
      if (room == 1) begin
        undecided_reason = {
          undecided_reason, $sformatf(" thread %0d (head for queue %0d):", u, where)
        };
        for (int q = 0; q < Q_COUNT; q++) begin
          undecided_reason = {undecided_reason, $sformatf(" queue %0d held", q)};
          for (int v = 0; v < cfg.threads; v++) begin
            undecided_reason = {undecided_reason, $sformatf(" %0d-%0d", low[v][q], high[v][q])};
          end
        end
      end
      best = room > best ? room : best;
    end
    return best;
  endfunction

  // Add a finished window to the results
  function void finish(int id);
    rks_tb_flow_window_t w;
    w = windows[id];
    if (!w.judged) begin
      loss_skipped++;
      windows.delete(id);
      return;
    end
    loss_windows++;
    loss_window_cycles += w.cycles;
    loss_lost += w.lost;
    loss_undecided += w.undecided;
    for (int k = 0; k < 8; k++) loss_by_offset[k] += (w.offsets >> k) & 1;
    if ((w.lost != 0 || w.undecided != 0) && loss_printed++ < 5) begin
      $display(
          "INFO: cycle %0d: recovery of thread %0d (redirect at cycle %0d) lost %0d and left %0d undecided of %0d rename cycles",
          w.close_cycle, w.thread, w.redirect, w.lost, w.undecided, w.cycles);
    end
    if (w.nested) begin
      nested_windows++;
      nested_pending += longint'(w.mark_pending);
      nested_lost += w.lost;
      nested_undecided += w.undecided;
      nested_by_gap[w.gap<7?w.gap : 7]++;
      if ((w.lost != 0 || w.undecided != 0) && nested_printed++ < 5) begin
        $display(
            "INFO: cycle %0d: thread %0d redirected at cycle %0d for the younger mispredict and at cycle %0d for the older one, restore mark %s then; other threads lost %0d and left %0d undecided of %0d rename cycles",
            w.close_cycle, w.thread, w.first_redirect, w.redirect, either(
            w.mark_pending, "pending", "not pending"), w.lost, w.undecided, w.cycles);
      end
    end
    windows.delete(id);
  endfunction

  // Print rks_disp's admission of an RN0 cycle, which the verdict does not read
  function void show_probe(longint p);
    string text;
    text = admit_probe(p);
    if (text != "") $display("INFO: admission probe: RN0 cycle %0d: %s", p, text);
  endfunction

  // Count the judgment of an idle cycle in its window, or among the idle cycles
  // outside recoveries
  function void count_idle(rks_tb_flow_idle_t idle, int best);
    int offset;
    if (idle.window < 0 || !windows.exists(idle.window)) begin
      loss_other_idle[best]++;
      return;
    end
    offset = idle.offset;
    if (best > 0) windows[idle.window].offsets |= 1 << (offset < 7 ? offset : 7);
    if (best == 2) windows[idle.window].lost++;
    if (best == 1) begin
      windows[idle.window].undecided++;
      if (undecided_printed++ < 5) begin
        $display(
            "INFO: RN0 cycle %0d, RN1 cycle R + %0d of a recovery of thread %0d: queue room undecided for%s (entries held per thread, low-high)",
            idle.p, offset, windows[idle.window].thread, undecided_reason);
        show_probe(idle.p);
      end
    end
    if (best == 2 && lost_printed++ < 5) begin
      $display(
          "INFO: RN0 cycle %0d, RN1 cycle R + %0d of a recovery of thread %0d: rename cycle lost",
          idle.p, offset, windows[idle.window].thread);
      show_probe(idle.p);
    end
    if (best == 0) loss_not_admissible++;
    windows[idle.window].open_idle--;
    if (windows[idle.window].closed && windows[idle.window].open_idle == 0) finish(idle.window);
  endfunction

  // Judge the idle cycles whose uops are all resolved, oldest first. One whose
  // uops have left the ring, or that waits behind too many, stays undecided.
  function void judge_resolved();
    bit stale;
    while (idle_queue.size() > 0) begin
      stale = idle_queue.size() > FLOW_RING;
      for (int v = 0; v < cfg.threads; v++) begin
        stale |= now[v].presented - idle_queue[0].renamed[v] > FLOW_RING - LOOKBACK;
      end
      if (stale) begin
        loss_unresolved++;
        undecided_reason = " uops that left the ring unresolved";
        count_idle(idle_queue[0], 1);
      end else if (resolved(idle_queue[0])) begin
        count_idle(idle_queue[0], judge_idle(idle_queue[0]));
      end else begin
        break;
      end
      void'(idle_queue.pop_front());
    end
  endfunction

  // Thread v's squash cycle was p: it is left out of the pick of p
  function bit squashed(int v, longint p);
    return redirect_seen[v][int'(p%4)] == p;
  endfunction

  // Judge one trace cycle: inside a recovery window of a thread, an idle cycle
  // is lost when another thread was admissible at its RN0 cycle
  function void judge_cycle(bit valid, int count);
    longint            p;
    bit                idle;
    int                rec;
    bit                any;
    rks_tb_flow_idle_t entry;
    p = log.cycle - 2;
    idle = !(valid && count > 0);
    rec = -1;
    for (int t = 0; t < cfg.threads; t++) begin
      if (stats.redirect_pending[t] && log.cycle >= stats.redirect_cycle[t]) rec = t;
    end
    if (p < SNAP_RING) return;
    if (rec >= 0 && window_id[rec] < 0) begin
      window_id[rec] = next_window++;
      windows[window_id[rec]] = '{thread: rec, redirect: stats.redirect_cycle[rec], default: 0};
    end
    if (rec >= 0) windows[window_id[rec]].cycles++;
    if (!idle) return;

    // Take the candidates now, while the snapshots of p are kept
    entry.p = p;
    entry.window = rec >= 0 ? window_id[rec] : -1;
    entry.offset = rec >= 0 ? int'(log.cycle - stats.redirect_cycle[rec]) : 0;
    entry.unseen_group = 0;
    for (int v = 0; v < cfg.threads; v++) begin
      if (squashed(v, p)) entry.unseen_group = v + 1;
    end
    any = 1'b0;
    for (int u = 0; u < NUM_THREADS; u++) begin
      entry.candidate[u] = u < cfg.threads && u != rec && !squashed(u, p) &&
          admissible_but_queue(u, p, entry.unseen_group != 0 ? RENAME_WIDTH : 0);
      entry.head[u] = u < cfg.threads ? uop_flags[u][int'(at(p+1, u).renamed%FLOW_RING)] : '0;
      entry.renamed[u] = u < cfg.threads ? at(p + 1, u).renamed : 0;
      any |= entry.candidate[u];
    end
    if (!any) begin
      if (rec >= 0) loss_not_admissible++;
      else loss_other_idle[0]++;
      return;
    end
    if (rec >= 0) windows[window_id[rec]].open_idle++;
    loss_deferred++;
    idle_queue.push_back(entry);
  endfunction

  // The trace of one cycle: consume the renamed uops, open fences after
  // flushes and judge the cycle unless it closes a recovery window
  function void rename_cycle(bit valid, int tid, int count);
    bit closing;
    if (valid && tid < cfg.threads) rename(tid, count);
    if (valid && count > 0 && tid < cfg.threads && log.cycle == window_redirect[tid]) begin
      renamed_at_redirect[tid] = 1'b1;
    end
    for (int t = 0; t < cfg.threads; t++) begin
      if (flush[t]) begin
        now[t].presented = now[t].renamed;
        flush[t] = 1'b0;
        if (fence_due[t] && fence_count[t] == FENCES) begin
          exact[t] = 1'b0;
        end else if (fence_due[t]) begin
          fence_cycle[t][fence_count[t]] = log.cycle;
          fence_at[t][fence_count[t]++] = now[t].renamed;
          now[t].unsure = 1'b1;
        end
        fence_due[t] = 1'b0;
      end
    end
    closing = 1'b0;
    for (int t = 0; t < cfg.threads; t++) begin
      closing |= stats.redirect_pending[t] && log.cycle > stats.redirect_cycle[t] && valid &&
                 tid == t && count > 0;
    end
    if (!closing) judge_cycle(valid, count);
    judge_resolved();
  endfunction

  // Close a recovery window at the recovering thread's first correct-path rename.
  // Count the younger branch's restore mark as pending at the older one's
  // resolution when the thread could have buffered a group by then and was not
  // shown picked.
  function void close(int t, bit judged);
    int id;
    if (window_id[t] < 0) begin
      window_id[t] = next_window++;
      windows[window_id[t]] = '{thread: t, redirect: stats.redirect_cycle[t], default: 0};
    end
    id = window_id[t];
    windows[id].closed = 1'b1;
    windows[id].judged = judged;
    windows[id].close_cycle = log.cycle;
    windows[id].nested = window_nested[t];
    windows[id].mark_pending = window_nested[t] && window_gap[t] >= 3 && !renamed_at_redirect[t];
    windows[id].gap = window_gap[t];
    windows[id].first_redirect = window_first[t];
    windows[id].redirect = stats.redirect_cycle[t];
    window_id[t] = -1;
    window_open[t] = 1'b0;
    window_nested[t] = 1'b0;
    if (windows[id].open_idle == 0) finish(id);
  endfunction

  // Verdict: judged recovery windows lose no rename cycle and leave none undecided.
  // Idle cycles still waiting for their uops at the end count as undecided.
  function bit failed();
    string  text;
    longint late_older;
    if (cfg.loss_check == 0) return 1'b0;
    judge_resolved();
    while (idle_queue.size() > 0) begin
      loss_unresolved++;
      undecided_reason = " uops unresolved at the end of the run";
      count_idle(idle_queue[0], 1);
      void'(idle_queue.pop_front());
    end
    $display(
        "INFO: target: recovery rename loss: %0d lost and %0d undecided of %0d rename cycles in %0d judged recoveries, target none lost; %0d idle cycles without another thread shown admissible, %0d recoveries not judged",
        loss_lost, loss_undecided, loss_window_cycles, loss_windows, loss_not_admissible,
        loss_skipped);
    $display(
        "INFO: target: idle rename cycles outside recoveries: %0d with a thread shown admissible, %0d not decided, %0d with none",
        loss_other_idle[2], loss_other_idle[1], loss_other_idle[0]);
    $display(
        "INFO: target: %0d idle cycles had their queue room judged after their uops resolved, %0d never resolved and were counted undecided",
        loss_deferred, loss_unresolved);
    if (loss_lost != 0 || loss_undecided != 0) begin
      text = "INFO: target: lost or undecided, by RN1 cycle after the resolution R:";
      for (int k = 0; k < 8; k++) begin
        if (loss_by_offset[k] != 0) begin
          text = {
            text,
            $sformatf(" R + %0d%s x%0d", k, either(k == 7, " or later", ""), loss_by_offset[k])
          };
        end
      end
      $display("%s", text);
    end
    if (cfg.two_pending != 0) begin
      text = "INFO: target: two pending mispredicts: the older resolved before the thread renamed after the younger one's restore in";
      text = {
        text,
        $sformatf(
            " %0d judged recoveries, %0d of them with the restore mark pending; by cycles between the redirects:",
            nested_windows,
            nested_pending
        )
      };
      for (int k = 1; k < 8; k++) begin
        if (nested_by_gap[k] != 0)
          text = {text, $sformatf(" %0d%s x%0d", k, either(k == 7, "+", ""), nested_by_gap[k])};
      end
      $display("%s", text);
      $display(
          "INFO: target: two pending mispredicts: %0d lost and %0d undecided rename cycles in those recoveries, target none lost",
          nested_lost, nested_undecided);
      late_older = 0;
      for (int k = 4; k < 8; k++) late_older += nested_by_gap[k];
      $display(
          "INFO: target: two pending mispredicts: %0d judged recoveries with the older redirect four or more cycles after the younger one, required at least %0d",
          late_older, cfg.min_late_older);
      if (nested_pending < cfg.min_pending) begin
        $display("ERROR: %0d recoveries judged with the restore mark pending, fewer than %0d",
                 nested_pending, cfg.min_pending);
        return 1'b1;
      end
      if (late_older < cfg.min_late_older) begin
        $display(
            "ERROR: %0d recoveries judged with the older redirect four or more cycles after the younger one, fewer than %0d",
            late_older, cfg.min_late_older);
        return 1'b1;
      end
    end
    if (loss_windows < cfg.min_recoveries) begin
      $display("ERROR: %0d recoveries judged, fewer than %0d", loss_windows, cfg.min_recoveries);
      return 1'b1;
    end
    return loss_lost > 0 || loss_undecided > 0;
  endfunction
endclass
