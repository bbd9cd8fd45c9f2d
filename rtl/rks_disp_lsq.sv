// LQ and SQ pointers and rooms of every thread

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_disp_lsq
  import rks_pkg::*;
  import rks_disp_pkg::*;
(
    input  logic                                clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  commit_t     [COMMIT_WIDTH-1:0]      commit_i,
    input  logic        [ NUM_THREADS-1:0][2:0] st_release_i,
    input  logic        [ NUM_THREADS-1:0]      st_drain_i,
    // Only the thread, kind and LQ and SQ tails of a squash are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  squash_t                             squash_i,
    input  restore_t                            restore_i,
    input  br_res_t                             br_res_i,
    input  rn1_sum_t                            rn1_sum_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tmask_t                              pick_hot_i,
    input  count_t      [ NUM_THREADS-1:0]      loads_i,
    input  count_t      [ NUM_THREADS-1:0]      stores_i,
    output room_t       [ NUM_THREADS-1:0]      lq_room_o,
    output room_t       [ NUM_THREADS-1:0]      sq_room_o,
    output lq_idx_t     [ NUM_THREADS-1:0]      lq_tail_o,
    output sq_idx_t     [ NUM_THREADS-1:0]      sq_tail_o,
    output tmask_t                              sq_any_o,
    output lsu_squash_t                         lsu_squash_o
);

  lq_ptr_t     [NUM_THREADS-1:0] lq_head_q;
  lq_ptr_t     [NUM_THREADS-1:0] lq_head_d;
  lq_ptr_t     [NUM_THREADS-1:0] lq_tail_q;
  lq_ptr_t     [NUM_THREADS-1:0] lq_tail_d;
  sq_ptr_t     [NUM_THREADS-1:0] sq_head_q;
  sq_ptr_t     [NUM_THREADS-1:0] sq_head_d;
  sq_ptr_t     [NUM_THREADS-1:0] sq_rel_q;
  sq_ptr_t     [NUM_THREADS-1:0] sq_rel_d;
  sq_ptr_t     [NUM_THREADS-1:0] sq_tail_q;
  sq_ptr_t     [NUM_THREADS-1:0] sq_tail_d;
  room_t       [NUM_THREADS-1:0] lq_room_q;
  room_t       [NUM_THREADS-1:0] lq_room_d;
  room_t       [NUM_THREADS-1:0] sq_room_q;
  room_t       [NUM_THREADS-1:0] sq_room_d;
  lsu_squash_t                   lsu_squash_q;
  lsu_squash_t                   lsu_squash_d;

  // Move the pointers. A mispredict restores index-only tails, and the wrap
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
      if (squash_i.valid && (squash_i.tid == tid_t'(t))) begin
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

  // Form the rooms for the next cycle's admission, less what the pick takes
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      lq_ptr_t lq_used;
      sq_ptr_t sq_used;
      lq_used = lq_tail_d[t] - lq_head_d[t];
      sq_used = sq_tail_d[t] - sq_head_d[t];
      lq_room_d[t] = room_after(avail_of(left_t'(LQ_PER_THREAD) - left_t'(lq_used)),
                                pick_hot_i[t] ? loads_i[t] : '0);
      sq_room_d[t] = room_after(avail_of(left_t'(SQ_PER_THREAD) - left_t'(sq_used)),
                                pick_hot_i[t] ? stores_i[t] : '0);
    end
  end

  // Name the surviving tails to the LSU
  always_comb begin
    lsu_squash_d         = '0;
    lsu_squash_d.valid   = squash_i.valid;
    lsu_squash_d.tid     = squash_i.tid;
    lsu_squash_d.lq_tail = lq_idx_t'(lq_tail_d[squash_i.tid]);
    lsu_squash_d.lq_none = lq_tail_d[squash_i.tid] == lq_tail_q[squash_i.tid];
    lsu_squash_d.sq_tail = sq_idx_t'(sq_tail_d[squash_i.tid]);
    lsu_squash_d.sq_none = sq_tail_d[squash_i.tid] == sq_tail_q[squash_i.tid];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_head_q    <= '0;
      lq_tail_q    <= '0;
      sq_head_q    <= '0;
      sq_rel_q     <= '0;
      sq_tail_q    <= '0;
      lq_room_q    <= '0;
      sq_room_q    <= '0;
      lsu_squash_q <= '0;
    end else begin
      lq_head_q    <= lq_head_d;
      lq_tail_q    <= lq_tail_d;
      sq_head_q    <= sq_head_d;
      sq_rel_q     <= sq_rel_d;
      sq_tail_q    <= sq_tail_d;
      lq_room_q    <= lq_room_d;
      sq_room_q    <= sq_room_d;
      lsu_squash_q <= lsu_squash_d;
    end
  end

  assign lq_room_o    = lq_room_q;
  assign sq_room_o    = sq_room_q;
  assign lsu_squash_o = lsu_squash_q;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      lq_tail_o[t] = lq_idx_t'(lq_tail_q[t]);
      sq_tail_o[t] = sq_idx_t'(sq_tail_q[t]);
      sq_any_o[t]  = sq_tail_q[t] != sq_head_q[t];
    end
  end

`ifndef SYNTHESIS
  // Keep the pointers within one queue length, and releases and drains within
  // what the thread holds
  logic pointer_wrap;

  always_comb begin
    pointer_wrap = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int signed sq_unreleased;
      int signed sq_released;
      int signed lq_held;
      lq_held = int'(lq_ptr_t'(lq_tail_q[t] - lq_head_q[t]));
      sq_unreleased = int'(sq_ptr_t'(sq_tail_q[t] - sq_rel_q[t]));
      sq_released = int'(sq_ptr_t'(sq_rel_q[t] - sq_head_q[t]));
      pointer_wrap  = pointer_wrap || (lq_held > LQ_PER_THREAD) ||
                      (sq_unreleased + sq_released > SQ_PER_THREAD) ||
                      (int'(st_release_i[t]) > sq_unreleased) ||
                      (int'(st_drain_i[t]) > sq_released + int'(st_release_i[t])) ||
                      (int'(lq_ptr_t'(lq_head_d[t] - lq_head_q[t])) > lq_held);
    end
  end

  `RKS_ASSERT_INV(a_pointer_range, !pointer_wrap)
`endif

endmodule
