// Free list testbench

`include "rks_defines.svh"

module tb_rks_free;
  import rks_pkg::*;
  import tb_rks_free_model::*;

  localparam int NUM_CLASSES = HAS_FP ? 2 : 1;
  localparam int INT = 0;
  localparam int FP = 1;
  localparam int MAX_INFLIGHT = ROB_SIZE / NUM_THREADS;
  localparam longint WATCHDOG_CYCLES = 60000;

  // In-flight destination of a thread, in program order
  typedef struct {
    int cls;
    int areg;
    int preg;
    int old;
  } dst_t;

  logic                                           clk;
  logic                                           rst_n;
  tmask_t                                         active;
  pick_t                                          pick;
  logic        [   GRP_CNT_W-1:0]                 int_pop;
  logic        [   GRP_CNT_W-1:0]                 fp_pop;
  preg_alloc_t [RENAME_WIDTH-1:0]                 alloc;
  tid_t                                           rn1_tid_port;
  squash_t                                        squash;
  preg_t       [RENAME_WIDTH-1:0]                 int_head;
  preg_t       [RENAME_WIDTH-1:0]                 fp_head;
  logic        [ NUM_THREADS-1:0][ GRP_CNT_W-1:0] int_limit;
  logic        [ NUM_THREADS-1:0][ GRP_CNT_W-1:0] fp_limit;
  logic        [ NUM_THREADS-1:0][ GRP_CNT_W-1:0] int_limit_unpromised;
  logic        [ NUM_THREADS-1:0][ GRP_CNT_W-1:0] fp_limit_unpromised;
  commit_t     [COMMIT_WIDTH-1:0]                 commit;
  walk_t       [  WALK_WIDTH-1:0]                 walk;
  restore_t                                       restore;
  logic        [  PREG_CNT_W-1:0]                 int_free;
  logic        [  PREG_CNT_W-1:0]                 fp_free;
  logic        [ NUM_THREADS-1:0][PREG_CNT_W-1:0] int_occ;
  logic        [ NUM_THREADS-1:0][PREG_CNT_W-1:0] fp_occ;

  rks_free dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .active_i              (active),
      .pick_i                (pick),
      .int_pop_i             (int_pop),
      .fp_pop_i              (fp_pop),
      .alloc_i               (alloc),
      .rn1_tid_i             (rn1_tid_port),
      .squash_i              (squash),
      .int_head_o            (int_head),
      .fp_head_o             (fp_head),
      .int_limit_o           (int_limit),
      .fp_limit_o            (fp_limit),
      .int_limit_unpromised_o(int_limit_unpromised),
      .fp_limit_unpromised_o (fp_limit_unpromised),
      .commit_i              (commit),
      .walk_i                (walk),
      .restore_i             (restore),
      .int_free_o            (int_free),
      .fp_free_o             (fp_free),
      .int_occ_o             (int_occ),
      .fp_occ_o              (fp_occ)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference model and the testbench's view of the threads
  // ---------------------------------------------------------------------------
  free_class_model model[NUM_CLASSES];
  int errors;
  longint cycle;

  int spec_map[NUM_THREADS][2][32];
  int com_map[NUM_THREADS][2][32];
  dst_t inflight[NUM_THREADS][$];
  bit active_prev[NUM_THREADS];
  tmask_t active_next;

  // Group at RN1: destination class of each uop (-1 none) and register
  bit rn1_valid;
  bit rn1_discard;
  int rn1_tid;
  int rn1_cls[$];
  int rn1_areg[$];

  // Walk engine: one thread at a time, others wait
  bit walk_pending[NUM_THREADS];
  bit walk_is_trap[NUM_THREADS];
  int walk_stop[NUM_THREADS];
  int walk_thread;

  // Random knobs, in percent
  bit random_on;
  int p_pick;
  int p_commit;
  int p_restore;
  int p_walk;
  int p_trap;
  int p_fp;

  // Directed requests for the next cycle
  int force_pick_tid;
  int force_pick_cls[$];
  int force_pick_areg[$];
  int force_commit[NUM_THREADS];
  int force_restore_tid;
  int force_restore_keep;

  // Coverage counters
  int n_pick;
  int n_alloc;
  int n_commit_free;
  int n_walk_free;
  int n_restore;
  int n_trap;
  int n_walk_start;
  int n_restore_walk_cancel;
  int n_restore_with_pop_and_commit;
  int n_limit_short;
  int n_discard;
  int n_unpromised;
  int n_rn1_dropped;

  function automatic void fail(string msg);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic int dut_limit(int cls, int t);
    return (cls == INT) ? int'(int_limit[t]) : int'(fp_limit[t]);
  endfunction

  function automatic int dut_limit_unpromised(int cls, int t);
    return (cls == INT) ? int'(int_limit_unpromised[t]) : int'(fp_limit_unpromised[t]);
  endfunction

  function automatic int dut_head(int cls, int j);
    return (cls == INT) ? int'(int_head[j]) : int'(fp_head[j]);
  endfunction

  // Reset state of the maps: x(i) of thread t in register t*31+i-1, f(i) in t*32+i
  function automatic void reset_system();
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < 32; i++) begin
        spec_map[t][INT][i] = (i == 0) ? -1 : t * NUM_AREG_INT + i - 1;
        spec_map[t][FP][i]  = t * NUM_AREG_FP + i;
        com_map[t][INT][i]  = spec_map[t][INT][i];
        com_map[t][FP][i]   = spec_map[t][FP][i];
      end
      inflight[t].delete();
      walk_pending[t] = 1'b0;
      walk_is_trap[t] = 1'b0;
      walk_stop[t] = 0;
      active_prev[t] = 1'b1;
      force_commit[t] = 0;
    end
    rn1_valid = 1'b0;
    rn1_discard = 1'b0;
    walk_thread = -1;
    force_pick_tid = -1;
    force_restore_tid = -1;
    model[INT].reset();
    if (HAS_FP) model[FP].reset();
  endfunction

  function automatic bit thread_busy(int t);
    return walk_pending[t] || (walk_thread == t);
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks against the model
  // ---------------------------------------------------------------------------
  function automatic void check_outputs();
    bit act[NUM_THREADS];
    bit same_active = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      act[t] = active[t];
      if (act[t] != active_prev[t]) same_active = 1'b0;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int j = 0; j < RENAME_WIDTH && j < model[c].queue.size(); j++) begin
        if (dut_head(c, j) != model[c].queue[j]) begin
          fail($sformatf(
               "class %0d head %0d is p%0d, expected p%0d", c, j, dut_head(c, j), model[c].queue[j]
               ));
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        int exp_limit = same_active ? model[c].limit(t, act) : 0;
        int exp_unpromised = same_active ? model[c].limit_unpromised(t, act) : 0;
        int exp_occ = model[c].occ[t];
        int got_occ = (c == INT) ? int'(int_occ[t]) : int'(fp_occ[t]);
        if (dut_limit(c, t) != exp_limit) begin
          fail($sformatf(
               "class %0d thread %0d limit %0d, expected %0d", c, t, dut_limit(c, t), exp_limit));
        end
        if (dut_limit_unpromised(c, t) != exp_unpromised) begin
          fail($sformatf(
               "class %0d thread %0d limit without the promise %0d, expected %0d",
               c,
               t,
               dut_limit_unpromised(
                   c, t
               ),
               exp_unpromised
               ));
        end
        if (got_occ != exp_occ) begin
          fail($sformatf("class %0d thread %0d occupancy %0d, expected %0d", c, t, got_occ, exp_occ
               ));
        end
      end
      if (((c == INT) ? int'(int_free) : int'(fp_free)) != model[c].free_count()) begin
        fail($sformatf(
             "class %0d free count %0d, expected %0d",
             c,
             (c == INT) ? int'(int_free) : int'(fp_free),
             model[c].free_count()
             ));
      end
      // Reserve guarantee: the free registers cover every active thread's reserve
      if (model[c].free_count() < model[c].reserve_owed(act)) begin
        fail($sformatf(
             "class %0d free %0d below the owed reserve %0d",
             c,
             model[c].free_count(),
             model[c].reserve_owed(
                 act
             )
             ));
      end
    end
  endfunction

  // Every register is exactly one of free, committed or in flight
  function automatic void check_partition();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int owner[] = new[model[c].num_regs];
      foreach (owner[i]) owner[i] = model[c].is_free(i) ? 1 : 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int i = 0; i < 32; i++) begin
          int p = com_map[t][c][i];
          if (p < 0 || (c == INT && i > NUM_AREG_INT)) continue;
          owner[p]++;
        end
        foreach (inflight[t][j]) if (inflight[t][j].cls == c) owner[inflight[t][j].preg]++;
      end
      foreach (owner[i]) begin
        if (owner[i] != 1) fail($sformatf("class %0d p%0d held %0d times", c, i, owner[i]));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle of traffic
  // ---------------------------------------------------------------------------
  task automatic run_cycle();
    int squash_tid;
    int squash_kind;  // 0 restore, 1 walk, 2 trap
    int restore_keep;
    int pop[2];
    int alloc_tid[2][$];
    int alloc_preg[2][$];
    int free_tid[2][$];
    int free_preg[2][$];
    int restore_preg[2][$];
    int promise[2];
    int commit_slot;
    int pick_tid;
    bit unpromised_now;
    int pick_cls[$];
    int pick_areg[$];
    bit act[NUM_THREADS];
    bit did_pop_other;
    bit did_commit_other;

    @(negedge clk);
    cycle++;
    active = active_next;
    #1;
    for (int t = 0; t < NUM_THREADS; t++) act[t] = active[t];
    check_outputs();

    pick    = '0;
    int_pop = '0;
    fp_pop  = '0;
    alloc   = '0;
    commit  = '0;
    walk    = '0;
    restore = '0;
    squash  = '0;
    rn1_tid_port = tid_t'(rn1_valid ? rn1_tid : int'(cycle % NUM_THREADS));
    for (int c = 0; c < 2; c++) begin
      pop[c] = 0;
      promise[c] = 0;
    end
    did_pop_other = 1'b0;
    did_commit_other = 1'b0;

    // Choose at most one squash
    squash_tid = -1;
    squash_kind = 0;
    restore_keep = 0;
    if (force_restore_tid >= 0) begin
      squash_tid = force_restore_tid;
      restore_keep = force_restore_keep;
      force_restore_tid = -1;
    end else if (random_on) begin
      int t = rand_range(0, NUM_THREADS - 1);
      int roll = rand_range(0, 99);
      // Now and then restore an older checkpoint of the walking thread
      if (walk_thread >= 0 && !walk_is_trap[walk_thread] && rand_range(0, 99) < 10) begin
        t = walk_thread;
        roll = 0;
      end
      if (act[t] && !(walk_thread == t && walk_is_trap[t]) && !(walk_pending[t] && walk_is_trap[t])) begin
        int limit_point = inflight[t].size();
        if (thread_busy(t)) limit_point = walk_stop[t];
        if (roll < p_restore) begin
          squash_tid   = t;
          squash_kind  = 0;
          restore_keep = rand_range(0, limit_point);
        end else if (roll < p_restore + p_walk) begin
          squash_tid   = t;
          squash_kind  = 1;
          restore_keep = rand_range(0, limit_point);
        end else if (roll < p_restore + p_walk + p_trap) begin
          squash_tid  = t;
          squash_kind = 2;
        end
      end
    end

    // RN1: pop the heads promised to last cycle's pick. The group of a thread
    // squashed in this cycle still drives its pop, and the list ignores it.
    if (squash_tid >= 0) begin
      squash =
          squash_make(squash_kind_e'(squash_kind), tid_t'(squash_tid), squash_kind == 2, '0, '0);
    end
    if (rn1_valid && !rn1_discard && rn1_tid == squash_tid) begin
      int j[2] = '{0, 0};
      foreach (rn1_cls[k]) begin
        int c = rn1_cls[k];
        if (c < 0) continue;
        alloc[k].valid  = 1'b1;
        alloc[k].tid    = tid_t'(rn1_tid);
        alloc[k].rclass = (c == FP) ? RC_FP : RC_INT;
        alloc[k].preg   = preg_t'(model[c].queue[j[c]]);
        j[c]++;
      end
      int_pop = GRP_CNT_W'(j[INT]);
      fp_pop  = GRP_CNT_W'(j[FP]);
      if (j[INT] + j[FP] > 0) n_rn1_dropped++;
    end
    if (rn1_valid && !rn1_discard && rn1_tid != squash_tid) begin
      int j[2] = '{0, 0};
      foreach (rn1_cls[k]) begin
        int c = rn1_cls[k];
        if (c < 0) continue;
        alloc[k].valid  = 1'b1;
        alloc[k].tid    = tid_t'(rn1_tid);
        alloc[k].rclass = (c == FP) ? RC_FP : RC_INT;
        alloc[k].preg   = preg_t'(model[c].queue[j[c]]);
        alloc_tid[c].push_back(rn1_tid);
        alloc_preg[c].push_back(model[c].queue[j[c]]);
        j[c]++;
      end
      pop[INT] = j[INT];
      pop[FP]  = j[FP];
      int_pop  = GRP_CNT_W'(j[INT]);
      fp_pop   = GRP_CNT_W'(j[FP]);
      if (j[INT] + j[FP] > 0) begin
        did_pop_other = 1'b1;
        n_alloc += j[INT] + j[FP];
      end
    end

    // Commit the oldest destinations of threads that are not squashed or walking
    commit_slot = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int n = force_commit[t];
      force_commit[t] = 0;
      if (random_on && rand_range(0, 99) < p_commit) n = rand_range(1, COMMIT_WIDTH);
      if (t == squash_tid || thread_busy(t)) n = 0;
      while (n > 0 && commit_slot < COMMIT_WIDTH && inflight[t].size() > 0) begin
        dst_t d = inflight[t].pop_front();
        commit[commit_slot].valid     = 1'b1;
        commit[commit_slot].tid       = tid_t'(t);
        commit[commit_slot].dst_valid = 1'b1;
        commit[commit_slot].rclass    = (d.cls == FP) ? RC_FP : RC_INT;
        commit[commit_slot].areg      = areg_idx_t'(d.areg);
        commit[commit_slot].preg      = preg_t'(d.preg);
        commit[commit_slot].preg_old  = preg_t'(d.old);
        com_map[t][d.cls][d.areg]     = d.preg;
        free_tid[d.cls].push_back(t);
        free_preg[d.cls].push_back(d.old);
        n_commit_free++;
        did_commit_other = 1'b1;
        commit_slot++;
        n--;
        // Mix in a uop without a destination
        if (random_on && commit_slot < COMMIT_WIDTH && rand_range(0, 9) == 0) begin
          commit[commit_slot].valid    = 1'b1;
          commit[commit_slot].tid      = tid_t'(t);
          commit[commit_slot].preg_old = preg_t'(d.preg);
          commit_slot++;
        end
      end
    end

    // Walk: restore maps and free the youngest destinations, four a cycle.
    // A restore of the walking thread cancels the walk and this cycle's frees.
    if (walk_thread < 0) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (walk_pending[t] && walk_thread < 0) begin
          walk_thread = t;
          walk_pending[t] = 1'b0;
        end
      end
    end
    if (walk_thread >= 0 && !(walk_thread == squash_tid && squash_kind == 0)) begin
      int t = walk_thread;
      for (int w = 0; w < WALK_WIDTH && inflight[t].size() > walk_stop[t]; w++) begin
        dst_t d = inflight[t].pop_back();
        walk[w].valid     = 1'b1;
        walk[w].tid       = tid_t'(t);
        walk[w].map_write = !walk_is_trap[t];
        walk[w].rclass    = (d.cls == FP) ? RC_FP : RC_INT;
        walk[w].areg      = areg_idx_t'(d.areg);
        walk[w].preg      = preg_t'(d.preg);
        walk[w].preg_old  = preg_t'(d.old);
        if (!walk_is_trap[t]) spec_map[t][d.cls][d.areg] = d.old;
        free_tid[d.cls].push_back(t);
        free_preg[d.cls].push_back(d.preg);
        n_walk_free++;
      end
      if (inflight[t].size() <= walk_stop[t]) walk_thread = -1;
    end

    // Apply the squash
    if (squash_tid >= 0) begin
      int t = squash_tid;
      if (squash_kind == 0) begin
        if (thread_busy(t)) begin
          n_restore_walk_cancel++;
          walk_pending[t] = 1'b0;
          if (walk_thread == t) walk_thread = -1;
        end
        if (restore_keep > inflight[t].size()) restore_keep = inflight[t].size();
        restore.valid = 1'b1;
        restore.tid   = tid_t'(t);
        while (inflight[t].size() > restore_keep) begin
          dst_t d = inflight[t].pop_back();
          spec_map[t][d.cls][d.areg] = d.old;
          restore_preg[d.cls].push_back(d.preg);
          if (d.cls == FP) restore.fp_free[d.preg] = 1'b1;
          else restore.int_free[d.preg] = 1'b1;
        end
        restore.int_count = PREG_CNT_W'(restore_preg[INT].size());
        restore.fp_count  = PREG_CNT_W'(restore_preg[FP].size());
        n_restore++;
        if (did_pop_other && did_commit_other) n_restore_with_pop_and_commit++;
      end else if (squash_kind == 1) begin
        if (restore_keep < inflight[t].size()) begin
          if (!thread_busy(t)) walk_pending[t] = 1'b1;
          walk_stop[t] = restore_keep;
          walk_is_trap[t] = 1'b0;
          n_walk_start++;
        end
      end else begin
        // Trap: the commit slot reports it and frees nothing
        if (commit_slot < COMMIT_WIDTH && inflight[t].size() > 0) begin
          commit[commit_slot].valid     = 1'b1;
          commit[commit_slot].tid       = tid_t'(t);
          commit[commit_slot].dst_valid = 1'b1;
          commit[commit_slot].trap      = 1'b1;
          commit[commit_slot].rclass    = (inflight[t][0].cls == FP) ? RC_FP : RC_INT;
          commit[commit_slot].preg_old  = preg_t'(inflight[t][0].old);
          commit_slot++;
        end
        for (int c = 0; c < 2; c++) begin
          for (int i = 0; i < 32; i++) spec_map[t][c][i] = com_map[t][c][i];
        end
        if (inflight[t].size() > 0) begin
          if (walk_thread != t) walk_pending[t] = 1'b1;
          walk_stop[t] = 0;
          walk_is_trap[t] = 1'b1;
        end
        n_trap++;
      end
    end

    // Record RN1 allocations in the thread's state
    if (alloc_tid[INT].size() + alloc_tid[FP].size() > 0) begin
      int j[2] = '{0, 0};
      foreach (rn1_cls[k]) begin
        int   c = rn1_cls[k];
        dst_t d;
        if (c < 0) continue;
        d.cls = c;
        d.areg = rn1_areg[k];
        d.preg = alloc_preg[c][j[c]];
        d.old = spec_map[rn1_tid][c][d.areg];
        spec_map[rn1_tid][c][d.areg] = d.preg;
        inflight[rn1_tid].push_back(d);
        j[c]++;
      end
    end

    // RN0: pick a thread and admit the longest prefix that fits its limits
    pick_tid = -1;
    if (force_pick_tid >= 0) begin
      pick_tid = force_pick_tid;
      pick_cls = force_pick_cls;
      pick_areg = force_pick_areg;
      force_pick_tid = -1;
    end else if (random_on && rand_range(0, 99) < p_pick) begin
      int t = rand_range(0, NUM_THREADS - 1);
      int n = rand_range(1, RENAME_WIDTH);
      if (act[t] && !thread_busy(t) && inflight[t].size() < MAX_INFLIGHT) begin
        pick_tid = t;
        for (int k = 0; k < n; k++) begin
          int roll = rand_range(0, 99);
          if (HAS_FP && roll < p_fp) begin
            pick_cls.push_back(FP);
            pick_areg.push_back(rand_range(0, 31));
          end else if (roll < 85) begin
            pick_cls.push_back(INT);
            pick_areg.push_back(rand_range(1, NUM_AREG_INT));
          end else begin
            pick_cls.push_back(-1);
            pick_areg.push_back(0);
          end
        end
      end
    end
    // While the RN1 group is squashed, a pick of another thread may take the
    // limits formed without that group's promise, as rks_disp does
    unpromised_now = rn1_valid && !rn1_discard && (rn1_tid == squash_tid) &&
                     (pick_tid != squash_tid);
    rn1_valid = 1'b0;
    rn1_cls.delete();
    rn1_areg.delete();
    if (pick_tid >= 0) begin
      int need[2] = '{0, 0};
      bit beyond = 1'b0;
      foreach (pick_cls[k]) begin
        int c = pick_cls[k];
        if (c >= 0) begin
          int lim = unpromised_now ? dut_limit_unpromised(c, pick_tid) : dut_limit(c, pick_tid);
          if (need[c] + 1 > lim) break;
          need[c]++;
          beyond = beyond || (need[c] > dut_limit(c, pick_tid));
        end
        rn1_cls.push_back(c);
        rn1_areg.push_back(pick_areg[k]);
      end
      if (rn1_cls.size() < pick_cls.size()) n_limit_short++;
      if (rn1_cls.size() > 0) begin
        pick.valid    = 1'b1;
        pick.tid      = tid_t'(pick_tid);
        pick.count    = GRP_CNT_W'(rn1_cls.size());
        pick.int_regs = GRP_CNT_W'(need[INT]);
        pick.fp_regs  = GRP_CNT_W'(need[FP]);
        promise[INT]  = need[INT];
        promise[FP]   = need[FP];
        rn1_valid     = 1'b1;
        rn1_tid       = pick_tid;
        rn1_discard   = (pick_tid == squash_tid);
        if (rn1_discard) n_discard++;
        if (beyond) n_unpromised++;
        n_pick++;
      end
    end

    // Advance the model
    for (int c = 0; c < NUM_CLASSES; c++) begin
      model[c].step(pop[c], alloc_tid[c], alloc_preg[c], free_tid[c], free_preg[c], restore.valid,
                    int'(restore.tid), restore_preg[c], promise[c]);
    end
    for (int t = 0; t < NUM_THREADS; t++) active_prev[t] = act[t];
  endtask

  // After the edge, check the partition of every register
  task automatic settle();
    @(posedge clk);
    #1;
    if (rst_n) check_partition();
  endtask

  task automatic run(int cycles);
    repeat (cycles) begin
      run_cycle();
      settle();
    end
  endtask

  // Commit every in-flight destination with no new renames
  task automatic drain();
    bit saved = random_on;
    random_on = 1'b0;
    for (int guard = 0; guard < 400; guard++) begin
      bit empty = 1'b1;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (inflight[t].size() > 0 || thread_busy(t)) empty = 1'b0;
        force_commit[t] = COMMIT_WIDTH;
      end
      if (empty && !rn1_valid) break;
      run(1);
    end
    for (int t = 0; t < NUM_THREADS; t++) force_commit[t] = 0;
    random_on = saved;
  endtask

  task automatic set_active(tmask_t mask);
    drain();
    active_next = mask;
    run(2);
  endtask

  // Pick a group of integer destinations for thread t
  task automatic pick_int(int t, int aregs[$]);
    force_pick_tid = t;
    force_pick_cls.delete();
    force_pick_areg.delete();
    foreach (aregs[k]) begin
      force_pick_cls.push_back(INT);
      force_pick_areg.push_back(aregs[k]);
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n   = 1'b0;
    pick    = '0;
    int_pop = '0;
    fp_pop  = '0;
    alloc   = '0;
    commit  = '0;
    walk    = '0;
    restore = '0;
    squash  = '0;
    rn1_tid_port = '0;
    active  = '1;
    active_next = '1;
    reset_system();
    repeat (3) @(negedge clk);
    @(posedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_random(string name, int seed, int cycles, int fp_pct, int commit_pct);
    int short_before = n_limit_short;
    void'($urandom(seed));
    random_on = 1'b1;
    p_pick    = 80;
    p_commit  = commit_pct;
    p_restore = 2;
    p_walk    = 2;
    p_trap    = 1;
    p_fp      = fp_pct;
    $display("INFO %s: seed %0d, %0d cycles", name, seed, cycles);
    run(cycles);
    random_on = 1'b0;
    drain();
    $display(
        "INFO totals after %s: picks %0d allocs %0d commit frees %0d walk frees %0d restores %0d",
        name, n_pick, n_alloc, n_commit_free, n_walk_free, n_restore);
    $display(
        "INFO %s: traps %0d walks %0d walks cancelled by a restore %0d discarded picks %0d groups cut by a limit %0d",
        name, n_trap, n_walk_start, n_restore_walk_cancel, n_discard, n_limit_short - short_before);
    $display("INFO %s: squashed RN1 groups ignored %0d, picks beyond the limit they lowered %0d",
             name, n_rn1_dropped, n_unpromised);
    if (n_restore == 0 || n_walk_start == 0 || n_trap == 0 || n_limit_short == short_before ||
        n_discard == 0 || n_restore_walk_cancel == 0 || n_rn1_dropped == 0) begin
      fail($sformatf("%s: an event class was never exercised", name));
    end
  endtask

  // Frees that all fall in one bank at exhaustion, then a four-destination group
  task automatic test_bank_exhaustion();
    int aregs[$];
    int filler = 2;
    int cycles_to_four;
    int seen_short;
    $display("INFO bank exhaustion: one thread active, pool emptied");
    // Start from the reset maps, so that the first group's old registers are known
    do_reset();
    set_active(tmask_t'(1));
    pick_int(0, '{1, 5, 9, 13});
    run(1);
    for (int guard = 0; guard < 200 && int'(int_free) > 0; guard++) begin
      int n = dut_limit(INT, 0);
      aregs.delete();
      for (int k = 0; k < n; k++) begin
        aregs.push_back(filler);
        filler = (filler % NUM_AREG_INT) + 1;
        while (filler == 1 || filler == 5 || filler == 9 || filler == 13) begin
          filler = (filler % NUM_AREG_INT) + 1;
        end
      end
      if (n > 0) pick_int(0, aregs);
      run(1);
    end
    run(2);
    if (int'(int_free) != 0) fail("integer pool not exhausted");
    // The first group's old registers t*31+i-1 for x1, x5, x9, x13 are all in bank 0
    force_commit[0] = 4;
    run(1);
    cycles_to_four = -1;
    seen_short = 0;
    for (int k = 0; k < 8; k++) begin
      if (dut_limit(INT, 0) == RENAME_WIDTH) begin
        cycles_to_four = k;
        break;
      end
      if (dut_limit(INT, 0) > 0) seen_short++;
      run(1);
    end
    $display("INFO bank exhaustion: limit reached four after %0d cycles, %0d partial cycles",
             cycles_to_four, seen_short);
    if (cycles_to_four < 0) fail("four-destination group never admitted after bank-only frees");
    if (seen_short == 0) fail("refill from one bank was not seen");
    pick_int(0, '{2, 3, 4, 6});
    run(3);
    if (int'(int_free) != 0) fail("four-destination group did not take the freed registers");
    drain();
    set_active('1);
  endtask

  // Let thread 0 take integer registers until its limit stays at zero
  task automatic fill_thread0();
    for (int guard = 0; guard < 200; guard++) begin
      int n = dut_limit(INT, 0);
      if (n == 0 && guard > 4) break;
      if (n > 0) begin
        int aregs[$];
        for (int k = 0; k < n; k++) aregs.push_back(k + 1);
        pick_int(0, aregs);
      end
      run(1);
    end
    run(2);
  endtask

  // Every thread at its reserve while groups write four destinations
  task automatic test_reserve();
    int other;
    $display("INFO reserve: all threads active, thread 0 takes the shared pool");

    set_active('1);
    fill_thread0();
    if (dut_limit(INT, 0) != 0) fail("thread 0 still admitted past the others' reserve");
    for (int t = 1; t < NUM_THREADS; t++) begin
      // The last free registers can sit in one bank, so the queue may need a
      // few cycles to hold four
      for (int k = 0; k < 8 && dut_limit(INT, t) != RENAME_WIDTH; k++) run(1);
      if (dut_limit(INT, t) != RENAME_WIDTH) fail($sformatf("thread %0d limit below four", t));
      pick_int(t, '{1, 2, 3, 4});
      run(1);
      if (int'(int_occ[t]) != 0) fail("occupancy rose before RN1");
      run(1);
      if (int'(int_occ[t]) != RENAME_WIDTH) fail($sformatf("thread %0d did not get four", t));
    end
    run(2);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (dut_limit(INT, t) != 0) fail($sformatf("thread %0d limit not zero at exhaustion", t));
    end
    other = int'(int_free);
    $display("INFO reserve: every thread at its reserve, %0d integer registers free", other);

    drain();
  endtask

  // A squash of the RN1 group's thread with the pool at the reserves: another
  // thread then takes the registers that the dropped group was promised
  task automatic test_squash_unpromised();
    int picks_before;
    $display("INFO squashed RN1 group with the pool at the reserves");
    set_active('1);
    fill_thread0();
    for (int k = 0; k < 8 && dut_limit(INT, 1) != RENAME_WIDTH; k++) run(1);
    picks_before = n_unpromised;
    pick_int(2, '{1, 2});
    run(1);
    force_restore_tid  = 2;
    force_restore_keep = 0;
    pick_int(1, '{1, 2, 3, 4});
    run(1);
    run(1);
    if (n_unpromised == picks_before)
      fail("thread 1 did not pick beyond the limit the squash lowered");
    if (int'(int_occ[1]) != RENAME_WIDTH) fail("thread 1 did not get four after the squash");
    $display("INFO squashed RN1 group: thread 1 holds %0d registers", int'(int_occ[1]));
    drain();
  endtask

  // Restore of one thread in the cycle of another thread's pop and a commit free
  task automatic test_restore_meets_pop();
    $display("INFO restore with pop and commit free in one cycle");
    set_active('1);
    pick_int(1, '{1, 2, 3, 4});
    run(1);
    run(1);
    pick_int(2, '{5, 6});
    run(1);
    run(1);
    pick_int(0, '{7, 8, 9});
    run(1);
    force_restore_tid = 1;
    force_restore_keep = 1;
    force_commit[2] = 1;
    begin
      int count_before = n_restore_with_pop_and_commit;
      run(1);
      if (n_restore_with_pop_and_commit != count_before + 1)
        fail("restore, pop and commit not in one cycle");
    end
    run(2);
    drain();
  endtask

  // Reset in mid-traffic, then a pick in the first cycle after reset
  task automatic test_reset();
    $display("INFO reset in mid-traffic");
    void'($urandom(77));
    random_on = 1'b1;
    run(150);
    random_on = 1'b0;
    do_reset();
    pick_int(NUM_THREADS - 1, '{1, 2, 3, 4});
    run(1);
    if (int'(int_occ[NUM_THREADS-1]) != 0) fail("occupancy before the first pop");
    run(1);
    if (int'(int_occ[NUM_THREADS-1]) != RENAME_WIDTH) fail("first group after reset not allocated");
    drain();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    model[INT] = new("int", NUM_PREG_INT, NUM_THREADS * NUM_AREG_INT);
    if (HAS_FP) model[FP] = new("fp", NUM_PREG_FP, NUM_THREADS * NUM_AREG_FP);
    random_on = 1'b0;
    rst_n = 1'b0;
    active = '1;
    active_next = '1;
    do_reset();

    test_random("random mixed", 1, 6000, 20, 35);
    test_random("random pool pressure", 3, 4000, 20, 12);
    test_bank_exhaustion();
    test_reserve();
    test_squash_unpromised();
    test_restore_meets_pop();
    test_reset();
    test_random("random FP heavy", 2, 4000, 50, 30);

    if (n_unpromised == 0) fail("no pick took a limit lowered by a squashed RN1 group");
    for (int c = 0; c < NUM_CLASSES; c++) errors += model[c].errors;
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog: %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
