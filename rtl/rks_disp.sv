// Admission, thread pick and steering

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_disp
  import rks_pkg::*;
(
    input  logic                                                           clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the queue caps of the configuration are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                                           cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tmask_t                                                         active_i,
    input  logic                                                           drain_i,
    input  rb_need_t    [ NUM_THREADS-1:0][RENAME_WIDTH-1:0]               rb_need_i,
    input  logic        [ NUM_THREADS-1:0][   GRP_CNT_W-1:0]               int_limit_i,
    input  logic        [ NUM_THREADS-1:0][   GRP_CNT_W-1:0]               fp_limit_i,
    // Only the cover of the register reserve corner reads the free count and
    // occupancy, which synthesis leaves unconnected
    input  logic        [  PREG_CNT_W-1:0]                                 int_free_i,
    input  logic        [ NUM_THREADS-1:0][  PREG_CNT_W-1:0]               int_occ_i,
    input  tid_t        [ NUM_THREADS-1:0]                                 prio_i,
    input  tmask_t                                                         susp_i,
    input  logic        [      NUM_IQ-1:0][ NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_release_i,
    input  logic        [ NUM_THREADS-1:0][   ROB_CNT_W-1:0]               rob_release_i,
    input  tmask_t                                                         walk_busy_i,
    input  commit_t     [COMMIT_WIDTH-1:0]                                 commit_i,
    input  logic        [ NUM_THREADS-1:0][             2:0]               st_release_i,
    input  logic        [ NUM_THREADS-1:0]                                 st_drain_i,
    // Only the thread, kind and LQ and SQ tails of a squash are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  squash_t                                                        squash_i,
    input  restore_t                                                       restore_i,
    input  br_res_t                                                        br_res_i,
    input  rn1_sum_t                                                       rn1_sum_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output pick_t                                                          pick_o,
    output tmask_t                                                         elig_o,
    output logic        [ NUM_THREADS-1:0][    ICOUNT_W-1:0]               icount_o,
    output lq_idx_t     [ NUM_THREADS-1:0]                                 lq_tail_o,
    output sq_idx_t     [ NUM_THREADS-1:0]                                 sq_tail_o,
    output tmask_t                                                         sq_any_o,
    output lsu_squash_t                                                    lsu_squash_o
);

  localparam int unsigned ProgressBound = WINDOW_MAX + 4 * STARVE_LIMIT;
  localparam int unsigned ProgressW = $clog2(ProgressBound + 2);
  localparam int unsigned AvailMax = 2 * RENAME_WIDTH;
  localparam int unsigned AvailW = $clog2(AvailMax + 1);
  localparam int unsigned LeftW = ((ROB_CNT_W > IQ_CNT_W) ? ROB_CNT_W : IQ_CNT_W) + 2;
  localparam int unsigned HoldW = $clog2(SHORT_HOLD + 1);

  typedef logic [RENAME_WIDTH-1:0] room_t;
  typedef logic [GRP_CNT_W-1:0] count_t;
  typedef logic [AvailW-1:0] avail_t;
  typedef logic signed [LeftW-1:0] left_t;
  typedef logic [LQ_IDX_W:0] lq_ptr_t;
  typedef logic [SQ_IDX_W:0] sq_ptr_t;

  // Entries left under a limit, saturated to what two groups can use
  function automatic avail_t avail_of(left_t left);
    if (left <= 0) begin
      return '0;
    end
    if (left >= left_t'(AvailMax)) begin
      return avail_t'(AvailMax);
    end
    return avail_t'(left);
  endfunction

  // Room as a thermometer code after a group takes sub entries
  function automatic room_t room_after(avail_t avail, count_t sub);
    room_t room;
    for (int j = 0; j < RENAME_WIDTH; j++) begin
      room[j] = {1'b0, avail} > ({1'b0, avail_t'(sub)} + (AvailW + 1)'(j));
    end
    return room;
  endfunction

  // Sum the release counts of one thread over the queues as a balanced tree
  function automatic logic [ICOUNT_W-1:0] queue_sum(logic [NUM_IQ-1:0][IQ_CNT_W-1:0] count);
    logic [NUM_IQ-1:0][ICOUNT_W-1:0] level;
    for (int i = 0; i < NUM_IQ; i++) begin
      level[i] = ICOUNT_W'(count[i]);
    end
    for (int step = 1; step < NUM_IQ; step = step * 2) begin
      for (int i = 0; i + step < NUM_IQ; i = i + 2 * step) begin
        level[i] = level[i] + level[i+step];
      end
    end
    return level[0];
  endfunction

  // Sum the release counts of one queue over the threads as a balanced tree
  function automatic logic [IQ_CNT_W-1:0] thread_sum(logic [NUM_THREADS-1:0][IQ_CNT_W-1:0] count);
    logic [NUM_THREADS-1:0][IQ_CNT_W-1:0] level;
    level = count;
    for (int step = 1; step < NUM_THREADS; step = step * 2) begin
      for (int i = 0; i + step < NUM_THREADS; i = i + 2 * step) begin
        level[i] = level[i] + level[i+step];
      end
    end
    return level[0];
  endfunction

  // ROB partition size for an active set
  function automatic int unsigned part_size(tmask_t active);
    logic [TCNT_W-1:0] count;
    count = thread_count(active);
    if (count <= TCNT_W'(1)) begin
      return ROB_SIZE;
    end
    if (count == TCNT_W'(2)) begin
      return ROB_SIZE / 2;
    end
    return ROB_SIZE / 4;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic        [NUM_THREADS-1:0][   ROB_CNT_W-1:0]               rob_used_q;
  logic        [NUM_THREADS-1:0][   ROB_CNT_W-1:0]               rob_used_d;
  logic        [     NUM_IQ-1:0][ NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_thread_q;
  logic        [     NUM_IQ-1:0][ NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_thread_d;
  logic        [     NUM_IQ-1:0][    IQ_CNT_W-1:0]               iq_total_q;
  logic        [     NUM_IQ-1:0][    IQ_CNT_W-1:0]               iq_total_d;
  logic        [NUM_THREADS-1:0][    ICOUNT_W-1:0]               icount_q;
  logic        [NUM_THREADS-1:0][    ICOUNT_W-1:0]               icount_d;

  lq_ptr_t     [NUM_THREADS-1:0]                                 lq_head_q;
  lq_ptr_t     [NUM_THREADS-1:0]                                 lq_head_d;
  lq_ptr_t     [NUM_THREADS-1:0]                                 lq_tail_q;
  lq_ptr_t     [NUM_THREADS-1:0]                                 lq_tail_d;
  sq_ptr_t     [NUM_THREADS-1:0]                                 sq_head_q;
  sq_ptr_t     [NUM_THREADS-1:0]                                 sq_head_d;
  sq_ptr_t     [NUM_THREADS-1:0]                                 sq_rel_q;
  sq_ptr_t     [NUM_THREADS-1:0]                                 sq_rel_d;
  sq_ptr_t     [NUM_THREADS-1:0]                                 sq_tail_q;
  sq_ptr_t     [NUM_THREADS-1:0]                                 sq_tail_d;

  room_t       [NUM_THREADS-1:0]                                 rob_room_q;
  room_t       [NUM_THREADS-1:0]                                 rob_room_d;
  room_t       [NUM_THREADS-1:0][      NUM_IQ-1:0]               iq_room_q;
  room_t       [NUM_THREADS-1:0][      NUM_IQ-1:0]               iq_room_d;
  room_t       [NUM_THREADS-1:0]                                 lq_room_q;
  room_t       [NUM_THREADS-1:0]                                 lq_room_d;
  room_t       [NUM_THREADS-1:0]                                 sq_room_q;
  room_t       [NUM_THREADS-1:0]                                 sq_room_d;
  logic                                                          int1_first_q;
  logic                                                          int1_first_d;

  tmask_t                                                        ser_block_q;
  tmask_t                                                        ser_block_d;
  tmask_t                                                        restore_wait_q;
  tmask_t                                                        restore_wait_d;
  logic        [NUM_THREADS-1:0][      NUM_IQ-1:0][   HoldW-1:0] short_q;
  logic        [NUM_THREADS-1:0][      NUM_IQ-1:0][   HoldW-1:0] short_d;

  // Copy of the group now at RN1
  logic                                                          rn1_valid_q;
  tid_t                                                          rn1_tid_q;
  count_t                                                        rn1_count_q;
  count_t      [     NUM_IQ-1:0]                                 rn1_iq_q;
  count_t                                                        rn1_queued_q;
  count_t                                                        rn1_loads_q;
  count_t                                                        rn1_stores_q;

  lsu_squash_t                                                   lsu_squash_q;
  lsu_squash_t                                                   lsu_squash_d;

  // ---------------------------------------------------------------------------
  // Per-thread admission of the head group
  // ---------------------------------------------------------------------------
  room_t       [NUM_THREADS-1:0]                                 grp_fit;
  count_t      [NUM_THREADS-1:0]                                 grp_count;
  count_t      [NUM_THREADS-1:0]                                 grp_int;
  count_t      [NUM_THREADS-1:0]                                 grp_fp;
  count_t      [NUM_THREADS-1:0][      NUM_IQ-1:0]               grp_iq;
  count_t      [NUM_THREADS-1:0]                                 grp_queued;
  count_t      [NUM_THREADS-1:0]                                 grp_loads;
  count_t      [NUM_THREADS-1:0]                                 grp_stores;
  tmask_t                                                        grp_serialize;
  logic        [NUM_THREADS-1:0][      NUM_IQ-1:0]               grp_short;
  port_e       [NUM_THREADS-1:0][RENAME_WIDTH-1:0]               grp_port;
  tmask_t                                                        squash_thread;
  tmask_t                                                        ready;
  tmask_t                                                        elig;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_admit
    rks_disp_admit u_admit (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .need_i      (rb_need_i[t]),
        .rob_room_i  (rob_room_q[t]),
        .int_limit_i (int_limit_i[t]),
        .fp_limit_i  (fp_limit_i[t]),
        .iq_room_i   (iq_room_q[t]),
        .lq_room_i   (lq_room_q[t]),
        .sq_room_i   (sq_room_q[t]),
        .int1_first_i(int1_first_q),
        .fit_o       (grp_fit[t]),
        .count_o     (grp_count[t]),
        .int_regs_o  (grp_int[t]),
        .fp_regs_o   (grp_fp[t]),
        .iq_count_o  (grp_iq[t]),
        .queued_o    (grp_queued[t]),
        .loads_o     (grp_loads[t]),
        .stores_o    (grp_stores[t]),
        .serialize_o (grp_serialize[t]),
        .short_o     (grp_short[t]),
        .port_o      (grp_port[t])
    );

    // Leave out the thread of the squash broadcast, a flop of rks_rob, so that
    // its discarded pick costs the other threads no rename cycle
    assign squash_thread[t] = squash_i.valid && (squash_i.tid == tid_t'(t));
    assign ready[t] = active_i[t] && !drain_i && !walk_busy_i[t] && !ser_block_q[t] &&
                      !squash_thread[t] && grp_fit[t][0];
    assign elig[t] = ready[t] && !susp_i[t];
  end

  assign elig_o = elig;

  // ---------------------------------------------------------------------------
  // Thread pick
  // ---------------------------------------------------------------------------
  // A thread restored from a checkpoint goes ahead of the priority order once.
  // The order is decoded from flops into a matrix, so that the pick is one
  // AND-OR level after the admission of the first slot.
  logic   [NUM_THREADS-1:0][      TID_W-1:0] order_pos;
  logic   [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead;
  tmask_t                                    pick_hot;
  logic                                      pick_any;
  tid_t                                      pick_tid;
  count_t                                    pick_count;
  count_t [     NUM_IQ-1:0]                  pick_iq;
  count_t                                    pick_queued;
  count_t                                    pick_loads;
  count_t                                    pick_stores;

  always_comb begin
    order_pos = '0;
    for (int i = 0; i < NUM_THREADS; i++) begin
      order_pos[prio_i[i]] = TID_W'(i);
    end
    for (int u = 0; u < NUM_THREADS; u++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (restore_wait_q[u] != restore_wait_q[t]) begin
          ahead[u][t] = restore_wait_q[u];
        end else begin
          ahead[u][t] = order_pos[u] < order_pos[t];
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic beaten;
      beaten = 1'b0;
      for (int u = 0; u < NUM_THREADS; u++) begin
        beaten = beaten || ((u != t) && elig[u] && ahead[u][t]);
      end
      pick_hot[t] = elig[t] && !beaten;
    end
    pick_any = |elig;
  end

  always_comb begin
    pick_tid    = '0;
    pick_count  = '0;
    pick_iq     = '0;
    pick_queued = '0;
    pick_loads  = '0;
    pick_stores = '0;
    pick_o      = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (pick_hot[t]) begin
        pick_tid        = pick_tid | tid_t'(t);
        pick_count      = pick_count | grp_count[t];
        pick_iq         = pick_iq | grp_iq[t];
        pick_queued     = pick_queued | grp_queued[t];
        pick_loads      = pick_loads | grp_loads[t];
        pick_stores     = pick_stores | grp_stores[t];
        pick_o.int_regs = pick_o.int_regs | grp_int[t];
        pick_o.fp_regs  = pick_o.fp_regs | grp_fp[t];
        for (int k = 0; k < RENAME_WIDTH; k++) begin
          pick_o.port[k] = port_e'(pick_o.port[k] | grp_port[t][k]);
        end
      end
    end
    pick_o.valid = pick_any;
    pick_o.tid   = pick_tid;
    pick_o.count = pick_count;
  end

  // A group at RN1 of a squashed thread is ignored and returns its reservations
  logic rn1_return;

  assign rn1_return = rn1_valid_q && squash_i.valid && (squash_i.tid == rn1_tid_q);

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // Counts after the cycle's releases and returns, before this cycle's pick
  logic [NUM_THREADS-1:0][  ROB_CNT_W-1:0]               rob_base;
  logic [     NUM_IQ-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_base;
  logic [     NUM_IQ-1:0][   IQ_CNT_W-1:0]               total_base;
  logic [NUM_THREADS-1:0][   ICOUNT_W-1:0]               icount_base;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic                               mine_return;
      logic [   NUM_IQ-1:0][IQ_CNT_W-1:0] released;
      logic [ROB_CNT_W-1:0]               rob_returned;
      logic [ ICOUNT_W-1:0]               ic_returned;
      mine_return  = rn1_return && (rn1_tid_q == tid_t'(t));
      rob_returned = mine_return ? ROB_CNT_W'(rn1_count_q) : '0;
      ic_returned  = mine_return ? ICOUNT_W'(rn1_queued_q) : '0;
      for (int q = 0; q < NUM_IQ; q++) begin
        released[q] = iq_release_i[q][t];
        iq_base[q][t] = iq_thread_q[q][t] - (iq_release_i[q][t] +
                                             (mine_return ? IQ_CNT_W'(rn1_iq_q[q]) : '0));
      end
      rob_base[t]    = rob_used_q[t] - (rob_release_i[t] + rob_returned);
      icount_base[t] = icount_q[t] - (queue_sum(released) + ic_returned);
    end
    for (int q = 0; q < NUM_IQ; q++) begin
      total_base[q] = iq_total_q[q] -
          (thread_sum(iq_release_i[q]) + (rn1_return ? IQ_CNT_W'(rn1_iq_q[q]) : '0));
    end
  end

  // Add the pick
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_used_d[t] = rob_base[t] + (pick_hot[t] ? ROB_CNT_W'(grp_count[t]) : '0);
      icount_d[t]   = icount_base[t] + (pick_hot[t] ? ICOUNT_W'(grp_queued[t]) : '0);
      for (int q = 0; q < NUM_IQ; q++) begin
        iq_thread_d[q][t] = iq_base[q][t] + (pick_hot[t] ? IQ_CNT_W'(grp_iq[t][q]) : '0);
      end
    end
    for (int q = 0; q < NUM_IQ; q++) begin
      iq_total_d[q] = total_base[q] + IQ_CNT_W'(pick_iq[q]);
    end
  end

  // LQ and SQ pointers. A mispredict restores index-only tails, and the wrap
  // bit is rebuilt from the current tail: the drop is the index distance back
  // from the tail, and a distance of zero on a full queue drops every entry,
  // because admission never places a branch behind a full LQ or SQ.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      lq_ptr_t loads_retired;
      lq_idx_t lq_mark;
      sq_idx_t sq_mark;
      lq_idx_t lq_cut;
      sq_idx_t sq_cut;
      lq_ptr_t lq_in_use;
      sq_ptr_t sq_in_use;
      loads_retired = '0;
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        if (commit_i[k].valid && commit_i[k].load && !commit_i[k].trap &&
            (commit_i[k].tid == tid_t'(t))) begin
          loads_retired = loads_retired + 1'b1;
        end
      end
      lq_head_d[t] = lq_head_q[t] + loads_retired;
      sq_head_d[t] = sq_head_q[t] + sq_ptr_t'(st_drain_i[t]);
      sq_rel_d[t]  = sq_rel_q[t] + sq_ptr_t'(st_release_i[t]);

      lq_mark      = (squash_i.kind == SQ_RESTORE) ? restore_i.lq_tail : br_res_i.lq_tail;
      sq_mark      = (squash_i.kind == SQ_RESTORE) ? restore_i.sq_tail : br_res_i.sq_tail;
      lq_cut       = lq_idx_t'(lq_tail_q[t]) - lq_mark;
      sq_cut       = sq_idx_t'(sq_tail_q[t]) - sq_mark;
      lq_in_use    = lq_tail_q[t] - lq_head_q[t];
      sq_in_use    = sq_tail_q[t] - sq_head_q[t];

      lq_tail_d[t] = lq_tail_q[t];
      sq_tail_d[t] = sq_tail_q[t];
      if (squash_thread[t]) begin
        if (squash_i.kind == SQ_TRAP) begin
          lq_tail_d[t] = lq_head_d[t];
          sq_tail_d[t] = sq_rel_d[t];
        end else begin
          lq_tail_d[t] = lq_tail_q[t] - {lq_in_use[LQ_IDX_W] && (lq_cut == '0), lq_cut};
          sq_tail_d[t] = sq_tail_q[t] - {sq_in_use[SQ_IDX_W] && (sq_cut == '0), sq_cut};
        end
      end else if (rn1_sum_i.valid && (rn1_sum_i.tid == tid_t'(t))) begin
        lq_tail_d[t] = lq_tail_q[t] + lq_ptr_t'(rn1_sum_i.loads);
        sq_tail_d[t] = sq_tail_q[t] + sq_ptr_t'(rn1_sum_i.stores);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rooms for the next cycle's admission
  // ---------------------------------------------------------------------------
  // Every room is formed from what is known before the pick, minus what the
  // pick takes, so the pick only reaches a small subtract ahead of the flops.
  left_t part_limit;
  logic  capped;

  always_comb begin
    capped     = thread_count(active_i) >= TCNT_W'(2);
    // Keep one entry of each partition free so that the entry after a
    // mispredicting branch is never the head, which the squash encodes
    part_limit = left_t'(part_size(active_i) - 1);
  end

  // ROB, LQ and SQ
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      lq_ptr_t lq_used;
      sq_ptr_t sq_used;
      lq_used = lq_tail_d[t] - lq_head_d[t];
      sq_used = sq_tail_d[t] - sq_head_d[t];
      rob_room_d[t] =
          room_after(avail_of(part_limit - left_t'(rob_base[t])), pick_hot[t] ? grp_count[t] : '0);
      lq_room_d[t] = room_after(avail_of(left_t'(LQ_PER_THREAD) - left_t'(lq_used)),
                                pick_hot[t] ? grp_loads[t] : '0);
      sq_room_d[t] = room_after(avail_of(left_t'(SQ_PER_THREAD) - left_t'(sq_used)),
                                pick_hot[t] ? grp_stores[t] : '0);
    end
  end

  // Issue queues: the per-thread cap, and the entry reserve of the other
  // active threads. A group of thread t may take k entries of queue q only if
  // free - k >= sum over other active threads u of max(0, reserve[u] -
  // held[u]). With deficit[u] = max(0, reserve[u] - held[u]) and
  // spare = free - sum of every deficit, the room of t is spare + deficit[t].
  // A pick of p taking a entries lowers the room of p by a and that of every
  // other thread by max(0, a - deficit[p]).
  localparam int unsigned RaiseMax = QUEUE_RESERVE_SHORT - QUEUE_RESERVE;
  localparam int unsigned RaiseW = $clog2(RaiseMax + 2);

  typedef logic [$clog2(QUEUE_RESERVE_SHORT + 1)-1:0] deficit_t;
  typedef logic [RaiseW-1:0] raise_t;

  raise_t   [NUM_THREADS-1:0][NUM_IQ-1:0] raise_q;
  raise_t   [NUM_THREADS-1:0][NUM_IQ-1:0] raise_d;
  tmask_t                                 raise_keep;
  tmask_t                                 raise_renew;
  deficit_t [NUM_THREADS-1:0][NUM_IQ-1:0] reserve;
  deficit_t [NUM_THREADS-1:0][NUM_IQ-1:0] deficit;
  count_t   [NUM_THREADS-1:0][NUM_IQ-1:0] beyond;
  count_t   [     NUM_IQ-1:0]             pick_beyond;
  left_t    [     NUM_IQ-1:0]             spare;
  tmask_t   [     NUM_IQ-1:0]             raise_ask;
  raise_t   [NUM_THREADS-1:0][NUM_IQ-1:0] raise_need;
  tmask_t   [     NUM_IQ-1:0]             raise_cand;
  left_t    [     NUM_IQ-1:0]             raise_cost;

  // A thread whose head group was cut by its room in a queue asks for a
  // larger reserve of that queue for the next SHORT_HOLD cycles. While the
  // thread cannot rename (squash cycle, walk or serializing uop) a cut does
  // not renew the request and nothing is granted, so a raise runs out within
  // SHORT_HOLD cycles. It is kept that long, because a thread behind a short
  // block needs its entries when it resumes. Suspension and a drain end it.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      raise_keep[t]  = active_i[t] && !drain_i && !susp_i[t];
      raise_renew[t] = raise_keep[t] && !walk_busy_i[t] && !ser_block_q[t] && !squash_thread[t];
      for (int q = 0; q < NUM_IQ; q++) begin
        short_d[t][q] = '0;
        if (raise_renew[t] && grp_short[t][q]) begin
          short_d[t][q] = HoldW'(SHORT_HOLD);
        end else if (raise_keep[t] && (short_q[t][q] != '0)) begin
          short_d[t][q] = short_q[t][q] - 1'b1;
        end
        reserve[t][q] = deficit_t'(QUEUE_RESERVE);
        if (!susp_i[t]) begin
          reserve[t][q] = deficit_t'(QUEUE_RESERVE) + deficit_t'(raise_q[t][q]);
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int q = 0; q < NUM_IQ; q++) begin
        deficit[t][q] = '0;
        if (active_i[t] && (iq_base[q][t] < IQ_CNT_W'(reserve[t][q]))) begin
          deficit[t][q] = deficit_t'(IQ_CNT_W'(reserve[t][q]) - iq_base[q][t]);
        end
        beyond[t][q] = '0;
        if (grp_iq[t][q] > count_t'(deficit[t][q])) begin
          beyond[t][q] = grp_iq[t][q] - count_t'(deficit[t][q]);
        end
      end
    end
    pick_beyond = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (pick_hot[t]) begin
        pick_beyond = pick_beyond | beyond[t];
      end
    end
  end

  // Grant raises like admissions. The steps of a raise that the thread's own
  // entries already cover cost nothing and are granted to every asking
  // thread. The other steps go to one asking thread per queue, the first in
  // pick order, as far as the free entries left after this cycle's pick
  // cover them beyond every deficit. Their cost is taken from the count
  // before the pick, which can only overstate it.
  always_comb begin
    for (int q = 0; q < NUM_IQ; q++) begin
      logic  [NUM_THREADS-1:0][IQ_CNT_W-1:0] owed;
      left_t                                 cand_need;
      for (int t = 0; t < NUM_THREADS; t++) begin
        owed[t] = IQ_CNT_W'(deficit[t][q]);
        raise_ask[q][t] = raise_renew[t] && (short_q[t][q] != '0) &&
                          (raise_q[t][q] != raise_t'(RaiseMax));
        raise_need[t][q] = '0;
        if (iq_base[q][t] < IQ_CNT_W'(reserve[t][q])) begin
          raise_need[t][q] = raise_t'(RaiseMax) - raise_q[t][q];
        end else if (iq_base[q][t] < IQ_CNT_W'(QUEUE_RESERVE_SHORT)) begin
          raise_need[t][q] = raise_t'(IQ_CNT_W'(QUEUE_RESERVE_SHORT) - iq_base[q][t]);
        end
      end
      spare[q]  = left_t'(IQ_SIZE) - left_t'(total_base[q]) - left_t'(thread_sum(owed));
      cand_need = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic beaten;
        beaten = 1'b0;
        for (int u = 0; u < NUM_THREADS; u++) begin
          beaten = beaten || ((u != t) && raise_ask[q][u] && (raise_need[u][q] != '0) &&
                              ahead[u][t]);
        end
        raise_cand[q][t] = raise_ask[q][t] && (raise_need[t][q] != '0) && !beaten;
        if (raise_cand[q][t]) begin
          cand_need = left_t'(raise_need[t][q]);
        end
      end

      // Form the cost for every count the pick can take beyond its deficit,
      // so that the late pick only selects one
      raise_cost[q] = '0;
      for (int b = 0; b <= RENAME_WIDTH; b++) begin
        left_t after;
        after = spare[q] - left_t'(b);
        if ((int'(pick_beyond[q]) == b) && (after > 0)) begin
          raise_cost[q] = (after < cand_need) ? after : cand_need;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int q = 0; q < NUM_IQ; q++) begin
        raise_d[t][q] = raise_q[t][q];
        if (short_d[t][q] == '0) begin
          raise_d[t][q] = '0;
        end else if (raise_ask[q][t]) begin
          raise_d[t][q] = raise_t'(RaiseMax) - raise_need[t][q];
          if (raise_cand[q][t]) begin
            raise_d[t][q] = raise_d[t][q] + raise_t'(raise_cost[q]);
          end
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_IQ; q++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        count_t sub;
        left_t  avail;
        room_t  shared_room;
        room_t  cap_room;
        avail_t cap_avail;
        sub = pick_hot[t] ? grp_iq[t][q] : pick_beyond[q];
        avail = spare[q] + left_t'(deficit[t][q]);

        // Take the cost of another thread's raise from this room, formed for
        // every cost and selected last
        shared_room = room_after(avail_of(avail), sub);
        for (int c = 1; c <= RaiseMax; c++) begin
          if (!raise_cand[q][t] && (raise_cost[q] == left_t'(c))) begin
            shared_room = room_after(avail_of(avail - left_t'(c)), sub);
          end
        end
        cap_avail = capped ? avail_of(left_t'(cfg_i.queue_cap[q]) - left_t'(iq_base[q][t])) :
            avail_t'(AvailMax);
        cap_room = room_after(cap_avail, pick_hot[t] ? grp_iq[t][q] : '0);
        iq_room_d[t][q] = shared_room & cap_room;
      end
    end

    // Send plain ALU uops to INT1 first while it holds fewer per port
    int1_first_d = ({1'b0, iq_total_d[IQ_INT1]} << 1) < {1'b0, iq_total_d[IQ_INT0]};
  end

  // ---------------------------------------------------------------------------
  // Serialization, restore priority and LSU squash
  // ---------------------------------------------------------------------------
  always_comb begin
    ser_block_d    = ser_block_q;
    restore_wait_d = restore_wait_q & active_i;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (commit_i[k].valid && commit_i[k].serialize && !commit_i[k].trap) begin
        ser_block_d[commit_i[k].tid] = 1'b0;
      end
    end
    if (squash_i.valid) begin
      ser_block_d[squash_i.tid]    = 1'b0;
      restore_wait_d[squash_i.tid] = 1'b0;
    end
    if (pick_any) begin
      restore_wait_d[pick_tid] = 1'b0;
      if (grp_serialize[pick_tid]) begin
        ser_block_d[pick_tid] = 1'b1;
      end
    end
    if (restore_i.valid) begin
      restore_wait_d[restore_i.tid] = 1'b1;
    end
  end

  always_comb begin
    lsu_squash_d         = '0;
    lsu_squash_d.valid   = squash_i.valid;
    lsu_squash_d.tid     = squash_i.tid;
    lsu_squash_d.lq_tail = lq_idx_t'(lq_tail_d[squash_i.tid]);
    lsu_squash_d.lq_none = lq_tail_d[squash_i.tid] == lq_tail_q[squash_i.tid];
    lsu_squash_d.sq_tail = sq_idx_t'(sq_tail_d[squash_i.tid]);
    lsu_squash_d.sq_none = sq_tail_d[squash_i.tid] == sq_tail_q[squash_i.tid];
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // The rooms reset to zero, which costs nothing because the rename buffers
  // are empty in the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_used_q     <= '0;
      iq_thread_q    <= '0;
      iq_total_q     <= '0;
      icount_q       <= '0;
      lq_head_q      <= '0;
      lq_tail_q      <= '0;
      sq_head_q      <= '0;
      sq_rel_q       <= '0;
      sq_tail_q      <= '0;
      rob_room_q     <= '0;
      iq_room_q      <= '0;
      lq_room_q      <= '0;
      sq_room_q      <= '0;
      int1_first_q   <= 1'b0;
      ser_block_q    <= '0;
      restore_wait_q <= '0;
      short_q        <= '0;
      raise_q        <= '0;
      rn1_valid_q    <= 1'b0;
      rn1_tid_q      <= '0;
      rn1_count_q    <= '0;
      rn1_iq_q       <= '0;
      rn1_queued_q   <= '0;
      rn1_loads_q    <= '0;
      rn1_stores_q   <= '0;
      lsu_squash_q   <= '0;
    end else begin
      rob_used_q     <= rob_used_d;
      iq_thread_q    <= iq_thread_d;
      iq_total_q     <= iq_total_d;
      icount_q       <= icount_d;
      lq_head_q      <= lq_head_d;
      lq_tail_q      <= lq_tail_d;
      sq_head_q      <= sq_head_d;
      sq_rel_q       <= sq_rel_d;
      sq_tail_q      <= sq_tail_d;
      rob_room_q     <= rob_room_d;
      iq_room_q      <= iq_room_d;
      lq_room_q      <= lq_room_d;
      sq_room_q      <= sq_room_d;
      int1_first_q   <= int1_first_d;
      ser_block_q    <= ser_block_d;
      restore_wait_q <= restore_wait_d;
      short_q        <= short_d;
      raise_q        <= raise_d;
      rn1_valid_q    <= pick_any;
      rn1_tid_q      <= pick_tid;
      rn1_count_q    <= pick_count;
      rn1_iq_q       <= pick_iq;
      rn1_queued_q   <= pick_queued;
      rn1_loads_q    <= pick_loads;
      rn1_stores_q   <= pick_stores;
      lsu_squash_q   <= lsu_squash_d;
    end
  end

  assign icount_o     = icount_q;
  assign lsu_squash_o = lsu_squash_q;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      lq_tail_o[t] = lq_idx_t'(lq_tail_q[t]);
      sq_tail_o[t] = sq_idx_t'(sq_tail_q[t]);
      sq_any_o[t]  = sq_tail_q[t] != sq_head_q[t];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Flag counters that would wrap
  logic count_wrap;
  logic pointer_wrap;
  logic reserve_kept;

  always_comb begin
    count_wrap   = 1'b0;
    pointer_wrap = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int signed rob_next;
      int signed ic_next;
      int signed sq_unreleased;
      int signed sq_released;
      int signed lq_held;
      rob_next = int'(rob_used_q[t]) - int'(rob_release_i[t]);
      ic_next  = int'(icount_q[t]);
      if (pick_hot[t]) begin
        rob_next = rob_next + int'(grp_count[t]);
      end
      if (rn1_return && (rn1_tid_q == tid_t'(t))) begin
        rob_next = rob_next - int'(rn1_count_q);
      end
      count_wrap = count_wrap || (rob_next < 0) || (rob_next > ROB_SIZE);
      for (int q = 0; q < NUM_IQ; q++) begin
        int signed thread_next;
        thread_next = int'(iq_thread_q[q][t]) - int'(iq_release_i[q][t]);
        ic_next     = ic_next - int'(iq_release_i[q][t]);
        if (rn1_return && (rn1_tid_q == tid_t'(t))) begin
          thread_next = thread_next - int'(rn1_iq_q[q]);
          ic_next     = ic_next - int'(rn1_iq_q[q]);
        end
        count_wrap = count_wrap || (thread_next < 0);
      end
      count_wrap = count_wrap || (ic_next < 0);

      // Pointers stay within one queue length, and releases and drains
      // stay within what the thread holds
      lq_held = int'(lq_ptr_t'(lq_tail_q[t] - lq_head_q[t]));
      sq_unreleased = int'(sq_ptr_t'(sq_tail_q[t] - sq_rel_q[t]));
      sq_released = int'(sq_ptr_t'(sq_rel_q[t] - sq_head_q[t]));
      pointer_wrap  = pointer_wrap || (lq_held > LQ_PER_THREAD) ||
                      (sq_unreleased + sq_released > SQ_PER_THREAD) ||
                      (int'(st_release_i[t]) > sq_unreleased) ||
                      (int'(st_drain_i[t]) > sq_released + int'(st_release_i[t])) ||
                      (int'(lq_ptr_t'(lq_head_d[t] - lq_head_q[t])) > lq_held);
    end
    for (int q = 0; q < NUM_IQ; q++) begin
      count_wrap = count_wrap || (iq_total_q[q] > IQ_CNT_W'(IQ_SIZE));
    end
  end

  // A raise stays within the larger reserve and lasts only while it is asked for
  logic raise_ok;

  always_comb begin
    raise_ok = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int q = 0; q < NUM_IQ; q++) begin
        raise_ok = raise_ok && (raise_q[t][q] <= raise_t'(RaiseMax)) &&
                   ((raise_q[t][q] == '0) || (short_q[t][q] != '0));
      end
    end
  end

  // Free entries cover the reserve deficits of every active thread, raised
  // reserves included
  always_comb begin
    reserve_kept = 1'b1;
    for (int q = 0; q < NUM_IQ; q++) begin
      int signed owed;
      owed = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        int signed kept;
        kept = QUEUE_RESERVE + (susp_i[t] ? 0 : int'(raise_q[t][q]));
        if (active_i[t] && (int'(iq_thread_q[q][t]) < kept)) begin
          owed = owed + kept - int'(iq_thread_q[q][t]);
        end
      end
      reserve_kept = reserve_kept && (owed <= int'(IQ_SIZE) - int'(iq_total_q[q]));
    end
  end

  `RKS_ASSERT_INV(a_counter_range, !count_wrap)
  `RKS_ASSERT_INV(a_pointer_range, !pointer_wrap)
  `RKS_ASSERT_INV(a_pick_onehot,
                  ((pick_hot & (pick_hot - 1'b1)) == '0) && (pick_any == (pick_hot != '0)))
  `RKS_ASSERT(a_pick_eligible, pick_o.valid |-> elig[pick_o.tid])
  `RKS_ASSERT(a_pick_not_suspended, pick_o.valid |-> !susp_i[pick_o.tid])
  `RKS_ASSERT(a_pick_not_squashed,
              (pick_o.valid && squash_i.valid) |-> (pick_o.tid != squash_i.tid))
  `RKS_ASSERT(
      a_pick_count,
      pick_o.valid |-> (pick_o.count != '0) && rb_need_i[pick_o.tid][pick_o.count-1'b1].valid)
  `RKS_ASSERT_INV(a_raise_held, raise_ok)
  `RKS_ASSERT(a_queue_reserve, ($stable(active_i) && $past($stable(active_i)) && $past
                               (reserve_kept)) |-> reserve_kept)
  `RKS_ASSERT(
      a_rn1_summary,
      (rn1_sum_i.valid && !rn1_return) |-> rn1_valid_q && (rn1_sum_i.tid == rn1_tid_q) && (rn1_sum_i.loads == rn1_loads_q) && (rn1_sum_i.stores == rn1_stores_q))
  `RKS_ASSERT(
      a_restore_kind,
      (squash_i.valid && (squash_i.kind == SQ_RESTORE)) |-> restore_i.valid && (restore_i.tid == squash_i.tid))
  `RKS_ASSERT(
      a_walk_kind,
      (squash_i.valid && (squash_i.kind == SQ_WALK)) |-> br_res_i.valid && (br_res_i.tid == squash_i.tid))

  // Bound the wait of a thread whose own needs are met
  logic [NUM_THREADS-1:0][ProgressW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!ready[t] || pick_hot[t]) begin
          wait_q[t] <= '0;
        end else if (wait_q[t] <= ProgressW'(ProgressBound)) begin
          wait_q[t] <= wait_q[t] + 1'b1;
        end
      end
    end
  end

  // Find a group of four integer destinations admitted with the free count,
  // less the registers popped by the group at RN1, exactly four above the
  // reserves of the other active threads
  logic [GRP_CNT_W-1:0] rn1_int_q;
  logic                 reserve_four;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rn1_int_q <= '0;
    end else begin
      rn1_int_q <= pick_any ? pick_o.int_regs : '0;
    end
  end

  always_comb begin
    int signed free_now;
    int signed owed;
    free_now = int'(int_free_i);
    if (rn1_valid_q && !rn1_return) begin
      free_now = free_now - int'(rn1_int_q);
    end
    owed = 0;
    for (int u = 0; u < NUM_THREADS; u++) begin
      int signed held;
      held = int'(int_occ_i[u]);
      if (rn1_valid_q && !rn1_return && (rn1_tid_q == tid_t'(u))) begin
        held = held + int'(rn1_int_q);
      end
      if (active_i[u] && (tid_t'(u) != pick_tid) && (held < RESERVE_REGS)) begin
        owed = owed + RESERVE_REGS - held;
      end
    end
    reserve_four = pick_o.valid && (pick_o.int_regs == GRP_CNT_W'(RENAME_WIDTH)) &&
                   (free_now - RENAME_WIDTH == owed);
  end

  `RKS_COVER(c_corner_reserve_four, reserve_four)

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_progress
    `RKS_ASSERT_INV(a_progress, wait_q[t] <= ProgressW'(ProgressBound))
  end
`endif

endmodule
