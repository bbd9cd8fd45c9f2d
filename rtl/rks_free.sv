// Free lists, occupancy and reserve

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_free
  import rks_pkg::*;
(
    input  logic                                           clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  tmask_t                                         active_i,
    // Only the register fields of the pick, commit, walk and restore records are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  pick_t                                          pick_i,
    input  logic        [   GRP_CNT_W-1:0]                 int_pop_i,
    input  logic        [   GRP_CNT_W-1:0]                 fp_pop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  preg_alloc_t [RENAME_WIDTH-1:0]                 alloc_i,
    input  tid_t                                           rn1_tid_i,
    // Only the valid flag and thread of the squash are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  squash_t                                        squash_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output preg_t       [RENAME_WIDTH-1:0]                 int_head_o,
    output preg_t       [RENAME_WIDTH-1:0]                 fp_head_o,
    output logic        [ NUM_THREADS-1:0][ GRP_CNT_W-1:0] int_limit_o,
    output logic        [ NUM_THREADS-1:0][ GRP_CNT_W-1:0] fp_limit_o,
    output logic        [ NUM_THREADS-1:0][ GRP_CNT_W-1:0] int_limit_unpromised_o,
    output logic        [ NUM_THREADS-1:0][ GRP_CNT_W-1:0] fp_limit_unpromised_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  commit_t     [COMMIT_WIDTH-1:0]                 commit_i,
    input  walk_t       [  WALK_WIDTH-1:0]                 walk_i,
    input  restore_t                                       restore_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [  PREG_CNT_W-1:0]                 int_free_o,
    output logic        [  PREG_CNT_W-1:0]                 fp_free_o,
    output logic        [ NUM_THREADS-1:0][PREG_CNT_W-1:0] int_occ_o,
    output logic        [ NUM_THREADS-1:0][PREG_CNT_W-1:0] fp_occ_o
);

  localparam int unsigned NUM_PUSH = COMMIT_WIDTH + WALK_WIDTH;

  logic  [RENAME_WIDTH-1:0] int_alloc_valid;
  logic  [RENAME_WIDTH-1:0] fp_alloc_valid;
  tid_t  [RENAME_WIDTH-1:0] alloc_tid;
  preg_t [RENAME_WIDTH-1:0] alloc_preg;
  logic  [    NUM_PUSH-1:0] int_push_valid;
  logic  [    NUM_PUSH-1:0] fp_push_valid;
  tid_t  [    NUM_PUSH-1:0] push_tid;
  preg_t [    NUM_PUSH-1:0] push_preg;
  logic  [   GRP_CNT_W-1:0] int_promise;
  logic                     rn1_drop;
  logic  [   GRP_CNT_W-1:0] int_pop;

  // Ignore the RN1 group of a thread squashed in this cycle, so that its
  // registers stay at the queue head
  assign rn1_drop = squash_i.valid && (squash_i.tid == rn1_tid_i);
  assign int_pop  = rn1_drop ? '0 : int_pop_i;

  // Split allocations by class
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      int_alloc_valid[k] = alloc_i[k].valid && !rn1_drop && (alloc_i[k].rclass == RC_INT);
      fp_alloc_valid[k]  = alloc_i[k].valid && !rn1_drop && (alloc_i[k].rclass == RC_FP);
      alloc_tid[k]       = alloc_i[k].tid;
      alloc_preg[k]      = alloc_i[k].preg;
    end
  end

  // Collect commit and walk frees. A trap slot retires nothing, so it frees
  // nothing either.
  always_comb begin
    for (int c = 0; c < COMMIT_WIDTH; c++) begin
      int_push_valid[c] = commit_i[c].valid && commit_i[c].dst_valid && !commit_i[c].trap &&
                          (commit_i[c].rclass == RC_INT);
      fp_push_valid[c]  = commit_i[c].valid && commit_i[c].dst_valid && !commit_i[c].trap &&
                          (commit_i[c].rclass == RC_FP);
      push_tid[c] = commit_i[c].tid;
      push_preg[c] = commit_i[c].preg_old;
    end
    for (int w = 0; w < WALK_WIDTH; w++) begin
      int_push_valid[COMMIT_WIDTH+w] = walk_i[w].valid && (walk_i[w].rclass == RC_INT);
      fp_push_valid[COMMIT_WIDTH+w]  = walk_i[w].valid && (walk_i[w].rclass == RC_FP);
      push_tid[COMMIT_WIDTH+w]       = walk_i[w].tid;
      push_preg[COMMIT_WIDTH+w]      = walk_i[w].preg;
    end
  end

  // Registers promised to this cycle's pick
  assign int_promise = pick_i.valid ? pick_i.int_regs : '0;

  // Integer list
  rks_free_list #(
      .NUM_REGS (NUM_PREG_INT),
      .NUM_FIXED(NUM_THREADS * NUM_AREG_INT),
      .NUM_PUSH (NUM_PUSH)
  ) u_int_list (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .active_i          (active_i),
      .promise_i         (int_promise),
      .pop_i             (int_pop),
      .pop_tid_i         (rn1_tid_i),
      .alloc_valid_i     (int_alloc_valid),
      .alloc_tid_i       (alloc_tid),
      .alloc_preg_i      (alloc_preg),
      .push_valid_i      (int_push_valid),
      .push_tid_i        (push_tid),
      .push_preg_i       (push_preg),
      .restore_valid_i   (restore_i.valid),
      .restore_tid_i     (restore_i.tid),
      .restore_vec_i     (restore_i.int_free),
      .restore_count_i   (restore_i.int_count),
      .head_o            (int_head_o),
      .limit_o           (int_limit_o),
      .limit_unpromised_o(int_limit_unpromised_o),
      .free_o            (int_free_o),
      .occ_o             (int_occ_o)
  );

  // FP list
  if (HAS_FP) begin : g_fp
    logic [GRP_CNT_W-1:0] fp_promise;
    logic [GRP_CNT_W-1:0] fp_pop;

    assign fp_promise = pick_i.valid ? pick_i.fp_regs : '0;
    assign fp_pop     = rn1_drop ? '0 : fp_pop_i;

    rks_free_list #(
        .NUM_REGS (NUM_PREG_FP),
        .NUM_FIXED(NUM_THREADS * NUM_AREG_FP),
        .NUM_PUSH (NUM_PUSH)
    ) u_fp_list (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .active_i          (active_i),
        .promise_i         (fp_promise),
        .pop_i             (fp_pop),
        .pop_tid_i         (rn1_tid_i),
        .alloc_valid_i     (fp_alloc_valid),
        .alloc_tid_i       (alloc_tid),
        .alloc_preg_i      (alloc_preg),
        .push_valid_i      (fp_push_valid),
        .push_tid_i        (push_tid),
        .push_preg_i       (push_preg),
        .restore_valid_i   (restore_i.valid),
        .restore_tid_i     (restore_i.tid),
        .restore_vec_i     (restore_i.fp_free),
        .restore_count_i   (restore_i.fp_count),
        .head_o            (fp_head_o),
        .limit_o           (fp_limit_o),
        .limit_unpromised_o(fp_limit_unpromised_o),
        .free_o            (fp_free_o),
        .occ_o             (fp_occ_o)
    );
  end else begin : g_no_fp
    assign fp_head_o = '0;
    assign fp_limit_o = '0;
    assign fp_limit_unpromised_o = '0;
    assign fp_free_o = '0;
    assign fp_occ_o = '0;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (!HAS_FP) begin : g_no_fp_chk
    `RKS_ASSERT_INV(a_no_fp_pop, fp_pop_i == '0)
    `RKS_ASSERT_INV(a_no_fp_alloc, fp_alloc_valid == '0)
    `RKS_ASSERT_INV(a_no_fp_free, fp_push_valid == '0)
  end

  for (genvar k = 0; k < RENAME_WIDTH; k++) begin : g_alloc_chk
    `RKS_ASSERT_INV(a_alloc_rn1_thread, !alloc_i[k].valid || (alloc_i[k].tid == rn1_tid_i))
  end

endmodule
