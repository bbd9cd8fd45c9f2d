// Rakvere-SMT queue cap check

// A pick of one thread to be judged once its uops have left: RN0 cycle, its
// uops in the thread's order, and for the first pick after the active set grew,
// the access phase of that THREAD_EN write, the trace cycle of the group before
// it and that of the thread's last commit slot before it
typedef struct {
  longint p;
  longint first;
  int     count;
  bit     growth;
  longint write_cycle;
  longint previous;
  longint committed;
} rks_tb_cap_pick_t;

// A squash whose flush waits for the trace of the next cycle
typedef struct {
  longint          cycle;
  bit [63:0]       pc;
  redirect_cause_e cause;
} rks_tb_cap_flush_t;

// A write of THREAD_EN or QUEUE_CAPq by its access phase
typedef struct {
  longint a;
  int     value;
} rks_tb_cap_write_t;

class rks_tb_cap;
  localparam int RING = 4096;
  localparam int FENCES = 8;
  localparam int LOOKBACK = 2 * ROB_SIZE + 2 * RENAME_WIDTH;
  localparam int LOAD_RING = 1024;
  localparam int SHOW = 10;
  localparam longint NEVER = 64'sh7fff_ffff_ffff_ffff;

  // Uop kinds, by the queue their class binds them to
  localparam int K_ALU = 0;
  localparam int K_INT0 = 1;
  localparam int K_MUL = 2;
  localparam int K_DIV = 3;
  localparam int K_LOAD = 4;
  localparam int K_STORE = 5;
  localparam int K_FP = 6;
  localparam int K_UNKNOWN = 7;

  rks_tb_cfg                cfg;
  rks_tb_log                log;

  // Per uop: PC, kind, the queue it surely takes (or -1) and the queues it may
  // take, its pick, the bounds of its release cycle and the cycle it left
  bit                [63:0] uop_pc            [NUM_THREADS] [     RING];
  int                       uop_kind          [NUM_THREADS] [     RING];
  int                       uop_queue         [NUM_THREADS] [     RING];
  bit                [ 3:0] uop_maybe         [NUM_THREADS] [     RING];
  longint                   uop_pick          [NUM_THREADS] [     RING];
  longint                   uop_low           [NUM_THREADS] [     RING];
  longint                   uop_high          [NUM_THREADS] [     RING];
  longint                   uop_left          [NUM_THREADS] [     RING];
  bit                       uop_retired       [NUM_THREADS] [     RING];
  bit                       uop_discarded     [NUM_THREADS] [     RING];

  // Uop order of each thread, and the squashes whose uops are not yet resolved
  longint                   presented         [NUM_THREADS];
  longint                   renamed           [NUM_THREADS];
  longint                   next_uop          [NUM_THREADS];
  bit                       followed          [NUM_THREADS];
  longint                   fence_at          [NUM_THREADS] [   FENCES];
  longint                   fence_cycle       [NUM_THREADS] [   FENCES];
  int                       fence_count       [NUM_THREADS];
  rks_tb_cap_flush_t        flushes           [NUM_THREADS] [        $];
  longint                   last_group        [NUM_THREADS];
  longint                   last_commit       [NUM_THREADS];
  rks_tb_cap_pick_t         pending           [NUM_THREADS] [        $];

  // Port evidence: last issue of each ROB id, last ALU write of each register
  longint                   load_cycle        [NUM_THREADS] [ ROB_SIZE];
  longint                   store_cycle       [NUM_THREADS] [ ROB_SIZE] [2];
  longint                   fp_cycle          [NUM_THREADS] [ ROB_SIZE];
  longint                   load_select       [NUM_THREADS] [LOAD_RING];
  longint                   write_cycle       [   MAX_PREG];
  int                       write_port        [   MAX_PREG];

  // Register writes in force
  rks_tb_cap_write_t        thread_en         [          $];
  rks_tb_cap_write_t        caps              [     NUM_IQ] [        $];
  bit                       growth_due        [NUM_THREADS];
  longint                   growth_write      [NUM_THREADS];

  // Results over the whole run, kept across a reset
  longint                   under             [     NUM_IQ];
  longint                   over              [     NUM_IQ];
  longint                   undecided         [     NUM_IQ];
  longint                   one_active;
  longint                   not_followed;
  longint                   at_reset;
  longint                   growths;
  longint                   growths_exact;
  longint                   growths_over;
  longint                   growths_undecided;
  int                       over_shown;
  int                       undecided_shown;

  function new(rks_tb_cfg cfg, rks_tb_log log);
    this.cfg = cfg;
    this.log = log;
  endfunction

  static function string queue_name(int q);
    case (q)
      0: return "INT0";
      1: return "INT1";
      2: return "MEM";
      default: return "FP";
    endcase
  endfunction

  static function int ones(int mask);
    int count = 0;
    for (int t = 0; t < NUM_THREADS; t++) count += (mask >> t) & 1;
    return count;
  endfunction

  // Start from the reset state of the block; picks still waiting are not judged
  function void reset();
    for (int t = 0; t < NUM_THREADS; t++) begin
      at_reset += pending[t].size();
      pending[t].delete();
      presented[t] = 0;
      renamed[t] = 0;
      next_uop[t] = 0;
      followed[t] = 1'b1;
      fence_count[t] = 0;
      flushes[t].delete();
      last_group[t]  = -1;
      last_commit[t] = -1;
      growth_due[t]  = 1'b0;
      for (int r = 0; r < ROB_SIZE; r++) begin
        load_cycle[t][r] = -1;
        store_cycle[t][r][0] = -1;
        store_cycle[t][r][1] = -1;
        fp_cycle[t][r] = -1;
      end
      for (int k = 0; k < LOAD_RING; k++) load_select[t][k] = -1;
    end
    for (int r = 0; r < MAX_PREG; r++) begin
      write_cycle[r] = -1;
      write_port[r]  = -1;
    end
    thread_en.delete();
    for (int q = 0; q < NUM_IQ; q++) caps[q].delete();
  endfunction

  function bit fp_register(areg_t r);
    return r.valid && r.rclass == RC_FP;
  endfunction

  // Kind of a presented uop. A uop that traps at DS, or whose class binds it to
  // no queue of this build, may hold an entry of any queue until it leaves.
  function int kind_of(dec_uop_t u);
    bit fp;
    fp = u.uclass inside {UC_FP_FMA, UC_FP_MISC, UC_FP_DIV} || fp_register(u.src1) ||
        fp_register(u.src2) || fp_register(u.src3) || fp_register(u.dst);
    if (u.exc_valid || u.uclass == UC_NOP || (fp && !HAS_FP)) return K_UNKNOWN;
    case (u.uclass)
      UC_ALU: return K_ALU;
      UC_BRANCH, UC_JAL, UC_JALR, UC_CSR, UC_SYSTEM: return K_INT0;
      UC_MUL: return K_MUL;
      UC_DIV: return K_DIV;
      UC_LOAD, UC_AMO: return K_LOAD;
      UC_STORE: return K_STORE;
      UC_FP_FMA, UC_FP_MISC, UC_FP_DIV: return K_FP;
      default: return K_UNKNOWN;
    endcase
  endfunction

  static function int queue_of(int kind);
    case (kind)
      K_INT0: return 0;
      K_MUL, K_DIV: return 1;
      K_LOAD, K_STORE: return 2;
      K_FP: return 3;
      default: return -1;
    endcase
  endfunction

  function bit [3:0] maybe_of(int kind);
    if (kind == K_ALU) return 4'b0011;
    if (kind == K_UNKNOWN) return 4'((1 << NUM_IQ) - 1);
    return 4'(1 << queue_of(kind));
  endfunction

  function void lose(int t, string reason);
    if (!followed[t]) return;
    followed[t] = 1'b0;
    not_followed += pending[t].size();
    pending[t].delete();
    $display("INFO: cycle %0d: queue cap: thread %0d is no longer followed, because %s", log.cycle,
             t, reason);
  endfunction

  function void present(int t, dec_uop_t u);
    int at;
    at = int'(presented[t] % RING);
    uop_pc[t][at] = u.pc;
    uop_kind[t][at] = kind_of(u);
    presented[t]++;
  endfunction

  // Register writes take effect at the end of their access phase in cycle a
  function void apb_write(bit [11:0] addr, bit [31:0] data, longint a);
    int word;
    int q;
    int earlier;
    word = int'(addr[11:2]);
    if (word == int'(REG_THREAD_EN[11:2])) begin
      earlier = active_target(NEVER);
      thread_en.push_back('{a: a, value: int'(data)});
      for (int t = 0; t < NUM_THREADS; t++) begin
        growth_due[t]   = ones(earlier) < 2 && ones(int'(data)) >= 2 && data[t];
        growth_write[t] = a;
      end
    end
    q = word - int'(REG_QUEUE_CAP[11:2]);
    if (q >= 0 && q < NUM_IQ) caps[q].push_back('{a: a, value: int'(data)});
  endfunction

  // Mask of the latest THREAD_EN write in access phase by cycle a_max, or the
  // reset mask
  function int active_target(longint a_max);
    for (int i = thread_en.size() - 1; i >= 0; i--) begin
      if (thread_en[i].a <= a_max) return thread_en[i].value;
    end
    return (1 << NUM_THREADS) - 1;
  endfunction

  // The threads of a pick in RN0 cycle p. A write in access phase a stops
  // renaming from a + 3 until ACTIVE shows its target, so a pick from a + 3 on
  // is made with that target and a pick before it with the set before.
  function int active_at(longint p);
    return active_target(p - 3);
  endfunction

  // Caps that may be in force at a pick in RN0 cycle p. The Interface page does
  // not give the cycle in which a written cap reaches admission, so a write in
  // access phase a is taken as certain from a + 4 and either value is allowed
  // in a + 1 to a + 3.
  function void cap_at(int q, longint p, output int least, output int most);
    int in_force;
    in_force = QUEUE_CAP_RESET;
    foreach (caps[q][i]) if (caps[q][i].a <= p - 4) in_force = caps[q][i].value;
    least = in_force;
    most  = in_force;
    foreach (caps[q][i]) begin
      if (caps[q][i].a > p - 4 && caps[q][i].a < p) begin
        least = caps[q][i].value < least ? caps[q][i].value : least;
        most  = caps[q][i].value > most ? caps[q][i].value : most;
      end
    end
  endfunction

  function longint thread_en_access();
    return thread_en.size() > 0 ? thread_en[$].a : -1;
  endfunction

  function void redirect(int t, bit [63:0] pc, redirect_cause_e cause);
    flushes[t].push_back('{cycle: log.cycle, pc: pc, cause: cause});
  endfunction

  // A group of the thread traced in c was picked in RN0 cycle c - 2
  function void rename(bit valid, int t, int count);
    rks_tb_cap_pick_t pick;
    int               at;
    if (valid && count > 0 && t < cfg.threads && followed[t]) begin
      pick = '{
          p: log.cycle - 2,
          first: renamed[t],
          count: count,
          growth: 1'b0,
          write_cycle: -1,
          previous: last_group[t],
          committed: last_commit[t]
      };
      if (growth_due[t] && pick.p >= growth_write[t] + 3) begin
        pick.growth = 1'b1;
        pick.write_cycle = growth_write[t];
        growth_due[t] = 1'b0;
      end
      for (int i = 0; i < count; i++) begin
        if (renamed[t] >= presented[t]) begin
          lose(t, "the rename trace shows more uops than were presented");
          break;
        end
        at = int'(renamed[t] % RING);
        uop_queue[t][at] = queue_of(uop_kind[t][at]);
        uop_maybe[t][at] = maybe_of(uop_kind[t][at]);
        uop_pick[t][at] = pick.p;
        uop_low[t][at] = pick.p + 2;
        uop_high[t][at] = NEVER;
        uop_left[t][at] = -1;
        uop_retired[t][at] = 1'b0;
        uop_discarded[t][at] = 1'b0;
        renamed[t]++;
      end
      if (followed[t]) pending[t].push_back(pick);
      last_group[t] = log.cycle;
      if (renamed[t] - next_uop[t] > RING - LOOKBACK - 4 * RENAME_WIDTH) begin
        lose(t, "too many of its uops are unresolved");
      end
    end

    // Flush a thread in the cycle after its squash, once a group that was at
    // RN1 in the squash cycle has been traced, in case the trace shows it
    for (int u = 0; u < cfg.threads; u++) begin
      while (flushes[u].size() > 0 && flushes[u][0].cycle < log.cycle)
      flush(u, flushes[u].pop_front());
    end
  endfunction

  // Drop the uops presented and not renamed, and fence the first uop presented
  // after the squash. A group at RN1 in the squash cycle is given back in that
  // cycle, so it is sure to be held only in its pick cycle.
  function void flush(int t, rks_tb_cap_flush_t squash);
    if (!followed[t]) return;
    presented[t] = renamed[t];
    for (longint k = renamed[t] - 1; k >= next_uop[t] && k >= renamed[t] - RENAME_WIDTH; k--) begin
      if (uop_pick[t][int'(k%RING)] == squash.cycle - 1) uop_discarded[t][int'(k%RING)] = 1'b1;
    end
    if (squash.cause == RDR_REFETCH) refetch(t, squash);
    if (fence_count[t] > 0 && fence_at[t][fence_count[t]-1] == renamed[t]) begin
      fence_cycle[t][fence_count[t]-1] = squash.cycle;
    end else if (fence_count[t] == FENCES) begin
      lose(t, "too many squashes are unresolved");
    end else begin
      fence_at[t][fence_count[t]] = renamed[t];
      fence_cycle[t][fence_count[t]] = squash.cycle;
      fence_count[t]++;
    end
  endfunction

  // A refetch flushes the thread from the load at its ROB head, so every uop
  // not yet committed is killed, either by it or by an earlier squash. The
  // refetched load shares its PC with the killed one and would be matched to it
  // at the next commit, so the uops are killed here. The load must be the oldest
  // uop or the first after a fence.
  function void refetch(int t, rks_tb_cap_flush_t squash);
    bit found;
    found = next_uop[t] < renamed[t] && uop_pc[t][int'(next_uop[t]%RING)] == squash.pc;
    for (int i = 0; i < fence_count[t]; i++) begin
      found |= fence_at[t][i] >= next_uop[t] && fence_at[t][i] < renamed[t] &&
          uop_pc[t][int'(fence_at[t][i] % RING)] == squash.pc;
    end
    if (next_uop[t] == renamed[t]) return;
    if (!found) begin
      lose(t, $sformatf("no uop of its refetch at pc 0x%0h is found", squash.pc));
      return;
    end
    kill(t, next_uop[t], renamed[t], squash.cycle);
    next_uop[t] = renamed[t];
    fence_count[t] = 0;
    judge_ready(t);
  endfunction

  // Killed uops held their entries through the squash cycle at the latest, and
  // until their DS cycle at least unless their group was discarded at RN1
  function void kill(int t, longint from, longint to, longint squash);
    int at;
    for (longint k = from; k < to; k++) begin
      at = int'(k % RING);
      uop_low[t][at] = uop_pick[t][at] + (uop_discarded[t][at] ? 0 : 2);
      uop_high[t][at] = squash;
      uop_left[t][at] = squash;
    end
  endfunction

  // Port evidence
  function void alu_write(int port, wb_t wb);
    if (!wb.valid || port >= 3 || wb.rclass != RC_INT) return;
    write_cycle[int'(wb.preg)%MAX_PREG] = log.cycle;
    write_port[int'(wb.preg)%MAX_PREG]  = port;
  endfunction

  function void load_issue(bit valid, load_req_t req);
    int t;
    if (!valid) return;
    t = int'(req.tid) % NUM_THREADS;
    load_cycle[t][int'(req.robid)%ROB_SIZE] = log.cycle;
    if (!req.amo) load_select[t][int'((log.cycle-3)%LOAD_RING)] = log.cycle - 3;
  endfunction

  function void store_issue(bit valid, store_req_t req);
    if (!valid) return;
    store_cycle[int'(req.tid)%NUM_THREADS][int'(req.robid)%ROB_SIZE][int'(req.data_part)] =
        log.cycle;
  endfunction

  function void fp_issue(bit valid, fp_req_t req);
    if (!valid) return;
    fp_cycle[int'(req.tid)%NUM_THREADS][int'(req.robid)%ROB_SIZE] = log.cycle;
  endfunction

  // A single-cycle ALU uop or multiply selected in s keeps its entry until the
  // hit of every load whose shadow it carries is confirmed, at most s + 3. It
  // can carry one only when a load of its thread was selected in s - 7 to s - 5.
  function bit shadow_possible(int t, longint s);
    if (log.cycle - s > LOAD_RING - 16) return 1'b1;
    for (longint n = s - 7; n <= s - 5; n++) begin
      if (n >= 0 && load_select[t][int'(n%LOAD_RING)] == n) return 1'b1;
    end
    return 1'b0;
  endfunction

  static function int write_delay(int kind);
    if (kind == K_DIV) return 2 + DIV_LATENCY;
    if (kind == K_MUL) return 2 + MUL_LATENCY;
    return 3;
  endfunction

  // Release bounds of a uop whose commit slot is seen in m. A port shows the
  // select s of its last part in s + 3. Without that, the entry is held at least
  // until the earliest DS release, two cycles after the pick, and at most until
  // the commit.
  function void retire(int t, longint seq, commit_trace_t c);
    int     at;
    int     kind;
    int     robid;
    int     preg;
    longint p;
    longint s;
    bit     shadow;
    at = int'(seq % RING);
    kind = uop_kind[t][at];
    p = uop_pick[t][at];
    robid = int'(c.robid) % ROB_SIZE;
    preg = int'(c.preg) % MAX_PREG;
    s = -1;
    shadow = 1'b0;
    uop_left[t][at] = log.cycle;
    uop_retired[t][at] = 1'b1;
    if (c.trap) begin
      uop_low[t][at]  = p + 2;
      uop_high[t][at] = log.cycle + 2;
      return;
    end
    case (kind)
      K_LOAD: if (load_cycle[t][robid] >= p + 6) s = load_cycle[t][robid] - 3;
      K_STORE: begin
        if (store_cycle[t][robid][0] >= p + 6 && store_cycle[t][robid][1] >= p + 6) begin
          s = (store_cycle[t][robid][0] > store_cycle[t][robid][1] ? store_cycle[t][robid][0] :
               store_cycle[t][robid][1]) - 3;
        end
      end
      K_FP: if (fp_cycle[t][robid] >= p + 6) s = fp_cycle[t][robid] - 3;
      K_ALU, K_INT0, K_MUL, K_DIV: begin
        if (c.dst_valid && c.rclass == RC_INT && write_cycle[preg] >= p + 3 + write_delay(
                kind
            ) && (kind == K_ALU || write_port[preg] == (kind == K_INT0 ? 0 : 2))) begin
          s = write_cycle[preg] - write_delay(kind);
          shadow = kind != K_DIV && shadow_possible(t, s);
          if (kind == K_ALU) begin
            uop_queue[t][at] = write_port[preg] == 2 ? 1 : 0;
            uop_maybe[t][at] = 4'(1 << uop_queue[t][at]);
          end
        end
      end
      default: ;
    endcase
    if (s >= 0) begin
      uop_low[t][at]  = s;
      uop_high[t][at] = shadow ? s + 3 : s;
    end else begin
      uop_low[t][at]  = p + 2;
      uop_high[t][at] = log.cycle;
    end
  endfunction

  // Find the renamed uop of a commit slot, taking every uop before it as killed
  function void commit(commit_trace_t c);
    int     t;
    longint seq;
    int     found;
    int     kept;
    t = int'(c.tid);
    if (t >= cfg.threads) return;
    last_commit[t] = log.cycle;
    if (!followed[t]) return;
    seq = next_uop[t];
    if (seq >= renamed[t] || uop_pc[t][int'(seq%RING)] != c.pc) begin
      found = -1;
      for (int i = 0; i < fence_count[t] && found < 0; i++) begin
        if (fence_at[t][i] >= seq && fence_at[t][i] < renamed[t] &&
            uop_pc[t][int'(fence_at[t][i] % RING)] == c.pc) begin
          found = i;
        end
      end
      if (found < 0) begin
        lose(t, $sformatf("its commit at pc 0x%0h matches no renamed uop", c.pc));
        return;
      end
      kill(t, seq, fence_at[t][found], fence_cycle[t][found]);
      seq = fence_at[t][found];
    end
    retire(t, seq, c);
    next_uop[t] = seq + 1;

    // Drop the fences now behind the oldest uop
    kept = 0;
    for (int i = 0; i < fence_count[t]; i++) begin
      if (fence_at[t][i] > seq) begin
        fence_at[t][kept] = fence_at[t][i];
        fence_cycle[t][kept++] = fence_cycle[t][i];
      end
    end
    fence_count[t] = kept;
    judge_ready(t);
  endfunction

  function void judge_ready(int t);
    while (pending[t].size() > 0 && pending[t][0].first + pending[t][0].count <= next_uop[t]) begin
      judge(t, pending[t].pop_front());
    end
  endfunction

  // Judge a pick in RN0 cycle p for every queue its group may take. An entry is
  // held in p when it was picked by p and released in p or later, because
  // admission sees a release one cycle after it at the earliest. A pick is over
  // the cap when the entries surely held exceed the largest cap that can be in
  // force, within it when the entries possibly held do not exceed the smallest,
  // and undecided otherwise. A uop not yet resolved, at the end of a run, is
  // held from its pick to the end.
  function void judge(int t, rks_tb_cap_pick_t pick);
    int     mask;
    int     take_low      [NUM_IQ];
    int     take_high     [NUM_IQ];
    int     low           [NUM_IQ];
    int     high          [NUM_IQ];
    int     least         [NUM_IQ];
    int     most          [NUM_IQ];
    int     at;
    int     q;
    longint last;
    longint held_low;
    longint held_high;
    bit     any_over;
    bit     any_undecided;
    string  text;
    string  verdict;

    mask = active_at(pick.p);
    if (ones(mask) < 2) begin
      one_active++;
      return;
    end
    for (int i = 0; i < NUM_IQ; i++) begin
      take_low[i] = 0;
      take_high[i] = 0;
      low[i] = 0;
      high[i] = 0;
    end
    last = pick.first + pick.count - 1;
    for (longint k = last; k >= 0 && k >= last - LOOKBACK; k--) begin
      at = int'(k % RING);
      if (k < pick.first && uop_retired[t][at] && uop_high[t][at] < pick.p &&
          uop_left[t][at] + 2 < pick.p) begin
        break;
      end
      held_low = k < next_uop[t] ? uop_low[t][at] :
          uop_pick[t][at] + (uop_discarded[t][at] ? 0 : 2);
      held_high = k < next_uop[t] ? uop_high[t][at] : NEVER;
      q = uop_queue[t][at];
      if (q >= 0 && held_low >= pick.p) begin
        low[q]++;
        if (k >= pick.first) take_low[q]++;
      end
      for (int i = 0; i < NUM_IQ; i++) begin
        if (uop_maybe[t][at][i] && held_high >= pick.p) begin
          high[i]++;
          if (k >= pick.first) take_high[i]++;
        end
      end
    end

    any_over = 1'b0;
    any_undecided = 1'b0;
    text = "";
    for (int i = 0; i < NUM_IQ; i++) begin
      if (take_high[i] == 0) continue;
      cap_at(i, pick.p, least[i], most[i]);
      text = {text, $sformatf(" %s %0d-%0d", queue_name(i), low[i], high[i])};
      if (take_low[i] > 0 && low[i] > most[i]) begin
        over[i]++;
        any_over = 1'b1;
        if (over_shown++ < SHOW) begin
          $display(
              "ERROR: queue cap: thread %0d holds at least %0d %s entries (at most %0d) after its pick in RN0 cycle %0d (rename trace cycle %0d) took %0d, over QUEUE_CAP%0d of %0d with THREAD_EN 0x%0h in force",
              t, low[i], queue_name(i), high[i], pick.p, pick.p + 2, take_low[i], i, most[i], mask);
        end
      end else if (high[i] <= least[i]) begin
        under[i]++;
      end else begin
        undecided[i]++;
        any_undecided = 1'b1;
        if (undecided_shown++ < SHOW) begin
          $display(
              "INFO: queue cap: undecided: thread %0d holds %0d to %0d %s entries after its pick in RN0 cycle %0d, QUEUE_CAP%0d %0d",
              t, low[i], high[i], queue_name(i), pick.p, i, least[i]);
        end
      end
    end
    if (!pick.growth) return;
    growths++;
    growths_over += longint'(any_over);
    growths_undecided += longint'(any_undecided && !any_over);
    growths_exact += longint'(!any_undecided && !any_over);
    verdict =
        either(any_over, "over the cap", either(any_undecided, "undecided", "within the cap"));
    $display(
        "INFO: queue cap: thread %0d's first group after THREAD_EN 0x%0h (access phase %0d, its last group before traced in %0d, its last commit slot in %0d) picked in RN0 cycle %0d with %0d uops, entries held low-high:%s, %s",
        t, mask, pick.write_cycle, pick.previous, pick.committed, pick.p, pick.count, text,
        verdict);
  endfunction

  // Judge what is left, print the results, and return whether a pick was over
  function bit finish();
    longint total_over;
    string  text;
    for (int t = 0; t < cfg.threads; t++) begin
      while (flushes[t].size() > 0) flush(t, flushes[t].pop_front());
      while (pending[t].size() > 0) judge(t, pending[t].pop_front());
    end
    total_over = 0;
    text = "";
    for (int q = 0; q < NUM_IQ; q++) begin
      total_over += over[q];
      text = {text, either(q == 0, " ", "; "), queue_name(q)};
      text = {
        text, $sformatf(" %0d within, %0d over, %0d undecided", under[q], over[q], undecided[q])
      };
    end
    $display(
        "INFO: target: queue caps at picks with two or more threads active:%s, target none over",
        text);
    $display(
        "INFO: target: queue caps: not judged: %0d picks with one thread active, %0d picks of threads no longer followed, %0d picks waiting at a reset",
        one_active, not_followed, at_reset);
    if (growths > 0) begin
      $display(
          "INFO: target: queue caps: %0d first groups after the active set grew, %0d within the cap, %0d over, %0d undecided",
          growths, growths_exact, growths_over, growths_undecided);
    end
    return total_over > 0;
  endfunction
endclass
