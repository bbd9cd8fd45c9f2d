// Rakvere-SMT uop flow and rename-loss check

// Presented uops are renamed in order, so the rename trace's counts name them.
// Counts are cumulative, and a snapshot is kept at the end of every cycle. A
// squash that kills renamed uops leaves a fence at the first uop presented
// after its redirect. The killed uops are found at the next commit, which is
// either the oldest uop not yet committed or the first uop after a fence, and
// until then the thread's counts are unsure.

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

class rks_tb_flow;
  localparam int FLOW_RING = 4096;
  localparam int SNAP_RING = 16;
  localparam int FENCES = 8;

  // Uop flags
  localparam bit [7:0] FLOW_DST = 8'd1;
  localparam bit [7:0] FLOW_LOAD = 8'd2;
  localparam bit [7:0] FLOW_STORE = 8'd4;
  localparam bit [7:0] FLOW_INT_QUEUE = 8'd8;
  localparam bit [7:0] FLOW_CKPT = 8'd16;
  localparam bit [7:0] FLOW_INJECTED = 8'd32;
  localparam bit [7:0] FLOW_INT_DST = 8'd64;
  localparam bit [7:0] FLOW_SERIAL = 8'd128;

  rks_tb_cfg          cfg;
  rks_tb_log          log;
  rks_tb_fe           fe;
  rks_tb_stats        stats;

  bit [7:0]           uop_flags[NUM_THREADS][FLOW_RING];
  bit [63:0]          uop_pc[NUM_THREADS][FLOW_RING];
  bit [63:0]          uop_target[NUM_THREADS][FLOW_RING];
  longint             next_uop[NUM_THREADS];
  longint             fence_at[NUM_THREADS][FENCES];
  int                 fence_count[NUM_THREADS];
  bit                 fence_due[NUM_THREADS];
  rks_tb_flow_count_t now[NUM_THREADS];
  rks_tb_flow_count_t snap[SNAP_RING][NUM_THREADS];
  longint             alu_writes_now;
  longint             alu_writes_snap[SNAP_RING];
  bit                 exact[NUM_THREADS];
  bit                 flush[NUM_THREADS];

  // Recovery under judgment, per thread
  bit                 injected_seen[NUM_THREADS];
  bit [63:0]          injected_target[NUM_THREADS];
  bit                 injected_ckpt[NUM_THREADS];
  bit                 judge[NUM_THREADS];
  int                 window_lost[NUM_THREADS];
  int                 window_undecided[NUM_THREADS];
  int                 window_cycles[NUM_THREADS];
  int                 window_offsets[NUM_THREADS];

  // Injected mispredicts renamed and not yet resolved, oldest first, and the
  // window of a thread whose older mispredict resolved before it renamed after
  // a younger one's restore
  bit [63:0]          pending_target[NUM_THREADS][$];
  bit                 pending_ckpt[NUM_THREADS][$];
  bit                 window_open[NUM_THREADS];
  longint             window_redirect[NUM_THREADS];
  bit                 window_nested[NUM_THREADS];
  longint             window_first[NUM_THREADS];
  int                 window_gap[NUM_THREADS];
  bit                 renamed_at_redirect[NUM_THREADS];

  // Results: window cycles are RN1 cycles from resolution to the recovering
  // thread's first correct-path rename
  longint             loss_windows;
  longint             loss_window_cycles;
  longint             loss_lost;
  longint             loss_undecided;
  longint             loss_not_admissible;
  longint             loss_skipped;
  longint             loss_other_idle[3];
  longint             loss_by_offset[8];
  int                 loss_printed;
  longint             nested_windows;
  longint             nested_pending;
  longint             nested_lost;
  longint             nested_undecided;
  longint             nested_by_gap[8];
  int                 nested_printed;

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
      injected_seen[t] = 1'b0;
      injected_target[t] = '0;
      injected_ckpt[t] = 1'b0;
      judge[t] = 1'b0;
      window_lost[t] = 0;
      window_undecided[t] = 0;
      window_cycles[t] = 0;
      window_offsets[t] = 0;
      pending_target[t].delete();
      pending_ckpt[t].delete();
      window_open[t] = 1'b0;
      window_redirect[t] = -1;
      window_nested[t] = 1'b0;
      window_first[t] = -1;
      window_gap[t] = 0;
      renamed_at_redirect[t] = 1'b0;
    end
    alu_writes_now = 0;
    for (int k = 0; k < SNAP_RING; k++) alu_writes_snap[k] = 0;
  endfunction

  function void present(int t, dec_uop_t u, bit injected, bit [63:0] target);
    bit [7:0] flags;
    bit       int_dst;
    int       at;
    int_dst = u.dst.valid && u.dst.rclass == RC_INT && u.dst.idx != 0;
    flags = int_dst ? FLOW_DST : 8'd0;
    flags |= u.uclass == UC_LOAD || u.uclass == UC_AMO ? FLOW_LOAD : 8'd0;
    flags |= u.uclass == UC_STORE ? FLOW_STORE : 8'd0;
    flags |= (flags & (FLOW_LOAD | FLOW_STORE)) != 0 ? 8'd0 : FLOW_INT_QUEUE;
    flags |= (flags & FLOW_INT_QUEUE) != 0 && int_dst ? FLOW_INT_DST : 8'd0;
    flags |= u.ckpt_req ? FLOW_CKPT : 8'd0;
    flags |= injected ? FLOW_INJECTED : 8'd0;
    flags |= u.serialize ? FLOW_SERIAL : 8'd0;
    at = int'(now[t].presented % FLOW_RING);
    uop_flags[t][at] = flags;
    uop_pc[t][at] = u.pc;
    uop_target[t][at] = target;
    now[t].presented++;
  endfunction

  function void loads_issued(int t);
    now[t].loads_issued++;
  endfunction

  function void drained(int t);
    now[t].drained++;
  endfunction

  function void alu_write(int port, bit valid);
    if (valid && port < 3) alu_writes_now++;
  endfunction

  function rks_tb_flow_count_t at(longint cycle, int t);
    return snap[int'((cycle % SNAP_RING + SNAP_RING) % SNAP_RING)][t];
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

  // Consume the renamed uops of a trace cycle
  function void rename(int t, int count);
    bit [7:0] flags;
    int       idx;
    for (int i = 0; i < count; i++) begin
      if (now[t].renamed >= now[t].presented) begin
        exact[t] = 1'b0;
        return;
      end
      idx = int'(now[t].renamed % FLOW_RING);
      flags = uop_flags[t][idx];
      if ((flags & FLOW_INJECTED) != 0 && !injected_seen[t]) begin
        injected_seen[t] = 1'b1;
        injected_target[t] = uop_target[t][idx];
        injected_ckpt[t] = (flags & FLOW_CKPT) != 0 && ckpt_free(t, now[t].renamed_ckpt);
      end
      if ((flags & FLOW_INJECTED) != 0 && cfg.two_pending != 0) begin
        pending_target[t].push_back(uop_target[t][idx]);
        pending_ckpt[t].push_back((flags & FLOW_CKPT) != 0 && ckpt_free(t, now[t].renamed_ckpt));
      end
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
    bit [7:0] flags;
    flags = uop_flags[t][int'(seq % FLOW_RING)];
    now[t].committed++;
    now[t].committed_dst += longint'((flags & FLOW_DST) != 0);
    now[t].committed_load += longint'((flags & FLOW_LOAD) != 0);
    now[t].committed_store += longint'((flags & FLOW_STORE) != 0);
    now[t].committed_int += longint'((flags & FLOW_INT_QUEUE) != 0);
    now[t].committed_int_dst += longint'((flags & FLOW_INT_DST) != 0);
    now[t].committed_ckpt += longint'((flags & FLOW_CKPT) != 0);
    now[t].committed_serial += longint'((flags & FLOW_SERIAL) != 0);
  endfunction

  // Find the renamed uop of a commit slot, taking every uop before it as killed
  function void commit(int t, bit [63:0] pc);
    longint seq;
    int     found;
    int     kept;
    seq = next_uop[t];
    if (!exact[t]) return;
    if (seq >= now[t].renamed || uop_pc[t][int'(seq % FLOW_RING)] != pc) begin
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
      for (longint k = seq; k < fence_at[t][found]; k++) leave(t, k);
      seq = fence_at[t][found];
    end
    leave(t, seq);
    next_uop[t] = seq + 1;

    // Drop the fences now behind the oldest uop
    kept = 0;
    for (int i = 0; i < fence_count[t]; i++) begin
      if (fence_at[t][i] > seq) fence_at[t][kept++] = fence_at[t][i];
    end
    fence_count[t] = kept;
    now[t].unsure = kept > 0;
  endfunction

  function void snapshot();
    for (int t = 0; t < cfg.threads; t++) snap[int'(log.cycle % SNAP_RING)][t] = now[t];
    alu_writes_snap[int'(log.cycle % SNAP_RING)] = alu_writes_now;
  endfunction

  // A redirect leaves a fence unless it is the one a held wrong path waits for,
  // and starts the judgment of the oldest injected mispredict renamed since the
  // last redirect when the redirect is its own and its branch got a checkpoint
  function void redirect(int t, bit [63:0] pc, redirect_cause_e cause);
    bit held;
    flush[t] = 1'b1;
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
    nested = cause == RDR_MISPREDICT && window_open[t];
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

  // Admissibility of the head uop of thread u at RN0 cycle p, from what the
  // ports showed. Returns 2 when every condition is shown, 1 when every one
  // but queue room is, 0 otherwise. Every release is taken as late as it may
  // be seen: picks up to p - 1 (trace p + 1), commits seen up to p - 2, ALU
  // writes and load issues seen up to p + 1 and p. The free-list pre-pick
  // queue is not seen, and is taken to hold a register while many are free.
  function int admissible(int u, longint p);
    rks_tb_flow_count_t picked;
    rks_tb_flow_count_t released;
    rks_tb_flow_count_t presented;
    rks_tb_flow_count_t a;
    rks_tb_flow_count_t b;
    bit [7:0]           head;
    longint             in_flight;
    longint             reserves;
    longint             low;
    longint             own;
    longint             total;
    longint             with_dst;
    longint             mine;
    longint             no_dst;

    picked = at(p + 1, u);
    released = at(p - 2, u);
    presented = at(p - 1, u);

    // Head uop in the rename buffer, with counts that are sure
    if (!fe.used[u] || !exact[u] || presented.presented - picked.renamed < 1) return 0;
    for (longint c = p - 2; c <= p + 1; c++) begin
      if (at(c, u).unsure) return 0;
    end
    head = uop_flags[u][int'(picked.renamed % FLOW_RING)];

    // Not behind a serializing uop that has not retired
    if (picked.renamed_serial - released.committed_serial > 0) return 0;

    // ROB partition, one entry kept free, and the LQ and SQ without a wrap bit
    if (picked.renamed - released.committed > cfg.rob_part - 2) return 0;
    if ((head & FLOW_LOAD) != 0 &&
        picked.renamed_load - released.committed_load > cfg.lq_size - 2) begin
      return 0;
    end
    if ((head & FLOW_STORE) != 0 && picked.renamed_store - released.drained > cfg.sq_size - 2) begin
      return 0;
    end

    // Registers: the group may take k when free - k covers every other thread's reserve
    if ((head & FLOW_DST) != 0) begin
      in_flight = 0;
      reserves = 0;
      for (int v = 0; v < cfg.threads; v++) begin
        in_flight += at(p + 1, v).renamed_dst - at(p - 2, v).committed_dst;
        low = at(p - 1, v).renamed_dst - at(p, v).committed_dst;
        for (longint c = p - 2; c <= p + 1; c++) begin
          if (at(c, v).unsure || !exact[v]) low = 0;
        end
        if (v != u && low < 4) reserves += 4 - low;
      end
      if (cfg.shared_regs - in_flight - 1 < reserves) return 0;
    end

    // Queue room: entries leave the integer queues at select, seen as a write three
    // cycles later for uops with a destination, and the memory queue at issue
    own = 0;
    total = 0;
    if ((head & FLOW_INT_QUEUE) != 0) begin
      with_dst = 0;
      for (int v = 0; v < cfg.threads; v++) begin
        a = at(p + 1, v);
        b = at(p - 2, v);
        mine = a.renamed_int - b.committed_int;
        no_dst = (a.renamed_int - a.renamed_int_dst) - (b.committed_int - b.committed_int_dst);
        own = v == u ? mine : own;
        with_dst += a.renamed_int_dst;
        total += no_dst > 0 ? no_dst : 0;
      end
      with_dst -= alu_writes_snap[int'(((p + 1) % SNAP_RING + SNAP_RING) % SNAP_RING)];
      total += with_dst;
    end else begin
      for (int v = 0; v < cfg.threads; v++) begin
        a = at(p + 1, v);
        mine = (a.renamed_load - at(p, v).loads_issued) +
               (a.renamed_store - at(p - 2, v).committed_store);
        own = v == u ? mine : own;
        total += mine;
      end
    end
    own = own < total ? own : total;
    return own <= cfg.queue_cap - 1 && total <= cfg.iq_size - 1 ? 2 : 1;
  endfunction

  // Judge one trace cycle: inside a recovery window of a thread, an idle cycle
  // is lost when another thread was shown admissible at its RN0 cycle
  function void judge_cycle(bit valid, int count);
    longint p;
    bit     idle;
    int     rec;
    int     best;
    int     shown;
    int     offset;
    p = log.cycle - 2;
    idle = !(valid && count > 0);
    rec = -1;
    for (int t = 0; t < cfg.threads; t++) begin
      if (stats.redirect_pending[t] && log.cycle >= stats.redirect_cycle[t]) rec = t;
    end
    if (p < SNAP_RING) return;
    best = 0;
    if (idle) begin
      for (int u = 0; u < cfg.threads; u++) begin
        if (u != rec) begin
          shown = admissible(u, p);
          best = shown > best ? shown : best;
        end
      end
    end
    if (rec < 0) begin
      loss_other_idle[best] += longint'(idle);
      return;
    end
    offset = int'(log.cycle - stats.redirect_cycle[rec]);
    window_cycles[rec]++;
    if (idle && best > 0) window_offsets[rec] |= 1 << (offset < 7 ? offset : 7);
    if (idle && best == 2) begin
      window_lost[rec]++;
    end else if (idle && best == 1) begin
      window_undecided[rec]++;
    end else if (idle) begin
      loss_not_admissible++;
    end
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
  endfunction

  // Close a recovery window at the recovering thread's first correct-path rename
  function void close(int t, bit judged);
    bit mark_pending;
    if (!judged) begin
      loss_skipped++;
    end else begin
      loss_windows++;
      loss_window_cycles += window_cycles[t];
      loss_lost += window_lost[t];
      loss_undecided += window_undecided[t];
      for (int k = 0; k < 8; k++) loss_by_offset[k] += (window_offsets[t] >> k) & 1;
      if ((window_lost[t] != 0 || window_undecided[t] != 0) && loss_printed++ < 5) begin
        $display("INFO: cycle %0d: recovery of thread %0d (redirect at cycle %0d) lost %0d and left %0d undecided of %0d rename cycles",
                 log.cycle, t, stats.redirect_cycle[t], window_lost[t], window_undecided[t],
                 window_cycles[t]);
      end

      // Count the younger branch's restore mark as pending at the older one's
      // resolution when the thread could have buffered a group by then and was not
      // shown picked
      if (window_nested[t]) begin
        mark_pending = window_gap[t] >= 3 && !renamed_at_redirect[t];
        nested_windows++;
        nested_pending += longint'(mark_pending);
        nested_lost += window_lost[t];
        nested_undecided += window_undecided[t];
        nested_by_gap[window_gap[t] < 7 ? window_gap[t] : 7]++;
        if ((window_lost[t] != 0 || window_undecided[t] != 0) && nested_printed++ < 5) begin
          $display("INFO: cycle %0d: thread %0d redirected at cycle %0d for the younger mispredict and at cycle %0d for the older one, restore mark %s then; other threads lost %0d and left %0d undecided of %0d rename cycles",
                   log.cycle, t, window_first[t], window_redirect[t],
                   either(mark_pending, "pending", "not pending"), window_lost[t],
                   window_undecided[t], window_cycles[t]);
        end
      end
    end
    window_lost[t] = 0;
    window_undecided[t] = 0;
    window_cycles[t] = 0;
    window_offsets[t] = 0;
    window_open[t] = 1'b0;
    window_nested[t] = 1'b0;
  endfunction

  // Verdict: judged recovery windows lose no rename cycle and leave none undecided
  function bit failed();
    string text;
    if (cfg.loss_check == 0) return 1'b0;
    $display("INFO: target: recovery rename loss: %0d lost and %0d undecided of %0d rename cycles in %0d judged recoveries, target none lost; %0d idle cycles without another thread shown admissible, %0d recoveries not judged",
             loss_lost, loss_undecided, loss_window_cycles, loss_windows, loss_not_admissible,
             loss_skipped);
    $display("INFO: target: idle rename cycles outside recoveries: %0d with a thread shown admissible, %0d shown admissible but for queue room, %0d with none",
             loss_other_idle[2], loss_other_idle[1], loss_other_idle[0]);
    if (loss_lost != 0 || loss_undecided != 0) begin
      text = "INFO: target: lost or undecided, by RN1 cycle after the resolution R:";
      for (int k = 0; k < 8; k++) begin
        if (loss_by_offset[k] != 0) begin
          text = {text, $sformatf(" R + %0d%s x%0d", k, either(k == 7, " or later", ""),
                                  loss_by_offset[k])};
        end
      end
      $display("%s", text);
    end
    if (cfg.two_pending != 0) begin
      text = "INFO: target: two pending mispredicts: the older resolved before the thread renamed after the younger one's restore in";
      text = {text, $sformatf(" %0d judged recoveries, %0d of them with the restore mark pending; by cycles between the redirects:",
                              nested_windows, nested_pending)};
      for (int k = 1; k < 8; k++) begin
        if (nested_by_gap[k] != 0) text = {text, $sformatf(" %0d%s x%0d", k, either(k == 7, "+", ""), nested_by_gap[k])};
      end
      $display("%s", text);
      $display("INFO: target: two pending mispredicts: %0d lost and %0d undecided rename cycles in those recoveries, target none lost",
               nested_lost, nested_undecided);
      if (nested_pending < cfg.min_pending) begin
        $display("ERROR: %0d recoveries judged with the restore mark pending, fewer than %0d",
                 nested_pending, cfg.min_pending);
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
