// Branch checkpoints

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_ckpt
  import rks_pkg::*;
(
    input  logic                           clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output tmask_t                         avail_o,
    output ckpt_id_t                       next_id_o,
    // The FP map is not stored in builds without FP, and walk map fields are
    // not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ckpt_take_t                     take_i,
    input  preg_alloc_t [RENAME_WIDTH-1:0] alloc_i,
    input  br_res_t                        br_ex_i,
    input  br_res_t                        br_res_i,
    input  squash_t                        squash_i,
    input  walk_t       [  WALK_WIDTH-1:0] walk_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output restore_t                       restore_o,
    output tmask_t                         restore_mask_o
);

  localparam int unsigned HELD_W = $clog2(NUM_CKPT + 1);

  if (NUM_CKPT % 2 != 0) begin : g_pair_check
    $error("rks_ckpt: checkpoint count must be even");
  end

  logic [NUM_CKPT-1:0] valid_q, valid_d;
  tid_t [NUM_CKPT-1:0] owner_q, owner_d;
  robid_t   [NUM_CKPT-1:0] robid_q;
  int_map_t [NUM_CKPT-1:0] int_map_q;
  robid_t   [NUM_CKPT-1:0] rob_tail_q;
  lq_idx_t  [NUM_CKPT-1:0] lq_tail_q;
  sq_idx_t  [NUM_CKPT-1:0] sq_tail_q;
  tmask_t avail_q, avail_d;
  ckpt_id_t next_id_q, next_id_d;

  logic     [NUM_CKPT-1:0] release_ckpt;
  logic     [NUM_CKPT-1:0] take_at;
  logic                    restore_valid;
  logic                    read_valid;
  ckpt_id_t                restore_id;
  logic                    take_live;

  // Drop the take of an RN1 group whose thread is squashed in this cycle
  assign take_live = take_i.valid && !(squash_i.valid && (squash_i.tid == take_i.tid));

  // Decode the take
  always_comb begin
    for (int i = 0; i < NUM_CKPT; i++) begin
      take_at[i] = take_live && (next_id_q == ckpt_id_t'(i));
    end
  end

  // Find released checkpoints: resolved branches and branches the squash
  // kills. A restore's squash starts after its branch, so it kills every
  // younger checkpoint of the owner.
  assign restore_valid = br_res_i.valid && br_res_i.mispredict && br_res_i.ckpt_valid;
  assign restore_id    = br_res_i.ckpt_id;
  assign read_valid    = br_ex_i.valid && br_ex_i.ckpt_valid;

  always_comb begin
    for (int i = 0; i < NUM_CKPT; i++) begin
      release_ckpt[i] = squash_hit(squash_i, owner_q[i], robid_q[i]);
      if (br_res_i.valid && br_res_i.ckpt_valid && (br_res_i.ckpt_id == ckpt_id_t'(i))) begin
        release_ckpt[i] = 1'b1;
      end
      release_ckpt[i] = release_ckpt[i] && valid_q[i];
    end
  end

  // Next table state
  always_comb begin
    for (int i = 0; i < NUM_CKPT; i++) begin
      valid_d[i] = (valid_q[i] && !release_ckpt[i]) || take_at[i];
      owner_d[i] = take_at[i] ? take_i.tid : owner_q[i];
    end
  end

  // Register availability and the next id from the next state
  always_comb begin
    logic [NUM_CKPT-1:0][HELD_W-1:0] sum;
    int                              width;
    // Count the owned checkpoints in a balanced tree
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < NUM_CKPT; i++) begin
        sum[i] = HELD_W'(valid_d[i] && (owner_d[i] == tid_t'(t)));
      end
      width = NUM_CKPT;
      while (width > 1) begin
        for (int i = 0; i < width / 2; i++) begin
          sum[i] = sum[2*i] + sum[2*i+1];
        end
        if (width % 2 != 0) begin
          sum[width/2] = sum[width-1];
        end
        width = (width + 1) / 2;
      end
      avail_d[t] = !(&valid_d) && (sum[0] < HELD_W'(CKPT_PER_THREAD));
    end
    next_id_d = '0;
    for (int i = NUM_CKPT - 1; i >= 0; i--) begin
      if (!valid_d[i]) begin
        next_id_d = ckpt_id_t'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      owner_q   <= '0;
      avail_q   <= '1;
      next_id_q <= '0;
    end else begin
      valid_q   <= valid_d;
      owner_q   <= owner_d;
      avail_q   <= avail_d;
      next_id_q <= next_id_d;
    end
  end

  // Store the branch, maps and tails. Read only while valid, so not reset.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_CKPT; i++) begin
      if (take_at[i]) begin
        robid_q[i]    <= take_i.robid;
        int_map_q[i]  <= take_i.int_map;
        rob_tail_q[i] <= take_i.rob_tail;
        lq_tail_q[i]  <= take_i.lq_tail;
        sq_tail_q[i]  <= take_i.sq_tail;
      end
    end
  end

  assign avail_o   = avail_q;
  assign next_id_o = next_id_q;

  // Allocations and walk frees split by class
  logic  [RENAME_WIDTH-1:0] int_alloc_valid;
  preg_t [RENAME_WIDTH-1:0] alloc_preg;
  tid_t                     alloc_tid;
  logic  [  WALK_WIDTH-1:0] int_walk_valid;
  // Unused in builds without FP
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [RENAME_WIDTH-1:0] fp_alloc_valid;
  logic  [  WALK_WIDTH-1:0] fp_walk_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  tid_t                     walk_tid;
  preg_t [  WALK_WIDTH-1:0] walk_preg;

  // Allocations of a squashed RN1 group are left out as well
  logic  [RENAME_WIDTH-1:0] alloc_live;

  always_comb begin
    alloc_tid = alloc_i[0].tid;
    for (int k = RENAME_WIDTH - 1; k >= 0; k--) begin
      alloc_live[k] = alloc_i[k].valid && !(squash_i.valid && (squash_i.tid == alloc_i[k].tid));
      int_alloc_valid[k] = alloc_live[k] && (alloc_i[k].rclass == RC_INT);
      fp_alloc_valid[k] = alloc_live[k] && (alloc_i[k].rclass == RC_FP);
      alloc_preg[k] = alloc_i[k].preg;
      if (alloc_i[k].valid) begin
        alloc_tid = alloc_i[k].tid;
      end
    end
    walk_tid = walk_i[0].tid;
    for (int w = WALK_WIDTH - 1; w >= 0; w--) begin
      int_walk_valid[w] = walk_i[w].valid && (walk_i[w].rclass == RC_INT);
      fp_walk_valid[w]  = walk_i[w].valid && (walk_i[w].rclass == RC_FP);
      walk_preg[w]      = walk_i[w].preg;
      if (walk_i[w].valid) begin
        walk_tid = walk_i[w].tid;
      end
    end
  end

  // Integer vectors
  logic [    NUM_CKPT-1:0] keep;
  logic [NUM_PREG_INT-1:0] int_restore_vec;
  logic [  PREG_CNT_W-1:0] int_restore_count;

  assign keep = valid_q & ~release_ckpt;

  rks_ckpt_vec #(
      .NUM_REGS(NUM_PREG_INT)
  ) u_int_vec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .live_i         (valid_q),
      .owner_i        (owner_q),
      .keep_i         (keep),
      .take_valid_i   (take_live),
      .take_id_i      (next_id_q),
      .take_slot_i    (take_i.slot),
      .alloc_valid_i  (int_alloc_valid),
      .alloc_tid_i    (alloc_tid),
      .alloc_preg_i   (alloc_preg),
      .walk_valid_i   (int_walk_valid),
      .walk_tid_i     (walk_tid),
      .walk_preg_i    (walk_preg),
      .read_valid_i   (read_valid),
      .read_id_i      (br_ex_i.ckpt_id),
      .restore_valid_i(restore_valid),
      .restore_tid_i  (br_res_i.tid),
      .restore_id_i   (restore_id),
      .restore_vec_o  (int_restore_vec),
      .restore_count_o(int_restore_count)
  );

  fp_map_t                                   fp_restore_map;
  logic     [(HAS_FP ? NUM_PREG_FP : 1)-1:0] fp_restore_vec;
  logic     [                PREG_CNT_W-1:0] fp_restore_count;

  // Copy the checkpoint of the branch in EX, so that a restore in the next
  // cycle drives its payload from flops. The maps and tails of a live
  // checkpoint do not change. The copy is read only under a restore, so it is
  // not reset.
  tid_t                                      restore_tid_q;
  int_map_t                                  restore_int_map_q;
  robid_t                                    restore_rob_tail_q;
  lq_idx_t                                   restore_lq_tail_q;
  sq_idx_t                                   restore_sq_tail_q;

  always_ff @(posedge clk_i) begin
    if (read_valid) begin
      restore_tid_q      <= owner_q[br_ex_i.ckpt_id];
      restore_int_map_q  <= int_map_q[br_ex_i.ckpt_id];
      restore_rob_tail_q <= rob_tail_q[br_ex_i.ckpt_id];
      restore_lq_tail_q  <= lq_tail_q[br_ex_i.ckpt_id];
      restore_sq_tail_q  <= sq_tail_q[br_ex_i.ckpt_id];
    end
  end

  // Restore output. Only the valid flag is combinational, from br_res_i.
  always_comb begin
    restore_o           = '0;
    restore_o.valid     = restore_valid;
    restore_o.tid       = restore_tid_q;
    restore_o.id        = restore_id;
    restore_o.int_map   = restore_int_map_q;
    restore_o.int_free  = int_restore_vec;
    restore_o.int_count = int_restore_count;
    restore_o.rob_tail  = restore_rob_tail_q;
    restore_o.lq_tail   = restore_lq_tail_q;
    restore_o.sq_tail   = restore_sq_tail_q;
    restore_o.fp_map    = fp_restore_map;
    restore_o.fp_free   = fp_restore_vec;
    restore_o.fp_count  = fp_restore_count;
  end

  // Register the thread whose restore comes in the next cycle. rks_iq holds
  // that thread's branches and jumps from ALU0's select in its restore cycle,
  // so that no older one resolves in R + 3, when the restore mark would pick
  // the thread's first correct-path group.
  logic   ex_killed;
  logic   restore_next;
  tmask_t restore_mask_q;
  tmask_t restore_mask_d;

  assign ex_killed = squash_hit(squash_i, br_ex_i.tid, br_ex_i.robid);
  assign restore_next = br_ex_i.valid && br_ex_i.mispredict && br_ex_i.ckpt_valid && !ex_killed;
  assign restore_mask_d = restore_next ? (tmask_t'(1) << br_ex_i.tid) : tmask_t'(0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_mask_q <= '0;
    end else begin
      restore_mask_q <= restore_mask_d;
    end
  end

  assign restore_mask_o = restore_mask_q;

  // FP map and vectors
  if (HAS_FP) begin : g_fp
    fp_map_t [NUM_CKPT-1:0] fp_map_q;
    fp_map_t                restore_fp_map_q;

    always_ff @(posedge clk_i) begin
      for (int i = 0; i < NUM_CKPT; i++) begin
        if (take_at[i]) begin
          fp_map_q[i] <= take_i.fp_map;
        end
      end
      if (read_valid) begin
        restore_fp_map_q <= fp_map_q[br_ex_i.ckpt_id];
      end
    end

    rks_ckpt_vec #(
        .NUM_REGS(HAS_FP ? NUM_PREG_FP : 1)
    ) u_fp_vec (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .live_i         (valid_q),
        .owner_i        (owner_q),
        .keep_i         (keep),
        .take_valid_i   (take_live),
        .take_id_i      (next_id_q),
        .take_slot_i    (take_i.slot),
        .alloc_valid_i  (fp_alloc_valid),
        .alloc_tid_i    (alloc_tid),
        .alloc_preg_i   (alloc_preg),
        .walk_valid_i   (fp_walk_valid),
        .walk_tid_i     (walk_tid),
        .walk_preg_i    (walk_preg),
        .read_valid_i   (read_valid),
        .read_id_i      (br_ex_i.ckpt_id),
        .restore_valid_i(restore_valid),
        .restore_tid_i  (br_res_i.tid),
        .restore_id_i   (restore_id),
        .restore_vec_o  (fp_restore_vec),
        .restore_count_o(fp_restore_count)
    );

    assign fp_restore_map = restore_fp_map_q;
  end else begin : g_no_fp
    assign fp_restore_map   = '0;
    assign fp_restore_vec   = '0;
    assign fp_restore_count = '0;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_THREADS-1:0][HELD_W-1:0] held_q;
  logic                               alloc_mixed;
  logic                               walk_on_restore;
  logic                               walk_mixed;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      held_q[t] = '0;
      for (int i = 0; i < NUM_CKPT; i++) begin
        held_q[t] = held_q[t] + HELD_W'(valid_q[i] && (owner_q[i] == tid_t'(t)));
      end
    end
    alloc_mixed = 1'b0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (alloc_i[k].valid && (alloc_i[k].tid != alloc_tid)) begin
        alloc_mixed = 1'b1;
      end
      if (take_i.valid && alloc_i[k].valid && (alloc_i[k].tid != take_i.tid)) begin
        alloc_mixed = 1'b1;
      end
    end
    walk_mixed = 1'b0;
    for (int w = 0; w < WALK_WIDTH; w++) begin
      if (walk_i[w].valid && (walk_i[w].tid != walk_tid)) begin
        walk_mixed = 1'b1;
      end
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        if (walk_i[w].valid && alloc_live[k] && (walk_i[w].tid == alloc_i[k].tid)) begin
          walk_mixed = 1'b1;
        end
      end
    end
    walk_on_restore = 1'b0;
    for (int w = 0; w < WALK_WIDTH; w++) begin
      if (restore_valid && walk_i[w].valid && (walk_i[w].tid == br_res_i.tid)) begin
        walk_on_restore = 1'b1;
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_chk
    `RKS_ASSERT_INV(a_per_thread_limit, held_q[t] <= HELD_W'(CKPT_PER_THREAD))
  end
  `RKS_ASSERT_INV(a_take_available, !take_i.valid || avail_q[take_i.tid])
  `RKS_ASSERT_INV(a_take_free_id, !take_i.valid || !valid_q[next_id_q])
  `RKS_ASSERT_INV(a_alloc_one_thread, !alloc_mixed)
  `RKS_ASSERT_INV(a_walk_one_thread, !walk_mixed)
  `RKS_ASSERT_INV(
      a_resolve_live,
      !(br_res_i.valid && br_res_i.ckpt_valid) || (valid_q[br_res_i.ckpt_id] && (owner_q[br_res_i.ckpt_id] == br_res_i.tid) && (robid_q[br_res_i.ckpt_id] == br_res_i.robid)))
  `RKS_ASSERT_INV(
      a_restore_squash,
      !restore_valid || (squash_i.valid && (squash_i.tid == br_res_i.tid) && (squash_i.kind == SQ_RESTORE)))
  `RKS_ASSERT_INV(a_no_walk_on_restore, !walk_on_restore)
  `RKS_ASSERT(a_restore_mask,
              restore_mask_q == (restore_valid ? (tmask_t'(1) << br_res_i.tid) : tmask_t'(0)))
  `RKS_ASSERT_INV(a_next_id_free, !(|avail_q) || !valid_q[next_id_q])
`endif

endmodule
