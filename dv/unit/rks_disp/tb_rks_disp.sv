// Admission and thread pick testbench

`include "rks_defines.svh"

module tb_rks_disp;
  import rks_pkg::*;
  import tb_rks_disp_model::*;

  localparam longint WATCHDOG_CYCLES = 200000;
  localparam int unsigned SEED = 32'h0d15_7a7c;
  localparam int unsigned RANDOM_CYCLES = 60000;

  logic                               clk;
  logic                               rst_n;
  disp_in_t                           in;
  pick_t                              pick;
  tmask_t                             pick_thread;
  tmask_t                             elig;
  logic        [NT-1:0][ICOUNT_W-1:0] icount;
  lq_idx_t     [NT-1:0]               lq_tail;
  sq_idx_t     [NT-1:0]               sq_tail;
  tmask_t                             sq_any;
  lsu_squash_t                        lsu_squash;

  rks_disp u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .cfg_i                 (in.cfg),
      .active_i              (in.active),
      .drain_i               (in.drain),
      .rb_need_i             (in.need),
      .int_limit_i           (in.int_limit),
      .fp_limit_i            (in.fp_limit),
      .int_limit_unpromised_i(in.int_limit_unpromised),
      .fp_limit_unpromised_i (in.fp_limit_unpromised),
      .int_free_i            ('0),
      .int_occ_i             ('0),
      .prio_i                (in.prio),
      .resolving_i           (in.resolving),
      .susp_i                (in.susp),
      .iq_release_i          (in.iq_release),
      .rob_release_i         (in.rob_release),
      .walk_busy_i           (in.walk_busy),
      .commit_i              (in.commit),
      .st_release_i          (in.st_release),
      .st_drain_i            (in.st_drain),
      .squash_i              (in.squash),
      .squash_thread_i       (tmask_t'(in.squash.valid) << in.squash.tid),
      .restore_i             (in.restore),
      .br_res_i              (in.br_res),
      .rn1_sum_i             (in.rn1_sum),
      .pick_o                (pick),
      .pick_thread_o         (pick_thread),
      .elig_o                (elig),
      .icount_o              (icount),
      .lq_tail_o             (lq_tail),
      .sq_tail_o             (sq_tail),
      .sq_any_o              (sq_any),
      .lsu_squash_o          (lsu_squash)
  );

  disp_model   model;
  int unsigned errors;
  longint      cycles;

  // Neighbor state
  rb_need_t    rb_buffer      [  NT] [ $];
  int          iq_held        [  NQ] [NT];
  int          rob_held       [  NT];
  bit          ser_held       [  NT];
  int          walk_left      [  NT];
  int          susp_left      [  NT];
  bit          refill_hold    [  NT];
  int          starve         [  NT];
  tmask_t      active_target;
  int          drain_left;

  // Thread whose queue entries are counted from the picks at the ports, or
  // -1, and its counts
  int          cap_thread;
  int          cap_count      [  NQ];

  // Active set and caps of the last cycle run, zero after reset
  tmask_t      active_before;
  int          cap_before     [  NQ];

  // Picks in the first cycle of new caps, and while progress is watched, the
  // cap writes and those that met two or more threads able to rename
  int unsigned new_cap_picks;
  int unsigned write_cycles;
  int unsigned write_busy;

  // Squash-reuse cycles that rks_disp counted before the last reset, kept
  // here because the counter in rks_disp restarts at reset
  int unsigned reuse_counted;

  // Group at RN1 in this cycle, before the model moves on
  bit          rn1_valid;
  int          rn1_tid;
  int          rn1_count;
  int          rn1_iq         [  NQ];

  // Knobs
  int unsigned squash_rate;
  int unsigned limit_low_rate;
  bit          fixed_prio;
  int unsigned resolve_rate;
  bit          no_susp;
  bit          quiet_release;
  bit          hold_lsq;
  bit          alu0_only;
  tmask_t      hold_queues;
  tmask_t      idle_threads;
  bit          watch_progress;
  int unsigned active_cycles  [NT+1];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung run
  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $display("ERROR: watchdog expired after %0d cycles", cycles);
        $finish;
      end
    end
  end

  function automatic void fail(string what);
    errors++;
    if (errors < 20) begin
      $display("FAIL: cycle %0d: %s", cycles, what);
    end
  endfunction

  // Draw the resource needs of one buffered uop
  function automatic rb_need_t random_need();
    rb_need_t n;
    int unsigned r;
    n       = '0;
    n.valid = 1'b1;
    r       = $urandom_range(99);
    if (alu0_only) begin
      n.steer   = STEER_ALU0;
      n.int_dst = $urandom_range(1);
      return n;
    end
    if (r < 40) begin
      n.steer = STEER_ANY;
    end else if (r < 52) begin
      n.steer = STEER_ALU0;
      n.ckpt  = $urandom_range(2) == 0;
    end else if (r < 60) begin
      n.steer = STEER_ALU2;
    end else if (r < 85) begin
      n.steer = STEER_MEM;
      unique case ($urandom_range(
          5
      ))
        0, 1, 2: n.load = 1'b1;
        3, 4:    n.store = 1'b1;
        default: begin
          n.load      = 1'b1;
          n.serialize = 1'b1;
        end
      endcase
    end else if (r < 93) begin
      n.steer = ($urandom_range(1) == 0) ? STEER_FP0 : STEER_FP1;
    end else begin
      n.steer = STEER_NONE;
    end
    if ((n.steer == STEER_ALU0) && ($urandom_range(19) == 0)) begin
      n.serialize = 1'b1;
    end
    if (HAS_FP && ((n.steer == STEER_FP0) || (n.steer == STEER_FP1) || (n.load && ($urandom_range(
            4
        ) == 0)))) begin
      n.fp_dst = $urandom_range(3) != 0;
    end else if (!n.store) begin
      n.int_dst = $urandom_range(4) != 0;
    end
    return n;
  endfunction

  // Fill the decode-side inputs of this cycle
  function automatic void draw_inputs();
    int   loads_left   [NT];
    int   stores_left  [NT];
    int   released_left[NT];
    int   slot;
    tid_t order        [ $];

    // Rename buffers
    for (int t = 0; t < NT; t++) begin
      if (!refill_hold[t] && !idle_threads[t]) begin
        int unsigned adds;
        adds = $urandom_range(3);
        while ((adds != 0) && (rb_buffer[t].size() < RB_DEPTH)) begin
          rb_buffer[t].push_back(random_need());
          adds--;
        end
      end
      refill_hold[t] = 0;
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        in.need[t][k] = (k < rb_buffer[t].size()) ? rb_buffer[t][k] : '0;
      end
      in.int_limit[t] = ($urandom_range(99) < limit_low_rate) ?
          GRP_CNT_W'($urandom_range(RENAME_WIDTH)) : GRP_CNT_W'(RENAME_WIDTH);
      in.fp_limit[t] = ($urandom_range(99) < limit_low_rate) ?
          GRP_CNT_W'($urandom_range(RENAME_WIDTH)) : GRP_CNT_W'(RENAME_WIDTH);
      if (!HAS_FP) begin
        in.fp_limit[t] = '0;
      end

      // Limits without the last pick's promise are never lower
      in.int_limit_unpromised[t] = GRP_CNT_W
          '(disp_model::min2(int'(in.int_limit[t]) + int'($urandom_range(2)), RENAME_WIDTH));
      in.fp_limit_unpromised[t] = HAS_FP ? GRP_CNT_W
          '(disp_model::min2(int'(in.fp_limit[t]) + int'($urandom_range(2)), RENAME_WIDTH)) : '0;
    end

    // Priority order. A fixed order puts a thread first once it has been
    // eligible for STARVE_LIMIT cycles without a pick, as rks_alloc does.
    for (int t = 0; t < NT; t++) begin
      if (fixed_prio && (starve[t] >= STARVE_LIMIT)) begin
        order.push_back(tid_t'(t));
      end
    end
    for (int t = 0; t < NT; t++) begin
      if (!(fixed_prio && (starve[t] >= STARVE_LIMIT))) begin
        order.push_back(tid_t'(t));
      end
    end
    if (!fixed_prio) begin
      order.shuffle();
    end

    // Put a thread with a branch in ALU0's register read last, as rks_alloc does
    in.resolving = '0;
    if (!fixed_prio && ($urandom_range(99) < resolve_rate)) begin
      int last;
      last = $urandom_range(NT - 1);
      in.resolving[last] = 1'b1;
      foreach (order[i]) begin
        if (order[i] == tid_t'(last)) begin
          order.delete(i);
          break;
        end
      end
      order.push_back(tid_t'(last));
    end
    for (int i = 0; i < NT; i++) begin
      in.prio[i] = order[i];
    end

    // Suspension and walks
    for (int t = 0; t < NT; t++) begin
      if (!no_susp && (susp_left[t] == 0) && ($urandom_range(499) == 0)) begin
        susp_left[t] = $urandom_range(5, 60);
      end
      in.susp[t] = susp_left[t] != 0;
      if (susp_left[t] != 0) begin
        susp_left[t]--;
      end
      in.walk_busy[t] = walk_left[t] != 0;
      if (walk_left[t] != 0) begin
        walk_left[t]--;
      end
    end

    // Releases of what the neighbors hold
    for (int t = 0; t < NT; t++) begin
      int unsigned most;
      most = quiet_release ? 0 : 5;
      if (drain_left != 0) begin
        most = 8;
      end
      in.rob_release[t] = ROB_CNT_W'($urandom_range((rob_held[t] < most) ? rob_held[t] : most));
      for (int q = 0; q < NQ; q++) begin
        int unsigned cap;
        cap = (quiet_release || hold_queues[t]) ? 0 : 3;
        if (drain_left != 0) begin
          cap = 4;
        end
        in.iq_release[q][t] =
            IQ_CNT_W'($urandom_range((iq_held[q][t] < cap) ? iq_held[q][t] : cap));
      end
      loads_left[t]    = model.lq_in_use(t);
      stores_left[t]   = (model.sq_tail[t] - model.sq_rel[t] + SQ_WRAP) % SQ_WRAP;
      released_left[t] = (model.sq_rel[t] - model.sq_head[t] + SQ_WRAP) % SQ_WRAP;
      in.st_release[t] = 3'($urandom_range((stores_left[t] < 3) ? stores_left[t] : 3));
      if (hold_lsq) begin
        loads_left[t] = 0;
      end
      if (quiet_release || hold_lsq) begin
        in.st_release[t] = '0;
      end
      in.st_drain[t] = (released_left[t] != 0) && ($urandom_range(2) == 0) && !hold_lsq;
    end

    // Commit slots
    in.commit = '0;
    slot = 0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      int t;
      if (quiet_release || ($urandom_range(2) == 0)) begin
        continue;
      end
      t = $urandom_range(NT - 1);
      in.commit[slot].valid = 1'b1;
      in.commit[slot].tid = tid_t'(t);
      if ((loads_left[t] != 0) && ($urandom_range(1) == 0)) begin
        in.commit[slot].load = 1'b1;
        loads_left[t]--;
      end else if ($urandom_range(15) == 0) begin
        in.commit[slot].trap = 1'b1;
        in.commit[slot].load = $urandom_range(1);
        in.commit[slot].serialize = $urandom_range(1);
      end else if (ser_held[t] && ($urandom_range(3) == 0)) begin
        in.commit[slot].serialize = 1'b1;
        ser_held[t] = 0;
      end
      slot++;
    end

    // Squash of one thread. A mispredict never keeps every entry of a full
    // LQ or SQ, because admission places no branch behind a full queue.
    in.squash  = '0;
    in.restore = '0;
    in.br_res  = '0;
    if ($urandom_range(999) < squash_rate) begin
      int t;
      int lq_drop;
      int sq_drop;
      int lq_target;
      int sq_target;
      t = $urandom_range(NT - 1);
      in.squash.valid = 1'b1;
      in.squash.tid = tid_t'(t);
      in.squash.kind = squash_kind_e'($urandom_range(2));
      lq_drop = $urandom_range(loads_left[t]);
      sq_drop = $urandom_range(stores_left[t] - in.st_release[t]);
      if ((model.lq_in_use(t) == LQ_PER_THREAD) && (lq_drop == 0)) begin
        lq_drop = 1;
        if (loads_left[t] == 0) begin
          in.squash.kind = SQ_TRAP;
        end
      end
      if ((model.sq_in_use(t) == SQ_PER_THREAD) && (sq_drop == 0)) begin
        sq_drop = 1;
        if (stores_left[t] == int'(in.st_release[t])) begin
          in.squash.kind = SQ_TRAP;
        end
      end
      in.squash.all = in.squash.kind == SQ_TRAP;
      lq_target = ((model.lq_tail[t] - lq_drop + LQ_WRAP) % LQ_WRAP) % LQ_PER_THREAD;
      sq_target = ((model.sq_tail[t] - sq_drop + SQ_WRAP) % SQ_WRAP) % SQ_PER_THREAD;
      if (in.squash.kind == SQ_RESTORE) begin
        in.restore.valid   = 1'b1;
        in.restore.tid     = tid_t'(t);
        in.restore.lq_tail = lq_idx_t'(lq_target);
        in.restore.sq_tail = sq_idx_t'(sq_target);
      end else if (in.squash.kind == SQ_WALK) begin
        in.br_res.valid      = 1'b1;
        in.br_res.tid        = tid_t'(t);
        in.br_res.mispredict = 1'b1;
        in.br_res.lq_tail    = lq_idx_t'(lq_target);
        in.br_res.sq_tail    = sq_idx_t'(sq_target);
      end
    end

    // RN1 summary of the group the model admitted last cycle
    in.rn1_sum = '0;
    if (model.rn1_valid &&
        (!(in.squash.valid && (in.squash.tid == tid_t'(model.rn1_tid))) ||
         ($urandom_range(
            1
        ) == 0))) begin
      in.rn1_sum.valid  = 1'b1;
      in.rn1_sum.tid    = tid_t'(model.rn1_tid);
      in.rn1_sum.count  = GRP_CNT_W'(model.rn1_count);
      in.rn1_sum.loads  = GRP_CNT_W'(model.rn1_loads);
      in.rn1_sum.stores = GRP_CNT_W'(model.rn1_stores);
    end
  endfunction

  // Tell whether the caps differ from those of the last cycle run
  function automatic bit caps_changed();
    for (int q = 0; q < NQ; q++) begin
      if (int'(in.cfg.queue_cap[q]) != cap_before[q]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Compare the outputs with the model before it advances
  function automatic void compare();
    for (int t = 0; t < NT; t++) begin
      if (elig[t] !== model.elig[t]) begin
        fail($sformatf(
             "elig[%0d] is %0b, model %0b (count %0d)", t, elig[t], model.elig[t], model.count[t]));
      end
      if (int'(icount[t]) != model.icount(t)) begin
        fail($sformatf("icount[%0d] is %0d, model %0d", t, icount[t], model.icount(t)));
      end
      if (int'(lq_tail[t]) != model.lq_tail[t] % LQ_PER_THREAD) begin
        fail($sformatf("lq_tail[%0d] is %0d, model %0d", t, lq_tail[t], model.lq_tail[t]));
      end
      if (int'(sq_tail[t]) != model.sq_tail[t] % SQ_PER_THREAD) begin
        fail($sformatf("sq_tail[%0d] is %0d, model %0d", t, sq_tail[t], model.sq_tail[t]));
      end
      if (sq_any[t] !== (model.sq_tail[t] != model.sq_head[t])) begin
        fail($sformatf("sq_any[%0d] is %0b", t, sq_any[t]));
      end
    end
    if (pick_thread !== (model.pick_valid ? (tmask_t'(1) << model.pick_tid) : '0)) begin
      fail($sformatf(
           "pick thread mask is %b, model pick %0b of thread %0d",
           pick_thread,
           model.pick_valid,
           model.pick_tid
           ));
    end
    if (pick.valid && (in.active != active_before)) begin
      fail($sformatf("thread %0d picked in the first cycle of a new active set", pick.tid));
    end
    if (pick.valid && caps_changed()) begin
      new_cap_picks++;
    end
    if (pick.valid !== model.pick_valid) begin
      fail($sformatf("pick valid is %0b, model %0b", pick.valid, model.pick_valid));
    end else if (model.pick_valid) begin
      int t;
      t = model.pick_tid;
      if ((int'(pick.tid) != t) || (int'(pick.count) != model.count[t]) ||
          (int'(pick.int_regs) != model.int_regs[t]) || (int'(pick.fp_regs) != model.fp_regs[t])) begin
        fail($sformatf(
             "pick %0d/%0d/%0d/%0d, model %0d/%0d/%0d/%0d",
             pick.tid,
             pick.count,
             pick.int_regs,
             pick.fp_regs,
             t,
             model.count[t],
             model.int_regs[t],
             model.fp_regs[t]
             ));
      end else begin
        for (int k = 0; k < model.count[t]; k++) begin
          if (pick.port[k] != model.port[t][k]) begin
            fail($sformatf(
                 "port of slot %0d is %s, model %s", k, pick.port[k].name(), model.port[t][k].name()
                 ));
          end
        end
      end
    end
    if (lsu_squash.valid !== model.lsu_squash.valid) begin
      fail($sformatf("lsu_squash valid is %0b, model %0b", lsu_squash.valid, model.lsu_squash.valid
           ));
    end else if (model.lsu_squash.valid && (lsu_squash != model.lsu_squash)) begin
      fail($sformatf("lsu_squash is %p, model %p", lsu_squash, model.lsu_squash));
    end
  endfunction

  // Queue of a buffered uop, from its steering and the port of its pick
  function automatic int queue_of(rb_need_t n, port_e p);
    unique case (n.steer)
      STEER_ALU0: return IQ_INT0;
      STEER_ALU2: return IQ_INT1;
      STEER_ANY:  return (p == PORT_ALU2) ? IQ_INT1 : IQ_INT0;
      STEER_MEM:  return IQ_MEM;
      STEER_FP0, STEER_FP1: return HAS_FP ? NQ - 1 : -1;
      default:    return -1;
    endcase
  endfunction

  // Count the entries of the watched thread from the picks and releases. A
  // pick is checked against the caps of the last cycle, because its rooms
  // were formed with them, and only while two or more threads were active
  // then.
  function automatic void count_capped();
    int t;
    int added[NQ];
    if (cap_thread < 0) begin
      return;
    end
    t     = cap_thread;
    added = '{default: 0};
    for (int q = 0; q < NQ; q++) begin
      cap_count[q] -= in.iq_release[q][t];
    end
    if (pick.valid && (int'(pick.tid) == t)) begin
      for (int k = 0; k < int'(pick.count); k++) begin
        int q;
        q = queue_of(rb_buffer[t][k], pick.port[k]);
        if (q >= 0) begin
          cap_count[q]++;
          added[q]++;
        end
      end
    end
    if ($countones(active_before) >= 2) begin
      for (int q = 0; q < NQ; q++) begin
        if ((added[q] != 0) && (cap_count[q] > cap_before[q])) begin
          fail($sformatf(
               "thread %0d takes queue %0d to %0d entries, cap %0d",
               t,
               q,
               cap_count[q],
               cap_before[q]
               ));
        end
      end
    end
  endfunction

  // Fail a cycle in which a thread can rename and no group is renamed. A
  // thread can rename while nothing of its own holds it and the rooms of the
  // cycle admit its head uop, outside the first cycle of a new active set.
  function automatic void check_progress();
    tmask_t ready;
    ready = '0;
    if (!in.drain && (in.active == active_before)) begin
      for (int t = 0; t < NT; t++) begin
        ready[t] = in.active[t] && !in.walk_busy[t] && !in.susp[t] && !model.ser_block[t] &&
            !(in.squash.valid && (int'(in.squash.tid) == t)) && (model.count[t] > 0);
      end
    end
    if (caps_changed()) begin
      write_cycles++;
      write_busy += ($countones(ready) >= 2) ? 1 : 0;
    end
    if ((ready != '0) && !pick.valid) begin
      fail($sformatf(
           "threads %b can rename%s, but no group is renamed",
           ready,
           caps_changed() ? " in the first cycle of new caps" : ""
           ));
    end
  endfunction

  // Move the neighbors on after the cycle
  function automatic void advance();
    bit rn1_killed;
    rn1_killed = rn1_valid && in.squash.valid && (in.squash.tid == tid_t'(rn1_tid));

    // Group leaving RN1 is now held by the ROB and the queues
    if (rn1_valid && !rn1_killed) begin
      rob_held[rn1_tid] += rn1_count;
      for (int q = 0; q < NQ; q++) begin
        iq_held[q][rn1_tid] += rn1_iq[q];
      end
    end
    for (int t = 0; t < NT; t++) begin
      rob_held[t] -= in.rob_release[t];
      for (int q = 0; q < NQ; q++) begin
        iq_held[q][t] -= in.iq_release[q][t];
      end
    end

    // Buffer heads taken by the pick
    if (model.admitted) begin
      for (int k = 0; k < model.count[model.pick_tid]; k++) begin
        void'(rb_buffer[model.pick_tid].pop_front());
      end
      if (model.serialize[model.pick_tid]) begin
        ser_held[model.pick_tid] = 1;
      end
    end

    // Squash empties the thread's buffer and may start a walk
    if (in.squash.valid) begin
      int t;
      t = in.squash.tid;
      rb_buffer[t].delete();
      refill_hold[t] = 1;
      ser_held[t]    = 0;
      if (in.squash.kind != SQ_RESTORE) begin
        walk_left[t] = $urandom_range(1, 8);
      end
    end

    // Count the eligible cycles without a pick while the order is fixed
    for (int t = 0; t < NT; t++) begin
      if (!fixed_prio || !in.active[t] || (model.pick_valid && (model.pick_tid == t))) begin
        starve[t] = 0;
      end else if (model.elig[t] && (starve[t] < STARVE_LIMIT)) begin
        starve[t]++;
      end
    end

    active_cycles[$countones(in.active)]++;
    active_before = in.active;
    for (int q = 0; q < NQ; q++) begin
      cap_before[q] = in.cfg.queue_cap[q];
    end
  endfunction

  // Check, advance the model and the neighbors, then take the edge
  task automatic finish_cycle();
    #1;
    model.evaluate(in);
    compare();
    count_capped();
    if (watch_progress) begin
      check_progress();
    end
    rn1_valid = model.rn1_valid;
    rn1_tid   = model.rn1_tid;
    rn1_count = model.rn1_count;
    rn1_iq    = model.rn1_iq;
    model.update(in);
    advance();
    @(posedge clk);
    #1;
  endtask

  task automatic run_cycle();
    draw_inputs();
    finish_cycle();
  endtask

  task automatic run_cycles(int unsigned n);
    repeat (n) run_cycle();
  endtask

  // Change the active set through a drain. rks_rob lowers the drain in the
  // cycle in which the new set takes effect. A settle of up to two cycles
  // keeps it high after the change, which rks_disp must accept as well.
  task automatic repartition(tmask_t target, int settle = -1);
    in.drain   = 1'b1;
    drain_left = 1;
    while (1) begin
      int busy;
      busy = 0;
      for (int t = 0; t < NT; t++) begin
        busy += model.rob_used[t];
      end
      if (busy == 0) begin
        break;
      end
      run_cycle();
    end
    if (settle < 0) begin
      settle = $urandom_range(2);
    end
    in.active = target;
    run_cycles(settle);
    in.drain   = 1'b0;
    drain_left = 0;
  endtask

  // Forget what the threads hold, as a reset does
  function automatic void clear_held();
    active_before = '0;
    cap_before    = '{default: 0};
    for (int t = 0; t < NT; t++) begin
      rob_held[t]    = 0;
      ser_held[t]    = 0;
      walk_left[t]   = 0;
      susp_left[t]   = 0;
      refill_hold[t] = 0;
      starve[t]      = 0;
      for (int q = 0; q < NQ; q++) begin
        iq_held[q][t] = 0;
      end
    end
  endfunction

  task automatic do_reset();
    reuse_counted += u_dut.squash_rn1_reuse_q;
    rst_n = 1'b0;
    #2;
    model.reset();
    clear_held();
    for (int t = 0; t < NT; t++) begin
      rb_buffer[t].delete();
    end
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // Replace this cycle's squash with a restore of thread t that drops the
  // youngest lq_drop loads and sq_drop stores
  function automatic void force_restore(int t, int lq_drop, int sq_drop);
    in.squash = '0;
    in.squash.valid = 1'b1;
    in.squash.kind = SQ_RESTORE;
    in.squash.tid = tid_t'(t);
    in.restore = '0;
    in.restore.valid = 1'b1;
    in.restore.tid = tid_t'(t);
    in.restore.lq_tail = lq_idx_t'(((model.lq_tail[t] - lq_drop + LQ_WRAP) % LQ_WRAP) % LQ_PER_THREAD);
    in.restore.sq_tail = sq_idx_t'(((model.sq_tail[t] - sq_drop + SQ_WRAP) % SQ_WRAP) % SQ_PER_THREAD);
    in.br_res = '0;
    in.st_release[t] = '0;
    if (model.rn1_valid && (model.rn1_tid == t)) begin
      in.rn1_sum = '0;
    end
  endfunction

  // Move thread t to the end of this cycle's order
  function automatic void put_last(int t);
    tid_t order[$];
    for (int i = 0; i < NT; i++) begin
      if (in.prio[i] != tid_t'(t)) begin
        order.push_back(in.prio[i]);
      end
    end
    order.push_back(tid_t'(t));
    for (int i = 0; i < NT; i++) begin
      in.prio[i] = order[i];
    end
  endfunction

  // Stop random squashes, limit drops and suspensions, and empty every buffer
  task automatic quiet_start();
    squash_rate    = 0;
    limit_low_rate = 0;
    no_susp        = 1;
    for (int t = 0; t < NT; t++) begin
      rb_buffer[t].delete();
      susp_left[t] = 0;
    end
  endtask

  // Mispredicts on a full LQ drop every load, and every unreleased store
  task automatic full_queue_case();
    int drops;
    $display("INFO: mispredicts older than a full LQ");
    drops = 0;
    for (int t = 0; t < NT; t++) begin
      int unreleased;
      unreleased = (model.sq_tail[t] - model.sq_rel[t] + SQ_WRAP) % SQ_WRAP;
      if ((model.lq_in_use(
              t
          ) != LQ_PER_THREAD) || ((model.sq_in_use(
              t
          ) == SQ_PER_THREAD) && (unreleased == 0))) begin
        continue;
      end
      draw_inputs();
      force_restore(t, LQ_PER_THREAD, unreleased);
      finish_cycle();
      if (model.lq_in_use(t) != 0) begin
        fail($sformatf(
             "thread %0d keeps %0d loads after a restore older than all", t, model.lq_in_use(t)));
      end
      drops++;
    end
    $display("INFO: %0d threads had their full LQ dropped", drops);
    if (drops == 0) begin
      fail("no thread filled its LQ");
    end
  endtask

  // Force a restore of thread t by hand in the next cycle, keeping what a
  // full LQ or SQ allows, or end the cycle without one when the SQ is full
  // and none of it is released
  task automatic restore_next_cycle(input int t, output bit restored);
    draw_inputs();
    restored = !((model.sq_in_use(t) == SQ_PER_THREAD) && (model.sq_tail[t] == model.sq_rel[t]));
    if (restored) begin
      force_restore(t, (model.lq_in_use(t) == LQ_PER_THREAD) ? 1 : 0, (model.sq_in_use(t
                    ) == SQ_PER_THREAD) ? 1 : 0);
    end
    finish_cycle();
  endtask

  // A restored thread last in the order wins its first admissible cycle
  task automatic restore_priority_case();
    int t;
    int wins;
    bit restored;
    $display("INFO: restored thread ahead of the priority order");
    fixed_prio     = 1;
    no_susp        = 1;
    squash_rate    = 0;
    limit_low_rate = 0;
    t              = NT - 1;
    wins           = 0;
    for (int round = 0; round < 20; round++) begin
      run_cycles(10);
      in.cfg.queue_cap = '1;
      restore_next_cycle(t, restored);
      if (!restored) begin
        round--;
        continue;
      end

      // Buffer is empty for a cycle, then the thread should be picked
      run_cycle();
      while (!model.elig[t]) begin
        run_cycle();
      end
      if (model.pick_tid == t) begin
        wins++;
      end else begin
        fail("restored thread did not win its first admissible cycle");
      end
    end
    $display("INFO: restored thread won %0d of 20 rounds from last place", wins);
    fixed_prio     = 0;
    no_susp        = 0;
    squash_rate    = 25;
    limit_low_rate = 20;
  endtask

  // A restored thread whose older branch resolves in its first admissible
  // cycle stays last in that cycle and wins the next admissible one
  task automatic restore_resolving_case();
    int t;
    int held;
    int wins;
    bit restored;
    $display("INFO: restored thread resolving an older branch");
    fixed_prio     = 1;
    no_susp        = 1;
    squash_rate    = 0;
    limit_low_rate = 0;
    t              = NT - 1;
    held           = 0;
    wins           = 0;
    for (int round = 0; round < 20; round++) begin
      run_cycles(10);
      in.cfg.queue_cap = '1;
      restore_next_cycle(t, restored);
      if (!restored) begin
        round--;
        continue;
      end

      // Resolve until the thread is eligible, then stop resolving. A resolving
      // thread stays last even when it is starved.
      do begin
        draw_inputs();
        in.resolving[t] = 1'b1;
        put_last(t);
        finish_cycle();
      end while (!model.elig[t]);
      for (int u = 0; u < NT; u++) begin
        if ((u != t) && model.elig[u] && (model.pick_tid == t)) begin
          fail("restored thread won the pick while resolving");
        end
      end
      if (model.pick_tid == t) begin
        continue;
      end
      held++;
      do begin
        run_cycle();
      end while (!model.elig[t]);
      if (model.pick_tid == t) begin
        wins++;
      end else begin
        fail("restored thread did not win after its resolving cycle");
      end
    end
    $display("INFO: restored thread held back %0d times, then won %0d times", held, wins);
    if (held == 0) begin
      fail("no restored thread was held back for resolving");
    end
    fixed_prio     = 0;
    no_susp        = 0;
    squash_rate    = 25;
    limit_low_rate = 20;
  endtask

  // Two threads hold six INT0 entries each without release while the other
  // two, cut by their INT0 room, ask for the larger reserve. The four free
  // entries cover only the reserves of two, so no raise may be granted, and
  // both threads must keep renaming.
  task automatic raise_contention_case();
    int picks[NT];
    int unsigned waits;
    $display("INFO: raises asked for while two threads hold INT0 at its cap");
    alu0_only    = 1;
    hold_queues  = tmask_t'(3);
    idle_threads = ~tmask_t'(3);
    quiet_start();
    for (int q = 0; q < NQ; q++) begin
      in.cfg.queue_cap[q] = IQ_CNT_W'(6);
    end
    run_cycles(300);
    for (int t = 0; t < 2; t++) begin
      if (model.iq_thread[IQ_INT0][t] != 6) begin
        fail($sformatf("thread %0d holds %0d INT0 entries, not 6", t, model.iq_thread[IQ_INT0][t]));
      end
    end
    idle_threads = '0;
    waits = model.raise_waits;
    for (int t = 0; t < NT; t++) begin
      picks[t] = 0;
    end
    for (int i = 0; i < 300; i++) begin
      run_cycle();
      if (model.admitted) begin
        picks[model.pick_tid]++;
      end
    end
    $display("INFO: picks of threads 2 and 3: %0d and %0d, %0d raises refused", picks[2], picks[3],
             model.raise_waits - waits);
    if ((picks[2] == 0) || (picks[3] == 0)) begin
      fail("a thread asking for a raise stopped renaming");
    end
    if (model.raise_waits == waits) begin
      fail("no raise was refused for want of free entries");
    end
    hold_queues = '0;
    alu0_only   = 0;
    resume_traffic();
  endtask

  // Return the caps to reset and let the queues settle before random traffic
  // resumes
  task automatic resume_traffic();
    for (int q = 0; q < NQ; q++) begin
      in.cfg.queue_cap[q] = IQ_CNT_W'(QUEUE_CAP_RESET);
    end
    run_cycles(300);
    no_susp        = 0;
    squash_rate    = 25;
    limit_low_rate = 20;
  endtask

  // Thread 0 alone buffers four INT1 uops while every cap is one entry, and
  // the set grows to every thread at the end of the drain, in the cycle in
  // which every cap is raised to two. No thread may be picked in the first
  // cycle of the new set. The rooms formed in that cycle carry the new set
  // and caps, so thread 0 takes two INT1 entries in the second, and it never
  // takes more than its cap of any queue.
  task automatic grow_case();
    rb_need_t n;
    int       picks;
    $display("INFO: active set grown from one thread with a group over its cap");
    idle_threads = ~tmask_t'(1);
    quiet_start();
    for (int q = 0; q < NQ; q++) begin
      in.cfg.queue_cap[q] = IQ_CNT_W'(1);
    end
    repartition(tmask_t'(1));
    run_cycles(200);

    // Drain until thread 0 holds nothing and waits for nothing, then put the
    // group at its head
    in.drain   = 1'b1;
    drain_left = 1;
    while (1) begin
      int busy;
      busy = model.rob_used[0] + model.ser_block[0] + walk_left[0];
      for (int q = 0; q < NQ; q++) begin
        busy += model.iq_thread[q][0];
      end
      if (busy == 0) begin
        break;
      end
      run_cycle();
    end
    rb_buffer[0].delete();
    n       = '0;
    n.valid = 1'b1;
    n.steer = STEER_ALU2;
    repeat (RENAME_WIDTH) rb_buffer[0].push_back(n);
    refill_hold[0] = 1;
    cap_thread     = 0;
    cap_count      = '{default: 0};

    // First cycle of the new set and caps, then the second
    in.active      = '1;
    in.drain       = 1'b0;
    drain_left     = 0;
    for (int q = 0; q < NQ; q++) begin
      in.cfg.queue_cap[q] = IQ_CNT_W'(2);
    end
    run_cycle();
    draw_inputs();
    #1;
    if (!pick.valid || (pick.tid != tid_t'(0)) || (pick.count != GRP_CNT_W'(2))) begin
      fail($sformatf(
           "second cycle of the new set picks %0b, thread %0d, %0d uops",
           pick.valid,
           pick.tid,
           pick.count
           ));
    end
    finish_cycle();

    // Keep thread 0 renaming under its caps
    picks = 0;
    for (int i = 0; i < 300; i++) begin
      run_cycle();
      picks += (model.admitted && (model.pick_tid == 0)) ? 1 : 0;
    end
    $display("INFO: thread 0 renamed %0d groups under caps of two entries", picks);
    if (picks == 0) begin
      fail("thread 0 stopped renaming after the set grew");
    end
    cap_thread   = -1;
    idle_threads = '0;
    resume_traffic();
  endtask

  // Put four uops of one kind at the head of a thread
  function automatic void buffer_group(int t, steer_e steer, bit int_dst);
    rb_need_t n;
    n         = '0;
    n.valid   = 1'b1;
    n.steer   = steer;
    n.int_dst = int_dst;
    rb_buffer[t].delete();
    repeat (RENAME_WIDTH) rb_buffer[t].push_back(n);
  endfunction

  // Check this cycle's pick at the ports before the cycle ends
  task automatic expect_pick(bit valid, int count, string when, int t = 0);
    draw_inputs();
    #1;
    if ((pick.valid !== valid) || (valid && ((pick.tid != tid_t'(t)) ||
                                             (int'(pick.count) != count)))) begin
      fail($sformatf(
           "%s: pick %0b, thread %0d, %0d uops, expected %0b, thread %0d, %0d uops",
           when,
           pick.valid,
           pick.tid,
           pick.count,
           valid,
           t,
           count
           ));
    end
    finish_cycle();
  endtask

  // Tell whether INT1 holds entries, or thread 0 holds ROB entries or waits
  function automatic bit int1_busy();
    int held;
    held = model.iq_total(IQ_INT1) + model.rob_used[0];
    return (held + model.ser_block[0] + walk_left[0]) != 0;
  endfunction

  // Every thread is active and idle, and thread 0 holds no entry. Four INT1
  // uops reach its head in the cycle in which every cap drops from the reset
  // value to one entry. The rooms of that cycle were formed with the old caps,
  // so the whole group is picked then. From the next cycle the cap of one
  // entry binds: thread 0 is not picked while it holds entries, then takes
  // one at a time. A write of the same caps later must not hold the pick.
  task automatic cap_case();
    int waited;
    $display("INFO: queue caps lowered under a group the old caps admit");
    idle_threads = '1;
    quiet_start();
    if (in.active != '1) begin
      repartition('1);
    end

    // Wait until INT1 is empty and thread 0 waits for nothing
    waited = 0;
    while (int1_busy()) begin
      run_cycle();
      waited++;
      if (waited > 2000) begin
        fail("INT1 never emptied before the cap write");
        break;
      end
    end

    // Let the raise requests of the other threads run out
    run_cycles(SHORT_HOLD + 2);

    // Lower the caps under the buffered group
    buffer_group(0, STEER_ALU2, 1'b0);
    cap_thread = 0;
    cap_count  = '{default: 0};
    for (int q = 0; q < NQ; q++) begin
      in.cfg.queue_cap[q] = IQ_CNT_W'(1);
    end
    expect_pick(1'b1, RENAME_WIDTH, "first cycle of the lowered caps");
    buffer_group(0, STEER_ALU2, 1'b0);
    expect_pick(1'b0, 0, "second cycle of the lowered caps");

    // Let the next group go one entry at a time
    waited = 0;
    while (rb_buffer[0].size() != 0) begin
      run_cycle();
      if (model.admitted && (model.count[model.pick_tid] != 1)) begin
        fail($sformatf(
             "thread %0d picked with %0d uops under caps of one entry",
             model.pick_tid,
             model.count[model.pick_tid]
             ));
      end
      waited++;
      if (waited > 500) begin
        fail("thread 0 stopped renaming under caps of one entry");
        break;
      end
    end

    // Write the same caps while thread 0 holds no INT1 entry
    waited = 0;
    while (model.iq_thread[IQ_INT1][0] != 0) begin
      run_cycle();
      waited++;
      if (waited > 500) begin
        fail("thread 0 never released its INT1 entry");
        break;
      end
    end
    buffer_group(0, STEER_ALU2, 1'b0);
    for (int q = 0; q < NQ; q++) begin
      in.cfg.queue_cap[q] = IQ_CNT_W'(1);
    end
    expect_pick(1'b1, 1, "write of the same caps");

    cap_thread   = -1;
    idle_threads = '0;
    resume_traffic();
  endtask

  // Write a new value to every cap but INT0's
  function automatic void change_unused_caps();
    for (int q = 0; q < NQ; q++) begin
      int cap;
      if (q == IQ_INT0) begin
        continue;
      end
      do begin
        cap = $urandom_range(1, IQ_SIZE);
      end while (cap == int'(in.cfg.queue_cap[q]));
      in.cfg.queue_cap[q] = IQ_CNT_W'(cap);
    end
  endfunction

  // Write thread 0's INT1 cap and put four INT1 uops at its head, then check
  // how many of them thread 0 takes in this cycle
  task automatic cap_step(int cap, int count, string when);
    in.cfg.queue_cap[IQ_INT1] = IQ_CNT_W'(cap);
    buffer_group(0, STEER_ALU2, 1'b0);
    draw_inputs();
    #1;
    if (count == 0) begin
      if (pick.valid && (pick.tid == tid_t'(0))) begin
        fail($sformatf("%s: thread 0 picked with %0d uops, expected none", when, pick.count));
      end
    end else if (!pick.valid || (pick.tid != tid_t'(0)) || (int'(pick.count) != count)) begin
      fail($sformatf(
           "%s: pick %0b, thread %0d, %0d uops, expected thread 0 with %0d uops",
           when,
           pick.valid,
           pick.tid,
           pick.count,
           count
           ));
    end
    finish_cycle();
  endtask

  // Every thread offers only ALU0 uops, which go to INT0 alone, while the
  // caps of the other queues change every cycle, every two cycles and at
  // gaps of up to 13 cycles. No cycle in which a thread can rename may go
  // without a group. Then thread 0 offers INT1 groups and keeps every entry
  // it takes, while its INT1 cap is lowered, raised, and changed for one
  // cycle. The first cycle in which cfg_i carries a new cap must still admit
  // under the old one, and the second under the new one.
  task automatic cap_write_pick_case();
    int waited;
    $display("INFO: queue caps written in quick succession under groups they do not bind");
    alu0_only = 1;
    quiet_start();
    if (in.active != '1) begin
      repartition('1);
    end
    in.cfg.queue_cap[IQ_INT0] = IQ_CNT_W'(IQ_SIZE);
    run_cycles(SHORT_HOLD + 2);

    // Write the unused caps every cycle, every two cycles, then at random gaps
    write_cycles   = 0;
    write_busy     = 0;
    watch_progress = 1;
    for (int phase = 0; phase < 3; phase++) begin
      for (int i = 0; i < 40; i++) begin
        change_unused_caps();
        run_cycles((phase == 2) ? $urandom_range(3, 13) : phase + 1);
      end
    end
    $display("INFO: %0d cap writes, %0d of them with two or more threads able to rename",
             write_cycles, write_busy);
    if (write_busy == 0) begin
      fail("no cap write met two threads able to rename");
    end

    // Empty thread 0's queues, then keep what it takes
    $display("INFO: INT1 cap of thread 0 lowered, raised and changed for one cycle");
    idle_threads = tmask_t'(1);
    rb_buffer[0].delete();
    for (waited = 0; model.icount(0) != 0; waited++) begin
      if (waited > 2000) begin
        fail("thread 0 never emptied its queues");
        break;
      end
      run_cycle();
    end
    fixed_prio                = 1;
    hold_queues               = tmask_t'(1);
    cap_thread                = 0;
    cap_count                 = '{default: 0};
    in.cfg.queue_cap[IQ_INT1] = IQ_CNT_W'(8);
    run_cycles(2);

    // Step the INT1 cap under thread 0, which goes first in the order
    cap_step(1, RENAME_WIDTH, "write of INT1 cap 1 over 8");
    cap_step(1, 0, "cycle after INT1 cap 1");
    cap_step(6, 0, "write of INT1 cap 6 over 1");
    cap_step(6, 2, "cycle after INT1 cap 6");
    cap_step(8, 0, "write of INT1 cap 8 over 6");
    cap_step(6, 2, "write of INT1 cap 6 over 8");
    cap_step(6, 0, "cycle after INT1 cap 6 over 8");

    watch_progress = 0;
    cap_thread     = -1;
    hold_queues    = '0;
    idle_threads   = '0;
    alu0_only      = 0;
    fixed_prio     = 0;
    resume_traffic();
  endtask

  // Tell whether thread 0 or 1 holds entries or waits, or thread 0 has a
  // full LQ or SQ, which a restore without drops would empty
  function automatic bit pair_busy();
    int held;
    bit blocked;
    held = model.rob_used[0] + model.rob_used[1] + model.iq_total(IQ_INT0) +
        model.iq_total(IQ_INT1);
    blocked = model.ser_block[0] || model.ser_block[1] || (walk_left[0] != 0) || (walk_left[1] != 0);
    blocked = blocked || (model.lq_in_use(0) == LQ_PER_THREAD);
    blocked = blocked || (model.sq_in_use(0) == SQ_PER_THREAD);
    return (held != 0) || blocked;
  endfunction

  // Thread 0 is picked with four ALU uops, and in the next cycle it is
  // restored while thread 1 offers four uops with destinations under an
  // integer limit of two. Without thread 0's promise the limit is four, so
  // thread 1 must be picked with its whole group.
  task automatic squash_reuse_case();
    int unsigned reuses;
    $display("INFO: group at RN1 restored while another thread takes its registers");
    fixed_prio   = 1;
    idle_threads = '1;
    quiet_start();
    reuses = u_dut.squash_rn1_reuse_q;
    for (int round = 0; round < 4; round++) begin
      int waited;

      // Wait until both threads can take a whole group
      waited = 0;
      while (pair_busy()) begin
        run_cycle();
        waited++;
        if (waited > 2000) begin
          fail("threads 0 and 1 never emptied before the restore");
          break;
        end
      end

      // Pick thread 0, then restore it with thread 1 at the limit
      buffer_group(0, STEER_ANY, 1'b1);
      buffer_group(1, STEER_ANY, 1'b1);
      expect_pick(1'b1, RENAME_WIDTH, "pick before the restore");
      draw_inputs();
      force_restore(0, 0, 0);
      in.int_limit[1]            = GRP_CNT_W'(2);
      in.int_limit_unpromised[1] = GRP_CNT_W'(RENAME_WIDTH);
      #1;
      if (!pick.valid || (pick.tid != tid_t'(1)) || (int'(pick.count) != RENAME_WIDTH)) begin
        fail($sformatf(
             "restore cycle picks %0b, thread %0d, %0d uops", pick.valid, pick.tid, pick.count));
      end
      finish_cycle();
      run_cycles(10);
    end
    $display("INFO: %0d restore cycles took the discarded group's registers",
             u_dut.squash_rn1_reuse_q - reuses);
    if (u_dut.squash_rn1_reuse_q == reuses) begin
      fail("no pick used the limits of a discarded group");
    end
    fixed_prio   = 0;
    idle_threads = '0;
    run_cycles(300);
    no_susp        = 0;
    squash_rate    = 25;
    limit_low_rate = 20;
  endtask

  // Run every case and check that each planned case was reached
  task automatic full_sequence();
    // Traffic from the first cycle after reset
    $display("INFO: random traffic, all threads active");
    run_cycles(5000);

    // Full counters: no releases for a while
    $display("INFO: releases held back until every counter fills");
    quiet_release = 1;
    squash_rate   = 0;
    run_cycles(300);
    quiet_release = 0;
    squash_rate   = 25;
    run_cycles(500);

    // Full LQ and SQ: loads and stores held while the queues drain
    $display("INFO: loads and stores held until the LQ and SQ fill");
    hold_lsq    = 1;
    squash_rate = 0;
    run_cycles(400);
    full_queue_case();
    run_cycles(400);
    repartition(tmask_t'(1));
    run_cycles(400);
    hold_lsq    = 0;
    squash_rate = 25;
    run_cycles(500);
    repartition('1);

    restore_priority_case();
    restore_resolving_case();
    if (NT >= 4) begin
      raise_contention_case();
    end
    grow_case();
    cap_case();
    cap_write_pick_case();
    squash_reuse_case();

    // Every active count with random caps
    for (int phase = 0; phase < 24; phase++) begin
      tmask_t target;
      target = tmask_t'($urandom_range(1, (1 << NT) - 1));
      $display("INFO: phase %0d, active threads %b", phase, target);
      repartition(target);
      for (int q = 0; q < NQ; q++) begin
        in.cfg.queue_cap[q] = IQ_CNT_W'($urandom_range(1, IQ_SIZE));
      end
      squash_rate    = $urandom_range(5, 60);
      limit_low_rate = $urandom_range(0, 60);
      run_cycles(RANDOM_CYCLES / 24 / 2);
      // Change the caps in mid-traffic
      for (int q = 0; q < NQ; q++) begin
        in.cfg.queue_cap[q] = IQ_CNT_W'($urandom_range(1, IQ_SIZE));
      end
      run_cycles(RANDOM_CYCLES / 24 / 2);
    end
    repartition('1);

    // Reset in mid-traffic, then traffic from the first cycle after it
    $display("INFO: reset in mid-traffic");
    run_cycles(50);
    do_reset();
    run_cycles(2000);

    $display("INFO: %0d cycles, %0d picks, %0d partial groups, %0d RN1 returns", cycles,
             model.picks, model.partial_groups, model.squash_returns);
    $display("INFO: %0d picks by restore priority ahead of the order", model.restore_overrides);
    $display("INFO: %0d eligible restored threads passed over while resolving",
             model.restore_resolving);
    $display("INFO: %0d squash cycles with a pick beyond the limits the discarded group lowered",
             reuse_counted + u_dut.squash_rn1_reuse_q);
    for (int i = 1; i <= NT; i++) begin
      $display("INFO: %0d cycles with %0d active threads", active_cycles[i], i);
      if (active_cycles[i] == 0) begin
        fail($sformatf("no cycle ran with %0d active threads", i));
      end
    end
    $display("INFO: %0d room checks cut by the queue reserve, %0d full-LQ thread cycles",
             model.reserve_cuts, model.lq_full_cycles);
    $display("INFO: %0d branches held behind a full LQ or SQ, %0d full-queue drops",
             model.branch_held, model.full_drops);
    $display("INFO: %0d thread and queue cycles with a raised reserve, %0d raise grants at a cost",
             model.short_cycles, model.raise_grants);
    $display("INFO: %0d raise requests not met in full for want of free entries",
             model.raise_waits);
    $display("INFO: %0d first cycles of a new active set held back a group", model.new_set_holds);
    $display("INFO: %0d first cycles of new queue caps renamed a group under the old caps",
             new_cap_picks);
    if ((model.restore_overrides == 0) || (model.restore_resolving == 0) ||
        ((reuse_counted + u_dut.squash_rn1_reuse_q) == 0) ||
        (model.squash_returns == 0) ||
        (model.partial_groups == 0) || (model.reserve_cuts == 0) || (model.short_cycles == 0) ||
        (model.raise_grants == 0) || (model.raise_waits == 0) ||
        (model.lq_full_cycles == 0) || (model.branch_held == 0) || (model.full_drops == 0) ||
        (model.new_set_holds == 0) || (new_cap_picks == 0)) begin
      fail("a planned case was never reached");
    end
  endtask

  // +part=cap_lowered or +part=cap_write_pick runs only that case from reset
  initial begin
    int unsigned seed_value;
    string       part;
    if (!$value$plusargs("part=%s", part)) begin
      part = "all";
    end
    seed_value = SEED;
    void'($value$plusargs("seed=%d", seed_value));
    $display("INFO: seed %0d", seed_value);
    void'($urandom(seed_value));
    errors           = 0;
    model            = new();
    rst_n            = 1'b0;
    in               = '{default: '0};
    in.cfg           = '0;
    in.cfg.thread_en = '1;
    in.cfg.window    = WINDOW_W'(WINDOW_RESET);
    for (int q = 0; q < NQ; q++) begin
      in.cfg.queue_cap[q] = IQ_CNT_W'(QUEUE_CAP_RESET);
    end
    in.active      = '1;
    in.drain       = 1'b0;
    in.need        = '0;
    in.int_limit   = '0;
    in.fp_limit    = '0;
    in.prio        = '0;
    in.susp        = '0;
    in.iq_release  = '0;
    in.rob_release = '0;
    in.walk_busy   = '0;
    in.commit      = '0;
    in.st_release  = '0;
    in.st_drain    = '0;
    in.squash      = '0;
    in.restore     = '0;
    in.br_res      = '0;
    in.rn1_sum     = '0;
    squash_rate    = 25;
    limit_low_rate = 20;
    fixed_prio     = 0;
    resolve_rate   = 20;
    no_susp        = 0;
    quiet_release  = 0;
    hold_lsq       = 0;
    alu0_only      = 0;
    hold_queues    = '0;
    idle_threads   = '0;
    watch_progress = 0;
    drain_left     = 0;
    cap_thread     = -1;
    reuse_counted  = 0;
    new_cap_picks  = 0;
    write_cycles   = 0;
    write_busy     = 0;
    for (int i = 0; i <= NT; i++) begin
      active_cycles[i] = 0;
    end
    clear_held();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    if (part == "cap_lowered") begin
      cap_case();
    end else if (part == "cap_write_pick") begin
      cap_write_pick_case();
    end else begin
      full_sequence();
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
