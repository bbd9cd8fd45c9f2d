// Checkpoint testbench

`include "rks_defines.svh"

module tb_rks_ckpt;
  import rks_pkg::*;
  import tb_rks_ckpt_model::*;

  localparam int INT = 0;
  localparam int FP = 1;
  localparam int PART_SIZE = ROB_SIZE / NUM_THREADS;
  localparam int PART_MASK = PART_SIZE - 1;
  localparam longint WATCHDOG_CYCLES = 60000;

  // Uop of a thread in program order, as far as checkpoints care
  typedef struct {
    int robid;
    bit dst;
    int cls;
    int preg;
    bit branch;
    int ckpt;
    bit resolved;
    longint renamed;
  } uop_t;

  logic                           clk;
  logic                           rst_n;
  tmask_t                         avail;
  ckpt_id_t                       next_id;
  ckpt_take_t                     take;
  preg_alloc_t [RENAME_WIDTH-1:0] alloc;
  br_res_t                        br_ex;
  br_res_t                        br_res;
  squash_t                        squash;
  walk_t       [  WALK_WIDTH-1:0] walk;
  restore_t                       restore;
  tmask_t                         restore_mask;

  rks_ckpt dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .avail_o       (avail),
      .next_id_o     (next_id),
      .take_i        (take),
      .alloc_i       (alloc),
      .br_ex_i       (br_ex),
      .br_res_i      (br_res),
      .squash_i      (squash),
      .walk_i        (walk),
      .restore_o     (restore),
      .restore_mask_o(restore_mask)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Model and thread state
  // ---------------------------------------------------------------------------
  ckpt_model model;
  int        errors;
  longint    cycle;

  uop_t      uops                [NUM_THREADS] [$];
  int        tail_seq            [NUM_THREADS];
  int        pool                [          2] [$];

  bit        walk_pending        [NUM_THREADS];
  bit        walk_is_trap        [NUM_THREADS];
  int        walk_stop           [NUM_THREADS];
  int        walk_thread;

  bit        random_on;
  bit        draining;
  int        p_group;
  int        p_branch;
  int        p_resolve;
  int        p_mispredict;
  int        p_trap;
  int        p_commit;
  int        p_ghost;

  // Directed requests for the next cycle
  int        force_grp_tid;
  int        force_grp_dst       [          $];
  bit        force_grp_branch    [          $];
  int        force_res_tid;
  int        force_res_index;
  bit        force_res_misp;
  int        force_trap_tid;
  int        next_res_tid;
  int        next_res_index;
  bit        next_res_misp;

  int        n_take;
  int        n_restore;
  int        n_release_correct;
  int        n_walk_squash;
  int        n_walk_free;
  int        n_trap;
  int        n_cancel;
  int        n_restore_with_take;
  int        n_no_ckpt;
  int        n_full;
  int        n_six;
  int        n_ghost;
  int        n_ghost_take;
  int        n_killed_ex;

  function automatic void fail(string msg);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic int robid_of(int t, int seq);
    return t * PART_SIZE + (seq & PART_MASK);
  endfunction

  function automatic int head_robid(int t);
    if (uops[t].size() > 0) return uops[t][0].robid;
    return robid_of(t, tail_seq[t]);
  endfunction

  function automatic bit thread_busy(int t);
    return walk_pending[t] || (walk_thread == t);
  endfunction

  function automatic void reset_system();
    for (int c = 0; c < 2; c++) begin
      int n = (c == INT) ? NUM_PREG_INT : NUM_PREG_FP;
      pool[c].delete();
      for (int p = 0; p < n; p++) pool[c].push_back(p);
      pool[c].shuffle();
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      uops[t].delete();
      tail_seq[t] = 0;
      walk_pending[t] = 1'b0;
      walk_is_trap[t] = 1'b0;
      walk_stop[t] = 0;
    end
    walk_thread = -1;
    force_grp_tid = -1;
    force_res_tid = -1;
    force_trap_tid = -1;
    next_res_tid = -1;
    model.reset();
  endfunction

  // Give a squashed uop's register back to the testbench's pool
  function automatic void recycle(uop_t u);
    if (u.dst) pool[u.cls].push_back(u.preg);
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic void check_state();
    int live = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (avail[t] != model.avail(t)) begin
        fail($sformatf("thread %0d avail %0b, expected %0b", t, avail[t], model.avail(t)));
      end
      if (model.held_by(t) == int'(CKPT_PER_THREAD)) n_six++;
    end
    if (model.any_free() && int'(next_id) != model.next_id()) begin
      fail($sformatf("next id %0d, expected %0d", next_id, model.next_id()));
    end
    if (!model.any_free()) n_full++;
  endfunction

  function automatic void check_restore(int id, int t, int branch_index);
    logic [NUM_PREG_INT-1:0] int_vec = '0;
    logic [(HAS_FP ? NUM_PREG_FP : 1)-1:0] fp_vec = '0;
    logic [NUM_PREG_INT-1:0] young_int = '0;
    logic [(HAS_FP ? NUM_PREG_FP : 1)-1:0] young_fp = '0;
    ckpt_entry e = model.entry[id];
    foreach (e.held[INT][p]) int_vec[p] = 1'b1;
    foreach (e.held[FP][p]) fp_vec[p] = 1'b1;
    // Independent view: destinations still in flight after the branch
    for (int j = branch_index + 1; j < uops[t].size(); j++) begin
      if (uops[t][j].dst && uops[t][j].cls == INT) young_int[uops[t][j].preg] = 1'b1;
      if (uops[t][j].dst && uops[t][j].cls == FP) young_fp[uops[t][j].preg] = 1'b1;
    end
    if (int_vec != young_int || fp_vec != young_fp)
      fail("model vector differs from the in-flight destinations");
    if (!restore.valid) fail("restore not driven");
    if (int'(restore.tid) != t || int'(restore.id) != id) fail("restore thread or id wrong");
    if (restore.int_map != e.int_map) fail("restored integer map wrong");
    if (HAS_FP && restore.fp_map != e.fp_map) fail("restored FP map wrong");
    if (restore.int_free != int_vec) fail("restored integer vector wrong");
    if (restore.fp_free != fp_vec) fail("restored FP vector wrong");
    if (int'(restore.int_count) != e.held[INT].num()) begin
      fail($sformatf("integer count %0d, expected %0d", restore.int_count, e.held[INT].num()));
    end
    if (int'(restore.fp_count) != e.held[FP].num()) begin
      fail($sformatf("FP count %0d, expected %0d", restore.fp_count, e.held[FP].num()));
    end
    if (int'(restore.rob_tail) != e.rob_tail || int'(restore.lq_tail) != e.lq_tail ||
        int'(restore.sq_tail) != e.sq_tail) begin
      fail("restored tails wrong");
    end
  endfunction

  // Drive an RN1 group of a thread squashed in this cycle. Its take and
  // allocations reach the ports but change nothing, so the model and the
  // testbench's pool are left alone.
  function automatic void drive_ghost(int t, int dst[$], bit br[$]);
    bit taken = 1'b0;
    int used[2] = '{0, 0};
    foreach (dst[k]) begin
      if (br[k] && !taken && avail[t]) begin
        taken         = 1'b1;
        take.valid    = 1'b1;
        take.tid      = tid_t'(t);
        take.robid    = robid_t'(robid_of(t, tail_seq[t] + k));
        take.rob_tail = robid_t'(robid_of(t, tail_seq[t] + k + 1));
        take.slot     = 2'(k);
        n_ghost_take++;
      end
      if (dst[k] >= 0 && used[dst[k]] < pool[dst[k]].size()) begin
        alloc[k].valid  = 1'b1;
        alloc[k].tid    = tid_t'(t);
        alloc[k].rclass = (dst[k] == FP) ? RC_FP : RC_INT;
        alloc[k].preg   = preg_t'(pool[dst[k]][used[dst[k]]]);
        used[dst[k]]++;
      end
    end
    n_ghost++;
  endfunction

  // Choose the branch in EX, which resolves in the next cycle, and drive its
  // resolution on br_ex. Without one, a wrong-path branch may be shown. A
  // branch renamed in this cycle cannot be in EX yet.
  function automatic void choose_resolution();
    next_res_tid = -1;
    if (force_res_tid >= 0) begin
      next_res_tid   = force_res_tid;
      next_res_index = force_res_index;
      next_res_misp  = force_res_misp;
      force_res_tid  = -1;
    end else if (draining) begin
      for (int t = 0; t < NUM_THREADS && next_res_tid < 0; t++) begin
        foreach (uops[t][j]) begin
          if (uops[t][j].branch && !uops[t][j].resolved && !thread_busy(
                  t
              ) && uops[t][j].renamed != cycle) begin
            next_res_tid   = t;
            next_res_index = j;
            next_res_misp  = 1'b0;
            break;
          end
        end
      end
    end else if (random_on) begin
      int t = -1;
      int limit;
      int cand[$];
      // Often resolve an older branch of a walking thread
      for (int w = 0; w < NUM_THREADS; w++) begin
        if (thread_busy(w) && !walk_is_trap[w] && rand_range(0, 99) < 60) t = w;
      end
      if (t < 0 && rand_range(0, 99) < p_resolve) t = rand_range(0, NUM_THREADS - 1);
      limit = (t < 0) ? 0 : (thread_busy(t) ? walk_stop[t] : uops[t].size());
      // A walk-pending thread's trap walk kills every branch
      if (t >= 0 && !(thread_busy(t) && walk_is_trap[t])) begin
        for (int j = 0; j < limit; j++) begin
          if (uops[t][j].branch && !uops[t][j].resolved && uops[t][j].renamed != cycle) begin
            cand.push_back(j);
          end
        end
      end
      if (cand.size() > 0) begin
        next_res_tid   = t;
        next_res_index = cand[rand_range(0, cand.size()-1)];
        next_res_misp  = rand_range(0, 99) < p_mispredict;
        // Favour cancelling a running walk with an older restore
        if (thread_busy(t)) next_res_misp = 1'b1;
      end
    end

    br_ex = '0;
    if (next_res_tid >= 0) begin
      uop_t b = uops[next_res_tid][next_res_index];
      br_ex.valid      = 1'b1;
      br_ex.tid        = tid_t'(next_res_tid);
      br_ex.robid      = robid_t'(b.robid);
      br_ex.mispredict = next_res_misp;
      br_ex.ckpt_valid = (b.ckpt >= 0);
      br_ex.ckpt_id    = ckpt_id_t'((b.ckpt >= 0) ? b.ckpt : 0);
    end else if (random_on && squash.valid && rand_range(0, 99) < 60) begin
      // A wrong-path branch that this cycle's squash kills, so that it never resolves
      br_ex.valid      = 1'b1;
      br_ex.tid        = squash.tid;
      br_ex.robid      = squash.first;
      br_ex.mispredict = 1'b1;
      br_ex.ckpt_valid = 1'b1;
      br_ex.ckpt_id    = ckpt_id_t'(rand_range(0, NUM_CKPT - 1));
      if (!squash_hit(squash, br_ex.tid, br_ex.robid)) br_ex = '0;
      else n_killed_ex++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle of traffic
  // ---------------------------------------------------------------------------
  task automatic run_cycle();
    int res_tid;
    int res_index;
    bit res_misp;
    int trap_tid;
    int squash_tid;
    int restore_id;
    int restore_index;
    int grp_tid;
    int grp_dst[$];
    bit grp_branch[$];
    bit took;
    int new_id;
    bit busy_at_start[NUM_THREADS];
    bit ghost;

    @(negedge clk);
    cycle++;
    check_state();
    // A walking thread stays out of rename up to and including the cycle of
    // its last walk step
    for (int t = 0; t < NUM_THREADS; t++) busy_at_start[t] = thread_busy(t);

    take    = '0;
    alloc   = '0;
    br_res  = '0;
    squash  = '0;
    walk    = '0;
    squash_tid = -1;
    restore_id = -1;
    restore_index = -1;
    ghost = 1'b0;

    // Resolve the branch that was in EX in the previous cycle
    res_tid   = next_res_tid;
    res_index = next_res_index;
    res_misp  = next_res_misp;
    next_res_tid = -1;

    if (res_tid >= 0) begin
      uop_t b = uops[res_tid][res_index];
      br_res.valid                      = 1'b1;
      br_res.tid                        = tid_t'(res_tid);
      br_res.robid                      = robid_t'(b.robid);
      br_res.mispredict                 = res_misp;
      br_res.target                     = xlen_t'($urandom);
      br_res.ckpt_valid                 = (b.ckpt >= 0);
      br_res.ckpt_id                    = ckpt_id_t'((b.ckpt >= 0) ? b.ckpt : 0);
      uops[res_tid][res_index].resolved = 1'b1;
      if (res_misp) begin
        squash_tid = res_tid;
        squash = squash_make(
            (b.ckpt >= 0) ? SQ_RESTORE : SQ_WALK,
            tid_t'(res_tid),
            1'b0,
            robid_t'(robid_of(
                res_tid, b.robid + 1
            )),
            robid_t'(head_robid(
                res_tid))
        );
        if (b.ckpt >= 0) begin
          restore_id = b.ckpt;
          restore_index = res_index;
        end
      end else if (b.ckpt >= 0) begin
        model.release_id(b.ckpt);
        n_release_correct++;
      end
    end

    // Trap of another thread when no mispredict is broadcast
    trap_tid = -1;
    if (force_trap_tid >= 0) begin
      trap_tid = force_trap_tid;
      force_trap_tid = -1;
    end else if (random_on && squash_tid < 0 && rand_range(0, 99) < p_trap) begin
      trap_tid = rand_range(0, NUM_THREADS - 1);
      if (trap_tid == res_tid) trap_tid = -1;
    end
    if (trap_tid >= 0 && squash_tid < 0) begin
      squash_tid = trap_tid;
      squash = squash_make(SQ_TRAP, tid_t'(trap_tid), 1'b1, '0, robid_t'(head_robid(trap_tid)));
    end

    // Walk four uops a cycle from the tail; a restore of the thread cancels it
    if (walk_thread < 0) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (walk_pending[t] && walk_thread < 0) begin
          walk_thread = t;
          walk_pending[t] = 1'b0;
        end
      end
    end
    if (walk_thread >= 0 && restore_id >= 0 && res_tid == walk_thread) begin
      walk_thread = -1;
      n_cancel++;
    end
    if (walk_thread >= 0) begin
      int t = walk_thread;
      for (int w = 0; w < WALK_WIDTH && uops[t].size() > walk_stop[t]; w++) begin
        uop_t u = uops[t].pop_back();
        tail_seq[t]--;
        if (u.dst) begin
          walk[w].valid     = 1'b1;
          walk[w].tid       = tid_t'(t);
          walk[w].map_write = !walk_is_trap[t];
          walk[w].rclass    = (u.cls == FP) ? RC_FP : RC_INT;
          walk[w].preg      = preg_t'(u.preg);
          model.walk_free(t, u.cls, u.preg);
          n_walk_free++;
        end
        recycle(u);
      end
      if (uops[t].size() <= walk_stop[t]) walk_thread = -1;
    end

    // Apply the squash to the model and the thread
    if (restore_id >= 0) begin
      if (walk_pending[res_tid]) begin
        walk_pending[res_tid] = 1'b0;
        n_cancel++;
      end
    end else if (squash.valid && squash.kind == SQ_WALK) begin
      int t = res_tid;
      model.squash(t, 1'b0, int'(squash.first), int'(squash.stop), PART_MASK);
      if (!thread_busy(t)) walk_pending[t] = 1'b1;
      walk_stop[t] = res_index + 1;
      walk_is_trap[t] = 1'b0;
      n_walk_squash++;
    end else if (squash.valid && squash.kind == SQ_TRAP) begin
      int t = trap_tid;
      model.squash(t, 1'b1, 0, 0, PART_MASK);
      if (uops[t].size() > 0 && walk_thread != t) walk_pending[t] = 1'b1;
      walk_stop[t] = 0;
      walk_is_trap[t] = 1'b1;
      n_trap++;
    end

    // RN1 group of a thread that is neither squashed nor walking
    grp_tid = -1;
    if (force_grp_tid >= 0) begin
      grp_tid = force_grp_tid;
      grp_dst = force_grp_dst;
      grp_branch = force_grp_branch;
      force_grp_tid = -1;
    end else if (random_on && !draining && rand_range(0, 99) < p_group) begin
      int t = rand_range(0, NUM_THREADS - 1);
      int n = rand_range(1, RENAME_WIDTH);
      bit has_branch = 1'b0;
      // A group of the thread squashed in this cycle is driven as well, and
      // the checkpoints must ignore it
      if (t == squash_tid && !busy_at_start[t] && rand_range(0, 99) < p_ghost) begin
        grp_tid = t;
        ghost   = 1'b1;
      end
      // Keep one partition entry empty: in a full partition the entry after
      // the youngest branch is the head, and the squash would kill the thread
      if (t != squash_tid && !busy_at_start[t] && !thread_busy(
              t
          ) && uops[t].size() + RENAME_WIDTH < PART_SIZE) begin
        grp_tid = t;
      end
      if (grp_tid >= 0) begin
        for (int k = 0; k < n; k++) begin
          int roll = rand_range(0, 99);
          bit br = !has_branch && rand_range(0, 99) < p_branch;
          has_branch |= br;
          grp_branch.push_back(br);
          if (br && roll >= 30) grp_dst.push_back(-1);
          else if (roll < 75) grp_dst.push_back((HAS_FP && rand_range(0, 2) == 0) ? FP : INT);
          else grp_dst.push_back(-1);
        end
      end
    end
    took   = 1'b0;
    new_id = -1;
    if (ghost) begin
      drive_ghost(grp_tid, grp_dst, grp_branch);
      grp_tid = -1;
    end
    if (grp_tid >= 0) begin
      int t = grp_tid;
      int slot = -1;
      foreach (grp_branch[k]) if (grp_branch[k] && slot < 0) slot = k;
      if (slot >= 0 && avail[t]) begin
        took   = 1'b1;
        new_id = int'(next_id);
      end else if (slot >= 0) begin
        n_no_ckpt++;
      end
      foreach (grp_dst[k]) begin
        uop_t u;
        u.robid    = robid_of(t, tail_seq[t]);
        u.dst      = (grp_dst[k] >= 0) && (pool[(grp_dst[k]<0)?0 : grp_dst[k]].size() > 0);
        u.cls      = (grp_dst[k] < 0) ? INT : grp_dst[k];
        u.preg     = u.dst ? pool[u.cls].pop_front() : 0;
        u.branch   = grp_branch[k];
        u.ckpt     = (took && k == slot) ? new_id : -1;
        u.resolved = 1'b0;
        u.renamed  = cycle;
        tail_seq[t]++;
        if (took && k == slot) begin
          take.valid = 1'b1;
          take.tid   = tid_t'(t);
          for (int i = 0; i < NUM_AREG_INT; i++) take.int_map[i] = preg_t'($urandom);
          for (int i = 0; i < NUM_AREG_FP; i++) take.fp_map[i] = preg_t'($urandom);
          take.robid    = robid_t'(u.robid);
          take.rob_tail = robid_t'(robid_of(t, tail_seq[t]));
          take.lq_tail  = lq_idx_t'($urandom);
          take.sq_tail  = sq_idx_t'($urandom);
          take.slot     = 2'(k);
          model.take(new_id, t, u.robid, take.int_map, take.fp_map, int'(take.rob_tail),
                     int'(take.lq_tail), int'(take.sq_tail));
          n_take++;
        end
        if (u.dst) begin
          alloc[k].valid  = 1'b1;
          alloc[k].tid    = tid_t'(t);
          alloc[k].rclass = (u.cls == FP) ? RC_FP : RC_INT;
          alloc[k].preg   = preg_t'(u.preg);
          model.alloc(t, u.cls, u.preg, new_id);
          if (took && k > slot) model.add_to(new_id, u.cls, u.preg);
        end
        uops[t].push_back(u);
      end
      if (took && restore_id >= 0) n_restore_with_take++;
    end

    // Commit the oldest uops up to the first unresolved branch
    for (int t = 0; t < NUM_THREADS; t++) begin
      int n = 0;
      if (draining) n = RENAME_WIDTH;
      else if (random_on && rand_range(0, 99) < p_commit) n = rand_range(1, 2);
      if (t == squash_tid || thread_busy(t) || t == grp_tid) n = 0;
      while (n > 0 && uops[t].size() > 0 && !(uops[t][0].branch && !uops[t][0].resolved)) begin
        recycle(uops[t].pop_front());
        n--;
      end
    end

    // Check the restore mask, then the restore against the model, and apply it
    #1;
    if (restore_mask != ((restore_id >= 0) ? (tmask_t'(1) << res_tid) : tmask_t'(0))) begin
      fail($sformatf(
           "restore mask %b, restoring thread %0d", restore_mask, (restore_id >= 0) ? res_tid : -1
           ));
    end
    if (restore_id >= 0) begin
      check_restore(restore_id, res_tid, restore_index);
      model.restore(restore_id, int'(squash.stop), PART_MASK);
      while (uops[res_tid].size() > restore_index + 1) begin
        recycle(uops[res_tid].pop_back());
        tail_seq[res_tid]--;
      end
      n_restore++;
    end else if (restore.valid) begin
      fail("restore driven without a mispredict");
    end
    choose_resolution();
    @(posedge clk);
    #1;
  endtask

  task automatic run(int cycles);
    repeat (cycles) run_cycle();
  endtask

  // Resolve every branch correctly and commit everything
  task automatic drain();
    draining = 1'b1;
    for (int guard = 0; guard < 2000; guard++) begin
      bit empty = 1'b1;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (uops[t].size() > 0 || thread_busy(t)) empty = 1'b0;
      end
      if (empty) break;
      run(1);
    end
    draining = 1'b0;
    run(1);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (model.held_by(t) != 0) fail($sformatf("thread %0d holds checkpoints after a drain", t));
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n  = 1'b0;
    take   = '0;
    alloc  = '0;
    br_ex  = '0;
    br_res = '0;
    squash = '0;
    walk   = '0;
    reset_system();
    repeat (3) @(negedge clk);
    @(posedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  // Queue a group for thread t: dst is a class or -1, br marks a branch
  task automatic group(int t, int dst[$], bit br[$]);
    force_grp_tid = t;
    force_grp_dst = dst;
    force_grp_branch = br;
    run(1);
  endtask

  function automatic int branch_with_ckpt(int t, int id);
    foreach (uops[t][j]) if (uops[t][j].branch && uops[t][j].ckpt == id) return j;
    return -1;
  endfunction

  function automatic int last_branch(int t);
    for (int j = uops[t].size() - 1; j >= 0; j--) if (uops[t][j].branch) return j;
    return -1;
  endfunction

  task automatic resolve(int t, int index, bit misp);
    if (index < 0) begin
      fail("directed branch not found");
      return;
    end
    force_res_tid   = t;
    force_res_index = index;
    force_res_misp  = misp;
    run(2);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_random(string name, int seed, int cycles, int branch_pct, int resolve_pct);
    void'($urandom(seed));
    random_on    = 1'b1;
    p_group      = 70;
    p_branch     = branch_pct;
    p_resolve    = resolve_pct;
    p_mispredict = 30;
    p_trap       = 2;
    p_commit     = 40;
    p_ghost      = 50;
    $display("INFO %s: seed %0d, %0d cycles", name, seed, cycles);
    run(cycles);
    random_on = 1'b0;
    drain();
    $display(
        "INFO totals after %s: takes %0d restores %0d correct releases %0d walk squashes %0d walk frees %0d",
        name, n_take, n_restore, n_release_correct, n_walk_squash, n_walk_free);
    $display(
        "INFO totals after %s: traps %0d walks cancelled %0d restores beside a take %0d branches without checkpoint %0d cycles full %0d thread-at-six cycles %0d",
        name, n_trap, n_cancel, n_restore_with_take, n_no_ckpt, n_full, n_six);
    $display("INFO totals after %s: squashed RN1 groups %0d with a take %0d", name, n_ghost,
             n_ghost_take);
    $display("INFO totals after %s: mispredicting branches in EX killed by the squash %0d", name,
             n_killed_ex);
    if (n_restore == 0 || n_walk_squash == 0 || n_trap == 0 || n_cancel == 0 ||
        n_restore_with_take == 0 || n_no_ckpt == 0 || n_ghost == 0 || n_ghost_take == 0 ||
        n_killed_ex == 0) begin
      fail($sformatf("%s: an event class was never exercised", name));
    end
  endtask

  // Nested restores, a thread at six, then a walk that clears the oldest
  task automatic test_nested();
    int a;
    int b;
    int c;
    $display("INFO nested restores, a thread at six and a walk");
    do_reset();
    a = int'(next_id);
    group(0, '{-1, INT, FP}, '{1, 0, 0});
    group(0, '{INT, INT, FP, INT}, '{0, 0, 0, 0});
    b = int'(next_id);
    group(0, '{-1, INT, INT}, '{1, 0, 0});
    c = int'(next_id);
    group(0, '{INT, FP, INT}, '{1, 0, 0});
    group(0, '{INT, INT}, '{0, 0});
    resolve(0, branch_with_ckpt(0, c), 1'b1);
    resolve(0, branch_with_ckpt(0, b), 1'b1);
    group(0, '{INT, FP}, '{0, 0});
    for (int k = 0; k < CKPT_PER_THREAD - 1; k++) group(0, '{-1, INT}, '{1, 0});
    run(1);
    if (avail[0] || !avail[1]) fail("availability wrong with a thread at six");
    group(0, '{-1, INT, INT, FP}, '{1, 0, 0, 0});
    if (uops[0][last_branch(0)].ckpt >= 0) fail("seventh branch got a checkpoint");
    group(0, '{INT, INT, INT, INT}, '{0, 0, 0, 0});
    resolve(0, last_branch(0), 1'b1);
    run(4);
    if (thread_busy(0)) fail("walk did not finish");
    resolve(0, branch_with_ckpt(0, a), 1'b1);
    run(1);
    drain();
  endtask

  // Every checkpoint taken with no thread at its limit
  task automatic test_all_taken();
    int takes = NUM_CKPT;
    if (NUM_THREADS * CKPT_PER_THREAD < NUM_CKPT) takes = NUM_THREADS * CKPT_PER_THREAD;
    $display("INFO %0d checkpoints taken round-robin over the threads", takes);
    do_reset();
    for (int i = 0; i < takes; i++) group(i % NUM_THREADS, '{-1, INT}, '{1, 0});
    run(1);
    if (avail != '0)
      fail("a checkpoint is offered with the pool empty or every thread at its limit");
    if (takes == int'(NUM_CKPT)) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (model.held_by(t) >= int'(CKPT_PER_THREAD)) fail("a thread reached its limit");
      end
    end
    group(1, '{-1, INT}, '{1, 0});
    if (uops[1][last_branch(1)].ckpt >= 0) fail("branch got a checkpoint with none available");
    resolve(0, 0, 1'b0);
    run(1);
    if (!avail[0]) fail("released checkpoint not offered again");
    drain();
  endtask

  // Reset in mid-traffic, then a take in the first cycle after reset
  task automatic test_reset();
    $display("INFO reset in mid-traffic");
    void'($urandom(99));
    random_on = 1'b1;
    run(200);
    random_on = 1'b0;
    do_reset();
    force_grp_tid = NUM_THREADS - 1;
    force_grp_dst = '{INT, -1, INT};
    force_grp_branch = '{0, 1, 0};
    run(1);
    if (uops[NUM_THREADS-1][1].ckpt != 0) fail("first take after reset did not get checkpoint 0");
    group(NUM_THREADS - 1, '{INT}, '{0});
    resolve(NUM_THREADS - 1, 1, 1'b1);
    drain();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    model = new();
    random_on = 1'b0;
    draining = 1'b0;
    rst_n = 1'b0;
    do_reset();

    test_random("random", 1, 6000, 30, 30);
    test_nested();
    test_all_taken();
    test_reset();
    test_random("random second seed", 5, 4000, 30, 30);
    test_random("random branch heavy", 6, 4000, 90, 12);

    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog: %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
