// Admission, thread pick and steering

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_disp
  import rks_pkg::*;
  import rks_disp_pkg::*;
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
    input  logic        [ NUM_THREADS-1:0][   GRP_CNT_W-1:0]               int_limit_unpromised_i,
    input  logic        [ NUM_THREADS-1:0][   GRP_CNT_W-1:0]               fp_limit_unpromised_i,
    // Only the cover of the register reserve corner reads the free count and
    // occupancy, which synthesis leaves unconnected
    input  logic        [  PREG_CNT_W-1:0]                                 int_free_i,
    input  logic        [ NUM_THREADS-1:0][  PREG_CNT_W-1:0]               int_occ_i,
    input  tid_t        [ NUM_THREADS-1:0]                                 prio_i,
    input  tmask_t                                                         resolving_i,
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
    input  tmask_t                                                         squash_thread_i,
    input  restore_t                                                       restore_i,
    input  br_res_t                                                        br_res_i,
    input  rn1_sum_t                                                       rn1_sum_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output pick_t                                                          pick_o,
    output tmask_t                                                         pick_thread_o,
    output tmask_t                                                         elig_o,
    output logic        [ NUM_THREADS-1:0][    ICOUNT_W-1:0]               icount_o,
    output lq_idx_t     [ NUM_THREADS-1:0]                                 lq_tail_o,
    output sq_idx_t     [ NUM_THREADS-1:0]                                 sq_tail_o,
    output tmask_t                                                         sq_any_o,
    output lsu_squash_t                                                    lsu_squash_o
);

  localparam int unsigned AdmissibleBound = WINDOW_MAX + PROGRESS_BOUND;
  localparam int unsigned ProgressW = $clog2(AdmissibleBound + 2);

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
  logic   [NUM_THREADS-1:0][  ROB_CNT_W-1:0]               rob_used_q;
  logic   [NUM_THREADS-1:0][  ROB_CNT_W-1:0]               rob_used_d;
  logic   [     NUM_IQ-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_thread_q;
  // Only the integer queue totals are read, to steer plain ALU uops
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [     NUM_IQ-1:0][   IQ_CNT_W-1:0]               iq_total_d;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [NUM_THREADS-1:0][   ICOUNT_W-1:0]               icount_q;
  logic   [NUM_THREADS-1:0][   ICOUNT_W-1:0]               icount_d;

  room_t  [NUM_THREADS-1:0]                                rob_room_q;
  room_t  [NUM_THREADS-1:0]                                rob_room_d;
  room_t  [NUM_THREADS-1:0][     NUM_IQ-1:0]               iq_room_q;
  room_t  [NUM_THREADS-1:0][     NUM_IQ-1:0]               iq_room_unpicked_q;
  room_t  [NUM_THREADS-1:0]                                lq_room_q;
  room_t  [NUM_THREADS-1:0]                                sq_room_q;
  logic                                                    int1_first_q;
  logic                                                    int1_first_d;

  tmask_t                                                  ser_block_q;
  tmask_t                                                  ser_block_d;
  tmask_t                                                  restore_wait_q;
  tmask_t                                                  restore_wait_d;

  // Copy of the group now at RN1
  logic                                                    rn1_valid_q;
  tid_t                                                    rn1_tid_q;
  count_t                                                  rn1_count_q;
  count_t [     NUM_IQ-1:0]                                rn1_iq_q;
  count_t                                                  rn1_queued_q;
  count_t                                                  rn1_loads_q;
  count_t                                                  rn1_stores_q;

  // ---------------------------------------------------------------------------
  // Per-thread admission of the head group
  // ---------------------------------------------------------------------------
  // A group at RN1 of a squashed thread is ignored and returns its reservations
  logic                                                    rn1_return;

  assign rn1_return = rn1_valid_q && squash_thread_i[rn1_tid_q];

  // Admit against the register limits and queue rooms formed without the last
  // pick while its group is discarded at RN1, so that the squashed thread's
  // reservation costs no other thread a rename cycle or a register. The squash
  // is rks_rob's flop and selects at the start of admission.
  logic  [NUM_THREADS-1:0][GRP_CNT_W-1:0] int_limit;
  logic  [NUM_THREADS-1:0][GRP_CNT_W-1:0] fp_limit;
  room_t [NUM_THREADS-1:0][   NUM_IQ-1:0] iq_room;

  assign int_limit = rn1_return ? int_limit_unpromised_i : int_limit_i;
  assign fp_limit  = rn1_return ? fp_limit_unpromised_i : fp_limit_i;
  assign iq_room   = rn1_return ? iq_room_unpicked_q : iq_room_q;

  room_t  [NUM_THREADS-1:0]                   grp_fit;
  count_t [NUM_THREADS-1:0]                   grp_count;
  count_t [NUM_THREADS-1:0]                   grp_int;
  count_t [NUM_THREADS-1:0]                   grp_fp;
  count_t [NUM_THREADS-1:0][      NUM_IQ-1:0] grp_iq;
  count_t [NUM_THREADS-1:0]                   grp_queued;
  count_t [NUM_THREADS-1:0]                   grp_loads;
  count_t [NUM_THREADS-1:0]                   grp_stores;
  tmask_t                                     grp_serialize;
  logic   [NUM_THREADS-1:0][      NUM_IQ-1:0] grp_short;
  port_e  [NUM_THREADS-1:0][RENAME_WIDTH-1:0] grp_port;
  tmask_t                                     squash_thread;
  tmask_t                                     ready;
  tmask_t                                     elig;

  // The rooms of this cycle were formed at the end of the last one, for the
  // active set of that cycle. In the first cycle of a new active set they
  // carry the old caps, reserves and partitions, so no thread is picked then
  // and no room cut asks for a larger queue reserve. A changed QUEUE_CAP
  // binds from the rooms formed with it, one cycle after it reaches cfg_i.
  tmask_t                                     room_set_q;
  logic                                       room_set_current;
  logic   [NUM_THREADS-1:0][      NUM_IQ-1:0] room_short;

  assign room_set_current = active_i == room_set_q;
  assign room_short = room_set_current ? grp_short : '0;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_admit
    rks_disp_admit u_admit (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .need_i      (rb_need_i[t]),
        .rob_room_i  (rob_room_q[t]),
        .int_limit_i (int_limit[t]),
        .fp_limit_i  (fp_limit[t]),
        .iq_room_i   (iq_room[t]),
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

    // Leave out the squashed thread, so that its discarded pick costs the
    // other threads no rename cycle. The mask comes from lightly loaded flops
    // of rks_rob beside the squash broadcast, which would be too late here.
    assign squash_thread[t] = squash_thread_i[t];
    assign ready[t] = active_i[t] && !drain_i && room_set_current && !walk_busy_i[t] &&
                      !ser_block_q[t] && !squash_thread[t] && grp_fit[t][0];
    assign elig[t] = ready[t] && !susp_i[t];
  end

  assign elig_o = elig;

  // ---------------------------------------------------------------------------
  // Thread pick
  // ---------------------------------------------------------------------------
  // A thread restored from a checkpoint goes ahead of the priority order once,
  // except in a cycle in which an older branch of it resolves. Its group would
  // be discarded if that branch mispredicts, so it keeps its place at the end
  // of the order then. The order is decoded from flops into a matrix, so that
  // the pick is one AND-OR level after the admission of the first slot.
  logic   [NUM_THREADS-1:0][      TID_W-1:0] order_pos;
  tmask_t                                    restore_first;
  logic   [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead;
  tmask_t                                    pick_hot;
  logic                                      pick_any;
  tid_t                                      pick_tid;
  count_t                                    pick_count;
  count_t [     NUM_IQ-1:0]                  pick_iq;
  count_t                                    pick_queued;
  count_t                                    pick_loads;
  count_t                                    pick_stores;

  assign restore_first = restore_wait_q & ~resolving_i;

  always_comb begin
    order_pos = '0;
    for (int i = 0; i < NUM_THREADS; i++) begin
      order_pos[prio_i[i]] = TID_W'(i);
    end
    for (int u = 0; u < NUM_THREADS; u++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (restore_first[u] != restore_first[t]) begin
          ahead[u][t] = restore_first[u];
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

  assign pick_thread_o = pick_hot;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // Counts after the cycle's releases and returns, before this cycle's pick
  logic [NUM_THREADS-1:0][ROB_CNT_W-1:0] rob_base;
  logic [NUM_THREADS-1:0][ ICOUNT_W-1:0] icount_base;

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
      end
      rob_base[t]    = rob_used_q[t] - (rob_release_i[t] + rob_returned);
      icount_base[t] = icount_q[t] - (queue_sum(released) + ic_returned);
    end
  end

  // Add the pick
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_used_d[t] = rob_base[t] + (pick_hot[t] ? ROB_CNT_W'(grp_count[t]) : '0);
      icount_d[t]   = icount_base[t] + (pick_hot[t] ? ICOUNT_W'(grp_queued[t]) : '0);
    end
  end

  // LQ and SQ pointers and rooms
  rks_disp_lsq u_lsq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .commit_i    (commit_i),
      .st_release_i(st_release_i),
      .st_drain_i  (st_drain_i),
      .squash_i    (squash_i),
      .restore_i   (restore_i),
      .br_res_i    (br_res_i),
      .rn1_sum_i   (rn1_sum_i),
      .pick_hot_i  (pick_hot),
      .loads_i     (grp_loads),
      .stores_i    (grp_stores),
      .lq_room_o   (lq_room_q),
      .sq_room_o   (sq_room_q),
      .lq_tail_o   (lq_tail_o),
      .sq_tail_o   (sq_tail_o),
      .sq_any_o    (sq_any_o),
      .lsu_squash_o(lsu_squash_o)
  );

  // ---------------------------------------------------------------------------
  // Rooms for the next cycle's admission
  // ---------------------------------------------------------------------------
  // Every room is formed from what is known before the pick, minus what the
  // pick takes, so the pick only reaches a small subtract ahead of the flops.
  left_t part_limit;

  // Keep one entry of each partition free so that the entry after a
  // mispredicting branch is never the head, which the squash encodes
  always_comb begin
    part_limit = left_t'(part_size(active_i) - 1);
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_room_d[t] =
          room_after(avail_of(part_limit - left_t'(rob_base[t])), pick_hot[t] ? grp_count[t] : '0);
    end
  end

  // Issue-queue counts, reserves and rooms
  rks_disp_queue u_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .active_i          (active_i),
      .drain_i           (drain_i),
      .susp_i            (susp_i),
      .walk_busy_i       (walk_busy_i),
      .ser_block_i       (ser_block_q),
      .squash_thread_i   (squash_thread),
      .iq_release_i      (iq_release_i),
      .rn1_return_i      (rn1_return),
      .rn1_tid_i         (rn1_tid_q),
      .rn1_iq_i          (rn1_iq_q),
      .pick_hot_i        (pick_hot),
      .pick_iq_i         (pick_iq),
      .grp_iq_i          (grp_iq),
      .short_i           (room_short),
      .ahead_i           (ahead),
      .iq_room_o         (iq_room_q),
      .iq_room_unpicked_o(iq_room_unpicked_q),
      .iq_thread_o       (iq_thread_q),
      .iq_total_next_o   (iq_total_d)
  );

  // Send plain ALU uops to INT1 first while it holds fewer per port
  always_comb begin
    int1_first_d = ({1'b0, iq_total_d[IQ_INT1]} << 1) < {1'b0, iq_total_d[IQ_INT0]};
  end

  // ---------------------------------------------------------------------------
  // Serialization and restore priority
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

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // The rooms reset to zero and formed for no active set, which costs
  // nothing because the rename buffers are empty in the first cycle after
  // reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_used_q     <= '0;
      icount_q       <= '0;
      rob_room_q     <= '0;
      room_set_q     <= '0;
      int1_first_q   <= 1'b0;
      ser_block_q    <= '0;
      restore_wait_q <= '0;
      rn1_valid_q    <= 1'b0;
      rn1_tid_q      <= '0;
      rn1_count_q    <= '0;
      rn1_iq_q       <= '0;
      rn1_queued_q   <= '0;
      rn1_loads_q    <= '0;
      rn1_stores_q   <= '0;
    end else begin
      rob_used_q     <= rob_used_d;
      icount_q       <= icount_d;
      rob_room_q     <= rob_room_d;
      room_set_q     <= active_i;
      int1_first_q   <= int1_first_d;
      ser_block_q    <= ser_block_d;
      restore_wait_q <= restore_wait_d;
      rn1_valid_q    <= pick_any;
      rn1_tid_q      <= pick_tid;
      rn1_count_q    <= pick_count;
      rn1_iq_q       <= pick_iq;
      rn1_queued_q   <= pick_queued;
      rn1_loads_q    <= pick_loads;
      rn1_stores_q   <= pick_stores;
    end
  end

  assign icount_o = icount_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Flag counters that would wrap
  logic count_wrap;

  always_comb begin
    count_wrap = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int signed rob_next;
      int signed ic_next;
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
        ic_next = ic_next - int'(iq_release_i[q][t]);
        if (rn1_return && (rn1_tid_q == tid_t'(t))) begin
          ic_next = ic_next - int'(rn1_iq_q[q]);
        end
      end
      count_wrap = count_wrap || (ic_next < 0);
    end
  end

  `RKS_ASSERT_INV(a_counter_range, !count_wrap)
  `RKS_ASSERT_INV(a_pick_onehot,
                  ((pick_hot & (pick_hot - 1'b1)) == '0) && (pick_any == (pick_hot != '0)))
  `RKS_ASSERT(a_pick_eligible, pick_o.valid |-> elig[pick_o.tid])
  `RKS_ASSERT(a_pick_not_suspended, pick_o.valid |-> !susp_i[pick_o.tid])
  `RKS_ASSERT(a_pick_resolving_last,
              (pick_o.valid && resolving_i[pick_o.tid]) |-> ((elig & ~resolving_i) == '0))
  `RKS_ASSERT_INV(a_squash_thread, squash_thread_i == (tmask_t'(squash_i.valid) << squash_i.tid))
  `RKS_ASSERT(a_pick_not_squashed,
              (pick_o.valid && squash_i.valid) |-> (pick_o.tid != squash_i.tid))
  `RKS_ASSERT(
      a_pick_count,
      pick_o.valid |-> (pick_o.count != '0) && rb_need_i[pick_o.tid][pick_o.count-1'b1].valid)
  `RKS_ASSERT(
      a_rn1_summary,
      (rn1_sum_i.valid && !rn1_return) |-> rn1_valid_q && (rn1_sum_i.tid == rn1_tid_q) && (rn1_sum_i.loads == rn1_loads_q) && (rn1_sum_i.stores == rn1_stores_q))
  `RKS_ASSERT(
      a_restore_kind,
      (squash_i.valid && (squash_i.kind == SQ_RESTORE)) |-> restore_i.valid && (restore_i.tid == squash_i.tid))
  `RKS_ASSERT(
      a_walk_kind,
      (squash_i.valid && (squash_i.kind == SQ_WALK)) |-> br_res_i.valid && (br_res_i.tid == squash_i.tid))

  // Bound the wait of a thread with an admissible head group
  logic [NUM_THREADS-1:0][ProgressW-1:0] admissible_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admissible_wait_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!ready[t] || pick_hot[t]) begin
          admissible_wait_q[t] <= '0;
        end else if (admissible_wait_q[t] <= ProgressW'(AdmissibleBound)) begin
          admissible_wait_q[t] <= admissible_wait_q[t] + 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_progress_admissible
    `RKS_ASSERT_INV(a_progress_admissible, admissible_wait_q[t] <= ProgressW'(AdmissibleBound))
  end

`ifndef RKS_SBY
  // Bound the wait of every thread with work whose own needs can be met: its
  // ROB partition, LQ and SQ admit the head uop, it holds fewer entries than
  // its cap of the uop's queue while two or more threads are active, and each
  // shared register class and queue admits it or the thread is below its
  // reserve there. The cap is tested apart from the reserve, because a cap
  // below QUEUE_RESERVE holds the thread while it is below its reserve.
  // Suspended cycles are not counted, because rks_alloc bounds each suspension
  // by its window.
  tmask_t                                  needs_met;
  tmask_t                                  excused;
  logic                                    capped;
  logic   [NUM_THREADS-1:0][ProgressW-1:0] wait_q;

  // Judge the cap that bound this cycle's rooms, one cycle behind cfg_i
  logic   [     NUM_IQ-1:0][ IQ_CNT_W-1:0] room_cap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_cap_q <= '0;
    end else begin
      room_cap_q <= cfg_i.queue_cap;
    end
  end

  assign capped = thread_count(active_i) >= TCNT_W'(2);

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic branch;
      logic queued;
      logic under_cap;
      int   queue;
      branch = rb_need_i[t][0].steer == STEER_ALU0;
      queued = 1'b1;
      queue  = int'(IQ_INT0);
      unique case (rb_need_i[t][0].steer)
        STEER_ALU0: queue = int'(IQ_INT0);
        STEER_ALU2: queue = int'(IQ_INT1);
        STEER_ANY: queue = (grp_port[t][0] == PORT_ALU2) ? int'(IQ_INT1) : int'(IQ_INT0);
        STEER_MEM: queue = int'(IQ_MEM);
        STEER_FP0, STEER_FP1: begin
          queue  = NUM_IQ - 1;
          queued = HAS_FP;
        end
        default: queued = 1'b0;
      endcase
      under_cap = !capped || (iq_thread_q[queue][t] < room_cap_q[queue]);
      needs_met[t] = rb_need_i[t][0].valid && rob_room_q[t][0] &&
                     (!(rb_need_i[t][0].load || branch) || lq_room_q[t][0]) &&
                     (!(rb_need_i[t][0].store || branch) || sq_room_q[t][0]) &&
                     (!rb_need_i[t][0].int_dst || (int_limit[t] != '0) ||
                      (int_occ_i[t] < PREG_CNT_W'(RESERVE_REGS))) &&
                     (!(HAS_FP && rb_need_i[t][0].fp_dst) || (fp_limit[t] != '0)) &&
                     (!queued || (under_cap && (iq_room[t][queue][0] ||
                                   (iq_thread_q[queue][t] < IQ_CNT_W'(QUEUE_RESERVE)))));
      excused[t] = !active_i[t] || drain_i || !room_set_current || walk_busy_i[t] ||
                   ser_block_q[t] || squash_thread[t];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (excused[t] || !needs_met[t] || pick_hot[t]) begin
          wait_q[t] <= '0;
        end else if (!susp_i[t] && (wait_q[t] <= ProgressW'(PROGRESS_BOUND))) begin
          wait_q[t] <= wait_q[t] + 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_progress
    `RKS_ASSERT(a_progress, wait_q[t] <= ProgressW'(PROGRESS_BOUND))
  end
`endif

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

  // Count squash cycles in which the squashed thread's RN1 group holds
  // registers
`ifndef RKS_SBY
  logic        squash_rn1_regs;
  int unsigned squash_rn1_regs_q;

  assign squash_rn1_regs = rn1_return && (rn1_int_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squash_rn1_regs_q <= 0;
    end else if (squash_rn1_regs) begin
      squash_rn1_regs_q <= squash_rn1_regs_q + 1;
    end
  end

  `RKS_COVER(c_squash_rn1_regs, squash_rn1_regs)

  // Count squash cycles in which another thread's group takes more registers
  // or queue entries than the limits and rooms lowered by the discarded group
  // would give it
  logic        squash_rn1_reuse;
  int unsigned squash_rn1_reuse_q;

  always_comb begin
    squash_rn1_reuse = 1'b0;
    if (rn1_return && pick_any) begin
      squash_rn1_reuse = (pick_o.int_regs > int_limit_i[pick_tid]) ||
                         (pick_o.fp_regs > fp_limit_i[pick_tid]);
      for (int q = 0; q < NUM_IQ; q++) begin
        squash_rn1_reuse = squash_rn1_reuse ||
            (int'(pick_iq[q]) > $countones(iq_room_q[pick_tid][q]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squash_rn1_reuse_q <= 0;
    end else if (squash_rn1_reuse) begin
      squash_rn1_reuse_q <= squash_rn1_reuse_q + 1;
    end
  end

  `RKS_COVER(c_squash_rn1_reuse, squash_rn1_reuse)
`endif
`endif

endmodule
