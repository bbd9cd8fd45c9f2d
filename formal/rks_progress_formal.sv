// Rename progress proof harness

`include "rks_defines.svh"

module rks_progress_formal
  import rks_pkg::*;
#(
    // Longest window the neighbors may program. A suspension lasts the window
    // in which it was decided, and the first window has the reset length, so
    // this must be at least WINDOW_RESET.
    parameter int unsigned WINDOW_LIMIT = WINDOW_MAX
) (
    input logic                                                        clk_i,
    input logic                                                        rst_ni,
    input cfg_t                                                        cfg_i,
    input tmask_t                                                      active_i,
    input logic                                                        drain_i,
    input rb_need_t [ NUM_THREADS-1:0][RENAME_WIDTH-1:0]               rb_need_i,
    input logic     [ NUM_THREADS-1:0][   GRP_CNT_W-1:0]               int_limit_i,
    input logic     [      NUM_IQ-1:0][ NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_release_i,
    input logic     [ NUM_THREADS-1:0][   ROB_CNT_W-1:0]               rob_release_i,
    input tmask_t                                                      walk_busy_i,
    input commit_t  [COMMIT_WIDTH-1:0]                                 commit_i,
    input logic     [ NUM_THREADS-1:0][             2:0]               st_release_i,
    input logic     [ NUM_THREADS-1:0]                                 st_drain_i,
    input squash_t                                                     squash_i,
    input restore_t                                                    restore_i,
    input br_res_t                                                     br_res_i,
    input rn1_sum_t                                                    rn1_sum_i,
    input logic     [ NUM_THREADS-1:0][  PREG_CNT_W-1:0]               int_occ_i,
    input issue_t                                                      alu0_rr_i
);

  tid_t        [NUM_THREADS-1:0]               prio;
  tmask_t                                      resolving;
  tmask_t                                      susp;
  pick_t                                       pick;
  tmask_t                                      elig;
  logic        [NUM_THREADS-1:0][ICOUNT_W-1:0] icount;
  lq_idx_t     [NUM_THREADS-1:0]               lq_tail;
  sq_idx_t     [NUM_THREADS-1:0]               sq_tail;
  tmask_t                                      sq_any;
  lsu_squash_t                                 lsu_squash;
  logic        [NUM_THREADS-1:0][   ACC_W-1:0] acc_last;
  logic        [NUM_THREADS-1:0][        31:0] susp_count;
  logic                                        susp_valid;
  tid_t                                        susp_tid;

  rks_disp u_disp (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg_i),
      .active_i              (active_i),
      .drain_i               (drain_i),
      .rb_need_i             (rb_need_i),
      .int_limit_i           (int_limit_i),
      .fp_limit_i            ('0),
      .int_limit_unpromised_i(int_limit_i),
      .fp_limit_unpromised_i ('0),
      .int_free_i            ('0),
      .int_occ_i             ('0),
      .prio_i                (prio),
      .resolving_i           (resolving),
      .susp_i                (susp),
      .iq_release_i          (iq_release_i),
      .rob_release_i         (rob_release_i),
      .walk_busy_i           (walk_busy_i),
      .commit_i              (commit_i),
      .st_release_i          (st_release_i),
      .st_drain_i            (st_drain_i),
      .squash_i              (squash_i),
      .squash_thread_i       (tmask_t'(squash_i.valid) << squash_i.tid),
      .restore_i             (restore_i),
      .br_res_i              (br_res_i),
      .rn1_sum_i             (rn1_sum_i),
      .pick_o                (pick),
      .pick_thread_o         (),
      .elig_o                (elig),
      .icount_o              (icount),
      .lq_tail_o             (lq_tail),
      .sq_tail_o             (sq_tail),
      .sq_any_o              (sq_any),
      .lsu_squash_o          (lsu_squash)
  );

  rks_alloc u_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .active_i    (active_i),
      .int_occ_i   (int_occ_i),
      .icount_i    (icount),
      .elig_i      (elig),
      .pick_i      (pick),
      .alu0_rr_i   (alu0_rr_i),
      .br_res_i    (br_res_i),
      .prio_o      (prio),
      .resolving_o (resolving),
      .susp_o      (susp),
      .acc_last_o  (acc_last),
      .susp_count_o(susp_count),
      .susp_valid_o(susp_valid),
      .susp_tid_o  (susp_tid)
  );

  // Check that every ready thread is picked within one window plus the
  // stated bound
  rks_progress_check #(
      .BOUND(WINDOW_LIMIT + PROGRESS_BOUND)
  ) u_progress (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ready_i(u_disp.ready),
      .pick_i (pick)
  );

  // Hold reset for the first cycle only
  logic started_q = 1'b0;
  tmask_t active_q;
  logic [NUM_IQ-1:0][IQ_CNT_W-1:0] queue_cap_q;
  logic drain_q;
  tmask_t picked_q;
  logic [NUM_THREADS-1:0][5:0] passed_q;

  // Track renames since each restore, and eligible cycles passed over
  always_ff @(posedge clk_i) begin
    started_q   <= 1'b1;
    active_q    <= active_i;
    queue_cap_q <= cfg_i.queue_cap;
    drain_q     <= drain_i;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!started_q || !elig[t] || (pick.valid && (pick.tid == tid_t'(t)))) begin
        passed_q[t] <= '0;
      end else if (passed_q[t] != '1) begin
        passed_q[t] <= passed_q[t] + 1'b1;
      end
      if (!started_q || (restore_i.valid && (restore_i.tid == tid_t'(t)))) begin
        picked_q[t] <= 1'b0;
      end else if (pick.valid && (pick.tid == tid_t'(t))) begin
        picked_q[t] <= 1'b1;
      end
    end
  end

  // Constrain the neighbors. The dispatch unit's own counter checks (no
  // release of more than is held) and rks_alloc's range checks are turned
  // into assumptions by the proof script.
  always_comb begin
    assume (rst_ni == started_q);
    assume (active_i != '0);
    assume (cfg_i.window <= WINDOW_W'(WINDOW_LIMIT));
    // Change the active set as rks_rob does, after a cycle with the drain
    // high, and lower the drain in the first cycle of the new set
    if (started_q && (active_i != active_q)) begin
      assume (drain_q && !drain_i);
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      assume (int_limit_i[t] <= GRP_CNT_W'(RENAME_WIDTH));
      for (int k = 1; k < RENAME_WIDTH; k++) begin
        assume (!rb_need_i[t][k].valid || rb_need_i[t][k-1].valid);
      end
    end

    // A mispredict needs a branch renamed since the thread's last restore
    if (br_res_i.valid && br_res_i.mispredict) begin
      assume (picked_q[br_res_i.tid]);
    end
    if (restore_i.valid) begin
      assume (br_res_i.valid && br_res_i.mispredict && br_res_i.ckpt_valid);
      assume (restore_i.tid == br_res_i.tid);
    end
    if (squash_i.valid) begin
      assume ((squash_i.kind == SQ_RESTORE) == restore_i.valid);
      if (squash_i.kind == SQ_RESTORE) begin
        assume (squash_i.tid == restore_i.tid);
      end
      if (squash_i.kind == SQ_WALK) begin
        assume (br_res_i.valid && br_res_i.mispredict && (br_res_i.tid == squash_i.tid));
      end
    end else begin
      assume (!restore_i.valid);
    end
  end

  if (WINDOW_LIMIT < WINDOW_RESET || WINDOW_LIMIT > WINDOW_MAX) begin : g_limit_check
    $error("rks_progress_formal: window limit outside WINDOW_RESET to WINDOW_MAX");
  end

  // Find a held cycle in which an active thread's head group fits its rooms
  tmask_t fit;
  logic   held_fit;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      fit[t] = u_disp.grp_fit[t][0];
    end
    held_fit = started_q && !drain_i && !u_disp.room_set_current && ((active_i & fit) != '0);
  end

  // Show that suspension, a pick beside a restore, a long pass-over, a pick
  // held in the first cycle of a new active set and a pick in the first
  // cycle of new queue caps are reachable
  always_comb begin
    if (started_q) begin
      cover (susp_valid);
      cover (pick.valid && restore_i.valid);
      cover (passed_q[0] == 6'(STARVE_LIMIT));
      cover (held_fit && (active_i != active_q));
      cover (pick.valid && (cfg_i.queue_cap != queue_cap_q));
    end
  end

endmodule
