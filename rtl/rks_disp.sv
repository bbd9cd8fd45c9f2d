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
    input  tid_t        [ NUM_THREADS-1:0]                                 prio_i,
    input  tmask_t                                                         susp_i,
    input  logic        [      NUM_IQ-1:0][ NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_release_i,
    input  logic        [ NUM_THREADS-1:0][   ROB_CNT_W-1:0]               rob_release_i,
    input  tmask_t                                                         walk_busy_i,
    input  commit_t     [COMMIT_WIDTH-1:0]                                 commit_i,
    input  logic        [ NUM_THREADS-1:0][             2:0]               st_release_i,
    input  logic        [ NUM_THREADS-1:0]                                 st_drain_i,
    // Squashes act on whole threads here, and only the LQ and SQ tails of a
    // restore or resolution are read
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

  // One LQ and one SQ entry per thread stay unused, so that a tail index
  // alone names a unique point between head and tail.
  localparam int unsigned LqUsable = LQ_PER_THREAD - 1;
  localparam int unsigned SqUsable = SQ_PER_THREAD - 1;
  localparam int unsigned ActCntW = $clog2(NUM_THREADS + 1);
  localparam int unsigned ProgressBound = WINDOW_MAX + 4 * STARVE_LIMIT;
  localparam int unsigned ProgressW = $clog2(ProgressBound + 2);
  localparam int unsigned RobRoomReset = (ROB_SIZE / 4 < RENAME_WIDTH) ? ROB_SIZE / 4 : RENAME_WIDTH;
  localparam int unsigned IqRoomReset = (IQ_SIZE < RENAME_WIDTH) ? IQ_SIZE : RENAME_WIDTH;
  localparam int unsigned LqRoomReset = (LqUsable < RENAME_WIDTH) ? LqUsable : RENAME_WIDTH;
  localparam int unsigned SqRoomReset = (SqUsable < RENAME_WIDTH) ? SqUsable : RENAME_WIDTH;

  typedef logic [GRP_CNT_W-1:0] room_t;

  // Room left under a limit, clipped to one group
  function automatic room_t room_of(int unsigned limit, int unsigned used);
    if (used >= limit) begin
      return '0;
    end
    if (limit - used >= RENAME_WIDTH) begin
      return room_t'(RENAME_WIDTH);
    end
    return room_t'(limit - used);
  endfunction

  // ROB partition size for an active set
  function automatic int unsigned part_size(tmask_t active);
    int unsigned n;
    n = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      n = n + 32'(active[t]);
    end
    if (n <= 1) begin
      return ROB_SIZE;
    end
    if (n == 2) begin
      return ROB_SIZE / 2;
    end
    return ROB_SIZE / 4;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic        [NUM_THREADS-1:0][   ROB_CNT_W-1:0]                rob_used_q;
  logic        [NUM_THREADS-1:0][   ROB_CNT_W-1:0]                rob_used_d;
  logic        [     NUM_IQ-1:0][ NUM_THREADS-1:0][ IQ_CNT_W-1:0] iq_thread_q;
  logic        [     NUM_IQ-1:0][ NUM_THREADS-1:0][ IQ_CNT_W-1:0] iq_thread_d;
  logic        [     NUM_IQ-1:0][    IQ_CNT_W-1:0]                iq_total_q;
  logic        [     NUM_IQ-1:0][    IQ_CNT_W-1:0]                iq_total_d;
  logic        [NUM_THREADS-1:0][    ICOUNT_W-1:0]                icount_q;
  logic        [NUM_THREADS-1:0][    ICOUNT_W-1:0]                icount_d;

  lq_idx_t     [NUM_THREADS-1:0]                                  lq_head_q;
  lq_idx_t     [NUM_THREADS-1:0]                                  lq_head_d;
  lq_idx_t     [NUM_THREADS-1:0]                                  lq_tail_q;
  lq_idx_t     [NUM_THREADS-1:0]                                  lq_tail_d;
  sq_idx_t     [NUM_THREADS-1:0]                                  sq_head_q;
  sq_idx_t     [NUM_THREADS-1:0]                                  sq_head_d;
  sq_idx_t     [NUM_THREADS-1:0]                                  sq_rel_q;
  sq_idx_t     [NUM_THREADS-1:0]                                  sq_rel_d;
  sq_idx_t     [NUM_THREADS-1:0]                                  sq_tail_q;
  sq_idx_t     [NUM_THREADS-1:0]                                  sq_tail_d;

  room_t       [NUM_THREADS-1:0]                                  rob_room_q;
  room_t       [NUM_THREADS-1:0]                                  rob_room_d;
  room_t       [NUM_THREADS-1:0][      NUM_IQ-1:0]                iq_room_q;
  room_t       [NUM_THREADS-1:0][      NUM_IQ-1:0]                iq_room_d;
  room_t       [NUM_THREADS-1:0]                                  lq_room_q;
  room_t       [NUM_THREADS-1:0]                                  lq_room_d;
  room_t       [NUM_THREADS-1:0]                                  sq_room_q;
  room_t       [NUM_THREADS-1:0]                                  sq_room_d;
  logic                                                           int1_first_q;
  logic                                                           int1_first_d;

  tmask_t                                                         ser_block_q;
  tmask_t                                                         ser_block_d;
  tmask_t                                                         restore_wait_q;
  tmask_t                                                         restore_wait_d;

  // Copy of the group now at RN1
  logic                                                           rn1_valid_q;
  tid_t                                                           rn1_tid_q;
  logic        [  GRP_CNT_W-1:0]                                  rn1_count_q;
  logic        [     NUM_IQ-1:0][   GRP_CNT_W-1:0]                rn1_iq_q;
  logic        [  GRP_CNT_W-1:0]                                  rn1_loads_q;
  logic        [  GRP_CNT_W-1:0]                                  rn1_stores_q;

  lsu_squash_t                                                    lsu_squash_q;
  lsu_squash_t                                                    lsu_squash_d;

  // ---------------------------------------------------------------------------
  // Per-thread admission of the head group
  // ---------------------------------------------------------------------------
  logic        [NUM_THREADS-1:0][   GRP_CNT_W-1:0]                grp_count;
  logic        [NUM_THREADS-1:0][   GRP_CNT_W-1:0]                grp_int;
  logic        [NUM_THREADS-1:0][   GRP_CNT_W-1:0]                grp_fp;
  logic        [NUM_THREADS-1:0][      NUM_IQ-1:0][GRP_CNT_W-1:0] grp_iq;
  logic        [NUM_THREADS-1:0][   GRP_CNT_W-1:0]                grp_loads;
  logic        [NUM_THREADS-1:0][   GRP_CNT_W-1:0]                grp_stores;
  tmask_t                                                         grp_serialize;
  port_e       [NUM_THREADS-1:0][RENAME_WIDTH-1:0]                grp_port;
  tmask_t                                                         ready;
  tmask_t                                                         elig;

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
        .count_o     (grp_count[t]),
        .int_regs_o  (grp_int[t]),
        .fp_regs_o   (grp_fp[t]),
        .iq_count_o  (grp_iq[t]),
        .loads_o     (grp_loads[t]),
        .stores_o    (grp_stores[t]),
        .serialize_o (grp_serialize[t]),
        .port_o      (grp_port[t])
    );

    // Ready once its own needs are met, eligible when not suspended. A thread
    // whose mispredict squashes it in this cycle is left out here, from the
    // registered resolution, so that its discarded pick does not cost the
    // other threads a rename cycle.
    assign ready[t] = active_i[t] && !drain_i && !walk_busy_i[t] && !ser_block_q[t] &&
                      !(br_res_i.valid && br_res_i.mispredict && (br_res_i.tid == tid_t'(t))) &&
                      (grp_count[t] != '0);
    assign elig[t] = ready[t] && !susp_i[t];
  end

  assign elig_o = elig;

  // ---------------------------------------------------------------------------
  // Thread pick
  // ---------------------------------------------------------------------------
  // A thread restored from a checkpoint goes ahead of the priority order once.
  logic pick_any;
  logic pick_restored;
  tid_t pick_tid;
  tid_t order_tid;
  tid_t restored_tid;

  always_comb begin
    pick_any      = 1'b0;
    pick_restored = 1'b0;
    order_tid     = prio_i[0];
    restored_tid  = prio_i[0];
    for (int i = NUM_THREADS - 1; i >= 0; i--) begin
      if (elig[prio_i[i]]) begin
        pick_any  = 1'b1;
        order_tid = prio_i[i];
      end
      if (elig[prio_i[i]] && restore_wait_q[prio_i[i]]) begin
        pick_restored = 1'b1;
        restored_tid  = prio_i[i];
      end
    end
    pick_tid = pick_restored ? restored_tid : order_tid;
  end

  always_comb begin
    pick_o       = '0;
    pick_o.valid = pick_any;
    pick_o.tid   = pick_tid;
    pick_o.port  = grp_port[pick_tid];
    if (pick_any) begin
      pick_o.count    = grp_count[pick_tid];
      pick_o.int_regs = grp_int[pick_tid];
      pick_o.fp_regs  = grp_fp[pick_tid];
    end
  end

  // A pick of a thread squashed in this cycle is discarded everywhere
  logic admit;
  logic rn1_return;

  assign admit      = pick_any && !(squash_i.valid && (squash_i.tid == pick_tid));
  assign rn1_return = rn1_valid_q && squash_i.valid && (squash_i.tid == rn1_tid_q);

  // ---------------------------------------------------------------------------
  // Counters and rooms
  // ---------------------------------------------------------------------------
  int unsigned part_limit;
  logic        capped;

  always_comb begin
    logic [ActCntW-1:0] active_count;
    active_count = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      active_count = active_count + ActCntW'(active_i[t]);
    end
    capped     = active_count >= ActCntW'(2);
    // Keep one entry of each partition free so that the entry after a
    // mispredicting branch is never the head, which the squash encodes
    part_limit = part_size(active_i) - 1;
  end

  // ROB, queue and ICOUNT counters
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic mine_admit;
      logic mine_return;
      mine_admit    = admit && (pick_tid == tid_t'(t));
      mine_return   = rn1_return && (rn1_tid_q == tid_t'(t));
      rob_used_d[t] = rob_used_q[t] - rob_release_i[t];
      icount_d[t]   = icount_q[t];
      if (mine_admit) begin
        rob_used_d[t] = rob_used_d[t] + ROB_CNT_W'(grp_count[t]);
      end
      if (mine_return) begin
        rob_used_d[t] = rob_used_d[t] - ROB_CNT_W'(rn1_count_q);
      end
      for (int q = 0; q < NUM_IQ; q++) begin
        iq_thread_d[q][t] = iq_thread_q[q][t] - iq_release_i[q][t];
        icount_d[t]       = icount_d[t] - ICOUNT_W'(iq_release_i[q][t]);
        if (mine_admit) begin
          iq_thread_d[q][t] = iq_thread_d[q][t] + IQ_CNT_W'(grp_iq[t][q]);
          icount_d[t]       = icount_d[t] + ICOUNT_W'(grp_iq[t][q]);
        end
        if (mine_return) begin
          iq_thread_d[q][t] = iq_thread_d[q][t] - IQ_CNT_W'(rn1_iq_q[q]);
          icount_d[t]       = icount_d[t] - ICOUNT_W'(rn1_iq_q[q]);
        end
      end
    end

    for (int q = 0; q < NUM_IQ; q++) begin
      iq_total_d[q] = iq_total_q[q];
      for (int t = 0; t < NUM_THREADS; t++) begin
        iq_total_d[q] = iq_total_d[q] - iq_release_i[q][t];
      end
      if (admit) begin
        iq_total_d[q] = iq_total_d[q] + IQ_CNT_W'(grp_iq[pick_tid][q]);
      end
      if (rn1_return) begin
        iq_total_d[q] = iq_total_d[q] - IQ_CNT_W'(rn1_iq_q[q]);
      end
    end
  end

  // LQ and SQ pointers
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic squashed;
      lq_idx_t loads_retired;
      loads_retired = '0;
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        if (commit_i[k].valid && commit_i[k].load && !commit_i[k].trap &&
            (commit_i[k].tid == tid_t'(t))) begin
          loads_retired = loads_retired + 1'b1;
        end
      end
      squashed     = squash_i.valid && (squash_i.tid == tid_t'(t));
      lq_head_d[t] = lq_head_q[t] + loads_retired;
      sq_head_d[t] = sq_head_q[t] + SQ_IDX_W'(st_drain_i[t]);
      sq_rel_d[t]  = sq_rel_q[t] + SQ_IDX_W'(st_release_i[t]);
      lq_tail_d[t] = lq_tail_q[t];
      sq_tail_d[t] = sq_tail_q[t];
      if (squashed) begin
        unique case (squash_i.kind)
          SQ_RESTORE: begin
            lq_tail_d[t] = restore_i.lq_tail;
            sq_tail_d[t] = restore_i.sq_tail;
          end
          SQ_WALK: begin
            lq_tail_d[t] = br_res_i.lq_tail;
            sq_tail_d[t] = br_res_i.sq_tail;
          end
          default: begin
            lq_tail_d[t] = lq_head_d[t];
            sq_tail_d[t] = sq_rel_d[t];
          end
        endcase
      end else if (rn1_sum_i.valid && (rn1_sum_i.tid == tid_t'(t))) begin
        lq_tail_d[t] = lq_tail_q[t] + LQ_IDX_W'(rn1_sum_i.loads);
        sq_tail_d[t] = sq_tail_q[t] + SQ_IDX_W'(rn1_sum_i.stores);
      end
    end
  end

  // Rooms for the next cycle's admission
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic    mine_admit;
      lq_idx_t lq_used;
      sq_idx_t sq_used;
      mine_admit    = admit && (pick_tid == tid_t'(t));
      lq_used       = lq_tail_d[t] - lq_head_d[t];
      sq_used       = sq_tail_d[t] - sq_head_d[t];
      rob_room_d[t] = room_of(part_limit, 32'(rob_used_d[t]));
      if (mine_admit) begin
        lq_room_d[t] = room_of(LqUsable, 32'(lq_used) + 32'(grp_loads[t]));
        sq_room_d[t] = room_of(SqUsable, 32'(sq_used) + 32'(grp_stores[t]));
      end else begin
        lq_room_d[t] = room_of(LqUsable, 32'(lq_used));
        sq_room_d[t] = room_of(SqUsable, 32'(sq_used));
      end
      for (int q = 0; q < NUM_IQ; q++) begin
        room_t total_room;
        room_t thread_room;
        total_room = room_of(IQ_SIZE, 32'(iq_total_d[q]));
        thread_room = capped ? room_of(32'(cfg_i.queue_cap[q]), 32'(iq_thread_d[q][t])) :
            room_t'(RENAME_WIDTH);
        iq_room_d[t][q] = (thread_room < total_room) ? thread_room : total_room;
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
    if (admit) begin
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
    lsu_squash_d.lq_tail = lq_tail_d[squash_i.tid];
    lsu_squash_d.lq_none = lq_tail_d[squash_i.tid] == lq_tail_q[squash_i.tid];
    lsu_squash_d.sq_tail = sq_tail_d[squash_i.tid];
    lsu_squash_d.sq_none = sq_tail_d[squash_i.tid] == sq_tail_q[squash_i.tid];
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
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
      rob_room_q     <= {NUM_THREADS{room_t'(RobRoomReset)}};
      iq_room_q      <= {(NUM_THREADS * NUM_IQ) {room_t'(IqRoomReset)}};
      lq_room_q      <= {NUM_THREADS{room_t'(LqRoomReset)}};
      sq_room_q      <= {NUM_THREADS{room_t'(SqRoomReset)}};
      int1_first_q   <= 1'b0;
      ser_block_q    <= '0;
      restore_wait_q <= '0;
      rn1_valid_q    <= 1'b0;
      rn1_tid_q      <= '0;
      rn1_count_q    <= '0;
      rn1_iq_q       <= '0;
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
      rn1_valid_q    <= admit;
      rn1_tid_q      <= pick_tid;
      rn1_count_q    <= grp_count[pick_tid];
      rn1_iq_q       <= grp_iq[pick_tid];
      rn1_loads_q    <= grp_loads[pick_tid];
      rn1_stores_q   <= grp_stores[pick_tid];
      lsu_squash_q   <= lsu_squash_d;
    end
  end

  assign icount_o     = icount_q;
  assign lq_tail_o    = lq_tail_q;
  assign sq_tail_o    = sq_tail_q;
  assign lsu_squash_o = lsu_squash_q;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      sq_any_o[t] = sq_tail_q[t] != sq_head_q[t];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Flag counters that would wrap
  logic count_wrap;
  logic pointer_wrap;

  always_comb begin
    count_wrap   = 1'b0;
    pointer_wrap = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int signed rob_next;
      int signed ic_next;
      int signed sq_unreleased;
      int signed sq_released;
      rob_next = int'(rob_used_q[t]) - int'(rob_release_i[t]);
      ic_next  = int'(icount_q[t]);
      if (admit && (pick_tid == tid_t'(t))) begin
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

      // Releases and drains stay within what the thread holds
      sq_unreleased = int'(SQ_IDX_W'(sq_tail_q[t] - sq_rel_q[t]));
      sq_released = int'(SQ_IDX_W'(sq_rel_q[t] - sq_head_q[t]));
      pointer_wrap  = pointer_wrap ||
                      (int'(st_release_i[t]) > sq_unreleased) ||
                      (int'(st_drain_i[t]) > sq_released + int'(st_release_i[t])) ||
                      (int'(LQ_IDX_W'(lq_head_d[t] - lq_head_q[t])) >
                       int'(LQ_IDX_W'(lq_tail_q[t] - lq_head_q[t])));
    end
    for (int q = 0; q < NUM_IQ; q++) begin
      count_wrap = count_wrap || (iq_total_q[q] > IQ_CNT_W'(IQ_SIZE));
    end
  end

  `RKS_ASSERT_INV(a_counter_range, !count_wrap)
  `RKS_ASSERT_INV(a_pointer_range, !pointer_wrap)
  `RKS_ASSERT(a_pick_eligible, pick_o.valid |-> elig[pick_o.tid])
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

  // Bound the wait of a thread whose own needs are met
  logic [NUM_THREADS-1:0][ProgressW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!ready[t] || (pick_any && (pick_tid == tid_t'(t)))) begin
          wait_q[t] <= '0;
        end else if (wait_q[t] <= ProgressW'(ProgressBound)) begin
          wait_q[t] <= wait_q[t] + 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_progress
    `RKS_ASSERT_INV(a_progress, wait_q[t] <= ProgressW'(ProgressBound))
  end
`endif

endmodule
