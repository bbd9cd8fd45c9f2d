// Shadow-slot testbench

`include "rks_defines.svh"

module tb_rks_replay;
  import rks_pkg::*;
  import tb_rks_replay_model::*;

  localparam longint WATCHDOG_CYCLES = 40000;
  localparam int SPEC_WAKE = LOAD_LATENCY + 1;  // select + 5
  localparam int RSP_AGE = LOAD_LATENCY + 3;  // select + 7
  localparam int PART = ROB_SIZE / NUM_THREADS;

  logic          clk;
  logic          rst_n;
  squash_t       squash;
  shadow_alloc_t shadow_alloc;
  shadow_free_t  shadow_free;
  logic          ld_rsp_valid;
  load_rsp_t     ld_rsp;
  ldvec_t        ld_clear;
  ldvec_t        ld_cancel;

  rks_replay dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .squash_i      (squash),
      .shadow_alloc_i(shadow_alloc),
      .shadow_free_o (shadow_free),
      .ld_rsp_valid_i(ld_rsp_valid),
      .ld_rsp_i      (ld_rsp),
      .ld_clear_o    (ld_clear),
      .ld_cancel_o   (ld_cancel)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  replay_model_c model;
  load_c         inflight        [          $];
  int            errors;
  int            checks;
  longint        cycle;
  int            next_id;
  robid_t        next_robid      [NUM_THREADS];
  lq_idx_t       next_lq         [NUM_THREADS];

  // Plan of the next cycle, set by the directed cases
  bit            plan_issue;
  tid_t          plan_tid;
  bit            plan_dest;
  rsp_kind_e     plan_kind;
  bit            plan_squash;
  squash_t       plan_sq;
  bit            plan_fill;

  // Random traffic controls
  int            p_issue;
  int            p_squash;
  int            p_miss;

  // Counters of what the run reached
  int            n_hit;
  int            n_miss;
  int            n_squash_clear;
  int            n_squash_alloc;
  int            n_stale_ignored;
  int            n_reuse_next;
  longint        last_clear      [ NUM_SHADOW];

  function automatic void fail(string msg);
    $display("FAIL: cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // Robids are the thread's partition offset plus a running count
  function automatic robid_t part_base(int t);
    return robid_t'(t * PART);
  endfunction

  function automatic squash_t make_squash(load_c l, bit all);
    squash_t sq;
    sq       = '0;
    sq.valid = 1'b1;
    sq.kind  = SQ_RESTORE;
    sq.tid   = l.tid;
    sq.all   = all;
    sq.first = l.robid;
    // Stop at a head well behind every load in flight of the thread
    sq.stop  = robid_t'((int'(next_robid[l.tid]) - PART / 2) & (PART - 1)) | part_base(l.tid);
    sq.wrap  = sq.first > sq.stop;
    return sq;
  endfunction

  function automatic load_c new_load(tid_t tid, bit dest, rsp_kind_e kind);
    load_c l = new();
    l.id            = next_id++;
    l.tid           = tid;
    l.robid         = next_robid[tid] | part_base(tid);
    next_robid[tid] = robid_t'((int'(next_robid[tid]) + 1) & (PART - 1));
    l.lq_idx        = next_lq[tid];
    next_lq[tid]    = next_lq[tid] + 1'b1;
    l.has_dest      = dest;
    l.kind          = kind;
    l.exc           = ($urandom_range(0, 9) == 0);
    l.issue_cycle   = cycle;
    return l;
  endfunction

  task automatic do_reset(int cycles);
    rst_n        = 1'b0;
    squash       = '0;
    shadow_alloc = '0;
    ld_rsp_valid = 1'b0;
    ld_rsp       = '0;
    repeat (cycles) @(posedge clk);
    #1;
    model.reset();
    inflight.delete();
    foreach (next_robid[t]) next_robid[t] = '0;
    foreach (next_lq[t]) next_lq[t] = '0;
    rst_n = 1'b1;
  endtask

  // One clock cycle: drive, check, update the model
  task automatic step();
    int      alloc_id;
    int      alloc_slot;
    int      rsp_id;
    int      rsp_kind;
    ldvec_t  exp_clear;
    ldvec_t  exp_cancel;
    ldvec_t  held_clear;
    ldvec_t  held_cancel;
    squash_t sq;
    load_c   l;

    @(negedge clk);
    cycle++;
    held_clear  = ld_clear;
    held_cancel = ld_cancel;
    alloc_id    = -1;
    alloc_slot  = -1;
    rsp_id      = -1;
    rsp_kind    = RSP_HIT;

    // Squash of this cycle
    sq          = '0;
    if (plan_squash) begin
      sq = plan_sq;
    end else if (inflight.size() > 0 && $urandom_range(0, 999) < p_squash) begin
      l  = inflight[$urandom_range(0, inflight.size()-1)];
      sq = make_squash(l, $urandom_range(0, 3) == 0);
    end
    if (sq.valid) sq.kind = squash_kind_e'($urandom_range(0, 2));
    squash = sq;

    // Speculative wakeup: the scheduler takes the offered slot, also for a
    // load that the squash of this cycle kills
    shadow_alloc = '0;
    foreach (inflight[i]) begin
      l = inflight[i];
      if (cycle - l.issue_cycle == SPEC_WAKE && l.killed_cycle < 0 && l.has_dest) begin
        if (model.kills(sq, l)) n_squash_alloc++;
        if (!shadow_free.valid) begin
          fail("no shadow slot offered at a speculative wakeup");
        end else begin
          if (!model.slot_free(shadow_free.slot)) begin
            fail($sformatf("offered slot %0d is not free", shadow_free.slot));
          end
          alloc_id            = l.id;
          alloc_slot          = shadow_free.slot;
          shadow_alloc.valid  = 1'b1;
          shadow_alloc.slot   = shadow_free.slot;
          shadow_alloc.tid    = l.tid;
          shadow_alloc.robid  = l.robid;
          shadow_alloc.lq_idx = l.lq_idx;
        end
      end
    end
    if (shadow_free.valid != model.any_free()) begin
      fail($sformatf(
           "shadow_free_o.valid %0b with free slot %0b", shadow_free.valid, model.any_free()));
    end

    // LSU response: hit or miss at select + 7, also for a load squashed in
    // this or the previous cycle; otherwise perhaps a fill
    ld_rsp_valid = 1'b0;
    ld_rsp       = '0;
    foreach (inflight[i]) begin
      l = inflight[i];
      if (cycle - l.issue_cycle == RSP_AGE &&
          (l.killed_cycle < 0 || l.killed_cycle >= cycle - 1)) begin
        ld_rsp_valid     = 1'b1;
        ld_rsp.tid       = l.tid;
        ld_rsp.lq_idx    = l.lq_idx;
        ld_rsp.kind      = (l.kind == RSP_HIT) ? LD_HIT : LD_MISS;
        ld_rsp.exc_valid = l.exc && (l.kind == RSP_HIT);
        ld_rsp.data      = {$urandom, $urandom};
        rsp_id           = l.id;
        rsp_kind         = l.kind;
        l.responded      = 1'b1;
      end
    end
    if (!ld_rsp_valid && (plan_fill || $urandom_range(0, 3) == 0)) begin
      ld_rsp_valid  = 1'b1;
      ld_rsp.kind   = LD_FILL;
      ld_rsp.tid    = tid_t'($urandom_range(0, NUM_THREADS - 1));
      ld_rsp.lq_idx = lq_idx_t'($urandom);
    end

    // Compare the masks of this cycle
    #1;
    model.expect_masks(exp_clear, exp_cancel);
    checks++;
    if (ld_clear !== exp_clear || ld_cancel !== exp_cancel) begin
      fail($sformatf(
           "masks clear %b cancel %b, expected clear %b cancel %b",
           ld_clear,
           ld_cancel,
           exp_clear,
           exp_cancel
           ));
    end
    // The masks leave from flops, so this cycle's inputs do not reach them
    if (ld_clear !== held_clear || ld_cancel !== held_cancel) begin
      fail("masks changed with the inputs of the cycle");
    end
    n_squash_clear += $countones(model.kill_pending);
    n_hit += $countones(exp_clear & ~model.kill_pending);
    n_miss += $countones(exp_cancel);
    foreach (exp_clear[s]) begin
      if (exp_clear[s] || exp_cancel[s]) last_clear[s] = cycle;
    end
    if (alloc_slot >= 0 && last_clear[alloc_slot] == cycle - 1) n_reuse_next++;

    @(posedge clk);
    if (!model.advance(
            cycle, sq, exp_clear, exp_cancel, alloc_id, alloc_slot, rsp_id, rsp_kind
        ) && rsp_id >= 0) begin
      n_stale_ignored++;
    end

    // Issue of a new load, one a cycle
    if (plan_issue || (!plan_squash && $urandom_range(0, 99) < p_issue)) begin
      if (plan_issue) begin
        l = new_load(plan_tid, plan_dest, plan_kind);
      end else begin
        l = new_load(
            tid_t'($urandom_range(
                0, NUM_THREADS - 1
            )),
            $urandom_range(
                0, 9
            ) != 0,
            ($urandom_range(
                0, 99) < p_miss) ? RSP_MISS : RSP_HIT
        );
      end
      l.issue_cycle = cycle + 1;
      model.loads[l.id] = l;
      inflight.push_back(l);
    end

    // Retire loads past resolution
    for (int i = inflight.size() - 1; i >= 0; i--) begin
      if (cycle - inflight[i].issue_cycle > RSP_AGE + 2) begin
        model.loads.delete(inflight[i].id);
        inflight.delete(i);
      end
    end

    plan_issue  = 1'b0;
    plan_squash = 1'b0;
    plan_fill   = 1'b0;
  endtask

  task automatic idle(int n);
    int saved;
    saved   = p_issue;
    p_issue = 0;
    repeat (n) step();
    p_issue = saved;
  endtask

  task automatic issue(tid_t tid, bit dest, rsp_kind_e kind);
    plan_issue = 1'b1;
    plan_tid   = tid;
    plan_dest  = dest;
    plan_kind  = kind;
    step();
  endtask

  function automatic load_c last_load();
    return model.loads[next_id-1];
  endfunction

  // Steps until the load is at the given age (cycles since its select)
  task automatic run_to_age(load_c l, int age);
    while (cycle + 1 - l.issue_cycle < age) step();
  endtask

  task automatic squash_next(load_c l);
    plan_squash = 1'b1;
    plan_sq     = make_squash(l, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases, one per model counterexample or same-cycle race
  // ---------------------------------------------------------------------------
  task automatic case_hit_and_miss();
    load_c a;
    load_c b;
    $display("INFO: directed: hit clears, miss cancels, at select + 8");
    issue(0, 1, RSP_HIT);
    a = last_load();
    issue(1, 1, RSP_MISS);
    b = last_load();
    idle(12);
    if (a.slot < 0 || b.slot < 0) fail("directed loads got no slot");
  endtask

  // Model fault: response matched to a slot cleared by a squash in its cycle
  task automatic case_squash_at_response();
    load_c a;
    load_c b;
    $display("INFO: directed: squash in the response cycle, slot reused next cycle");
    p_issue = 0;
    issue(0, 1, RSP_HIT);
    a = last_load();
    idle(2);
    issue(1, 1, RSP_MISS);
    b = last_load();
    run_to_age(a, RSP_AGE);
    squash_next(a);
    step();
    // b takes its slot in the next cycle, which may be a's
    idle(12);
    if (b.slot < 0) fail("second load got no slot");
  endtask

  task automatic case_squash_at_resolution();
    load_c a;
    $display("INFO: directed: squash of a missed load in its resolution cycle");
    issue(0, 1, RSP_MISS);
    a = last_load();
    run_to_age(a, RSP_AGE + 1);
    squash_next(a);
    step();
    idle(4);
  endtask

  task automatic case_squash_in_shadow();
    load_c a;
    $display("INFO: directed: squash between wakeup and response");
    issue(1, 1, RSP_HIT);
    a = last_load();
    run_to_age(a, SPEC_WAKE + 1);
    squash_next(a);
    step();
    idle(6);
  endtask

  task automatic case_reuse_after_clear();
    load_c a;
    load_c b;
    $display("INFO: directed: slot reuse in the cycle after its clear");
    issue(0, 1, RSP_HIT);
    a = last_load();
    idle(2);
    issue(0, 1, RSP_MISS);
    b = last_load();
    idle(12);
    if (a.slot < 0 || b.slot < 0) fail("reuse case loads got no slot");
  endtask

  task automatic case_no_slot();
    load_c a;
    $display("INFO: directed: response of a load without a slot is ignored");
    issue(0, 0, RSP_MISS);
    a = last_load();
    idle(10);
    if (a.slot >= 0) fail("load without destination got a slot");
  endtask

  task automatic case_back_to_back();
    $display("INFO: directed: a load every cycle, every slot cycled");
    repeat (24)
      issue(tid_t'($urandom_range(0, NUM_THREADS - 1)), 1, ($urandom_range(0, 1
            ) != 0) ? RSP_MISS : RSP_HIT);
    idle(12);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(32'h5eed_0001));
    model       = new(PART);
    errors      = 0;
    checks      = 0;
    cycle       = 0;
    next_id     = 0;
    plan_issue  = 1'b0;
    plan_squash = 1'b0;
    plan_fill   = 1'b0;
    p_issue     = 0;
    p_squash    = 0;
    p_miss      = 50;
    foreach (last_clear[s]) last_clear[s] = -10;

    do_reset(3);
    $display("INFO: reset done, offered slot valid %0b", shadow_free.valid);

    case_hit_and_miss();
    case_squash_at_response();
    case_squash_at_resolution();
    case_squash_in_shadow();
    case_reuse_after_clear();
    case_no_slot();
    case_back_to_back();

    $display("INFO: random traffic, seed 1");
    p_issue  = 70;
    p_squash = 30;
    repeat (4000) step();

    $display("INFO: reset in mid-traffic");
    do_reset(2);
    p_issue = 100;
    step();
    p_issue = 70;
    repeat (2000) step();

    $display("INFO: dense misses and squashes");
    p_miss   = 90;
    p_squash = 80;
    repeat (2000) step();
    p_issue  = 0;
    p_squash = 0;
    idle(12);

    $display("INFO: %0d cycles, %0d checks, %0d hits, %0d misses, %0d squash clears", cycle,
             checks, n_hit, n_miss, n_squash_clear);
    $display("INFO: %0d slots allocated to a load in its squash cycle", n_squash_alloc);
    $display("INFO: %0d stale responses ignored, %0d slots reused in the cycle after a clear",
             n_stale_ignored, n_reuse_next);
    if (n_hit == 0 || n_miss == 0 || n_squash_clear == 0 || n_stale_ignored == 0 ||
        n_reuse_next == 0 || n_squash_alloc == 0) begin
      fail("a case class was never reached");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
