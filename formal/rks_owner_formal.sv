// Register ownership proof harness across rks_rob, rks_free and rks_ckpt

`include "rks_defines.svh"

module rks_owner_formal
  import rks_pkg::*;
  import rks_rob_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         pick_valid_i,
    input tid_t                         pick_tid_i,
    input logic      [   GRP_CNT_W-1:0] pick_count_i,
    input logic      [   GRP_CNT_W-1:0] pick_regs_i,
    input logic      [RENAME_WIDTH-1:0] dst_i,
    input areg_idx_t [RENAME_WIDTH-1:0] areg_i,
    input logic      [RENAME_WIDTH-1:0] branch_i,
    input logic      [RENAME_WIDTH-1:0] exc_i,
    input complete_t                    complete_i,
    input br_res_t                      br_ex_i
);

  localparam int unsigned FAIR = 3;
  localparam int unsigned FAIR_W = $clog2(FAIR + 1);
  localparam int unsigned SLOT_W = $clog2(RENAME_WIDTH);

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  cfg_t                                             cfg;
  rn1_sum_t                                         rn1_sum;
  rn_uop_t       [RENAME_WIDTH-1:0]                 ds_uop;
  complete_t     [   NUM_PORTS-1:0]                 complete;
  robid_t        [ NUM_THREADS-1:0]                 tail;
  robid_t        [ NUM_THREADS-1:0]                 head;
  part_t         [ NUM_THREADS-1:0]                 part;
  tmask_t                                           active;
  logic                                             drain;
  logic          [ NUM_THREADS-1:0][ ROB_CNT_W-1:0] release_count;
  squash_t                                          squash;
  redirect_t     [ NUM_THREADS-1:0]                 redirect;
  commit_t       [COMMIT_WIDTH-1:0]                 commit;
  walk_t         [  WALK_WIDTH-1:0]                 walk;
  tmask_t                                           walk_busy;
  map_copy_t                                        map_copy;
  logic          [ NUM_THREADS-1:0][           2:0] st_release;
  csr_rsp_t                                         csr_rsp;
  fp_csr_t       [ NUM_THREADS-1:0]                 fp_csr;
  logic          [COMMIT_WIDTH-1:0]                 cmt_valid;
  commit_trace_t [COMMIT_WIDTH-1:0]                 cmt;

  pick_t                                            pick;
  preg_alloc_t   [RENAME_WIDTH-1:0]                 alloc;
  logic          [   GRP_CNT_W-1:0]                 int_pop;
  preg_t         [RENAME_WIDTH-1:0]                 int_head;
  preg_t         [RENAME_WIDTH-1:0]                 fp_head;
  logic          [ NUM_THREADS-1:0][ GRP_CNT_W-1:0] int_limit;
  logic          [ NUM_THREADS-1:0][ GRP_CNT_W-1:0] fp_limit;
  logic          [  PREG_CNT_W-1:0]                 int_free;
  logic          [  PREG_CNT_W-1:0]                 fp_free;
  logic          [ NUM_THREADS-1:0][PREG_CNT_W-1:0] int_occ;
  logic          [ NUM_THREADS-1:0][PREG_CNT_W-1:0] fp_occ;

  tmask_t                                           ckpt_avail;
  ckpt_id_t                                         ckpt_next_id;
  ckpt_take_t                                       take;
  br_res_t                                          br_res_q;
  restore_t                                         restore;

  always_comb begin
    cfg           = '0;
    cfg.thread_en = '1;
  end

  always_comb begin
    complete            = '0;
    complete[PORT_ALU0] = complete_i;
  end

  rks_rob u_rob (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .rn1_sum_i         (rn1_sum),
      .ds_uop_i          (ds_uop),
      .complete_i        (complete),
      .refetch_i         ('0),
      .br_ex_i           (br_ex_i),
      .tail_o            (tail),
      .head_o            (head),
      .part_o            (part),
      .active_o          (active),
      .drain_o           (drain),
      .release_o         (release_count),
      .squash_o          (squash),
      .redirect_o        (redirect),
      .commit_o          (commit),
      .walk_o            (walk),
      .walk_busy_o       (walk_busy),
      .map_copy_o        (map_copy),
      .st_release_o      (st_release),
      .st_release_ready_i('1),
      .st_drain_i        ('0),
      .irq_i             ('0),
      .csr_req_i         ('0),
      .csr_rsp_o         (csr_rsp),
      .fp_csr_o          (fp_csr),
      .cmt_valid_o       (cmt_valid),
      .cmt_o             (cmt)
  );

  rks_free u_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .active_i   (active),
      .pick_i     (pick),
      .int_pop_i  (int_pop),
      .fp_pop_i   ('0),
      .alloc_i    (alloc),
      .rn1_tid_i  (rn1_sum.tid),
      .squash_i   (squash),
      .int_head_o (int_head),
      .fp_head_o  (fp_head),
      .int_limit_o(int_limit),
      .fp_limit_o (fp_limit),
      .commit_i   (commit),
      .walk_i     (walk),
      .restore_i  (restore),
      .int_free_o (int_free),
      .fp_free_o  (fp_free),
      .int_occ_o  (int_occ),
      .fp_occ_o   (fp_occ)
  );

  rks_ckpt u_ckpt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .avail_o       (ckpt_avail),
      .next_id_o     (ckpt_next_id),
      .take_i        (take),
      .alloc_i       (alloc),
      .br_ex_i       (br_ex_i),
      .br_res_i      (br_res_q),
      .squash_i      (squash),
      .walk_i        (walk),
      .restore_o     (restore),
      .restore_mask_o()
  );

  logic [ROB_SIZE-1:0] live;
  logic [ROB_SIZE-1:0] done;
  tid_t [ROB_SIZE-1:0] entry_tid;
  preg_t [ROB_SIZE-1:0] entry_preg;
  logic [ROB_SIZE-1:0] held;
  robid_t [NUM_THREADS-1:0] check_head;

  rks_rob_check u_check (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ds_uop_i  (ds_uop),
      .complete_i(complete),
      .squash_i  (squash),
      .commit_i  (commit),
      .walk_i    (walk),
      .active_i  (active),
      .live_o    (live),
      .done_o    (done),
      .tid_o     (entry_tid),
      .preg_o    (entry_preg),
      .held_o    (held),
      .head_o    (check_head)
  );

  // Hold reset for the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // RN0 pick and RN1 rename
  // ---------------------------------------------------------------------------
  always_comb begin
    pick          = '0;
    pick.valid    = pick_valid_i;
    pick.tid      = pick_tid_i;
    pick.count    = pick_count_i;
    pick.int_regs = pick_regs_i;
  end

  logic                        rn1_valid_q;
  tid_t                        rn1_tid_q;
  logic     [   GRP_CNT_W-1:0] rn1_count_q;
  logic     [   GRP_CNT_W-1:0] rn1_regs_q;
  logic                        rn1_live;
  int_map_t [ NUM_THREADS-1:0] map_q;
  int_map_t                    rn1_map;
  int_map_t                    take_map;
  preg_t    [RENAME_WIDTH-1:0] rn1_preg;
  preg_t    [RENAME_WIDTH-1:0] rn1_old;
  logic     [RENAME_WIDTH-1:0] rn1_dst;
  logic     [RENAME_WIDTH-1:0] rn1_branch;
  logic     [      SLOT_W-1:0] branch_slot;
  logic                        branch_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rn1_valid_q <= 1'b0;
      rn1_tid_q   <= '0;
      rn1_count_q <= '0;
      rn1_regs_q  <= '0;
    end else begin
      rn1_valid_q <= pick_valid_i;
      rn1_tid_q   <= pick_tid_i;
      rn1_count_q <= pick_count_i;
      rn1_regs_q  <= pick_regs_i;
    end
  end

  assign rn1_live = rn1_valid_q && !(squash.valid && (squash.tid == rn1_tid_q));

  // Take the queue heads in order, read the old mappings through the group
  // and find the checkpointed branch
  always_comb begin
    int unsigned taken;
    rn1_map     = map_q[rn1_tid_q];
    take_map    = rn1_map;
    taken       = 0;
    branch_any  = 1'b0;
    branch_slot = '0;
    for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
      rn1_dst[s]    = rn1_valid_q && (GRP_CNT_W'(s) < rn1_count_q) && dst_i[s];
      rn1_branch[s] = rn1_valid_q && (GRP_CNT_W'(s) < rn1_count_q) && branch_i[s];
      rn1_preg[s]   = int_head[taken];
      rn1_old[s]    = rn1_map[areg_i[s]-1];
      if (rn1_dst[s]) begin
        rn1_map[areg_i[s]-1] = int_head[taken];
        taken                = taken + 1;
      end
      if (rn1_branch[s] && !branch_any) begin
        branch_any  = 1'b1;
        branch_slot = SLOT_W'(s);
        take_map    = rn1_map;
      end
    end
    int_pop = rn1_valid_q ? GRP_CNT_W'(taken) : '0;
  end

  always_comb begin
    for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
      alloc[s]        = '0;
      alloc[s].valid  = rn1_dst[s];
      alloc[s].tid    = rn1_tid_q;
      alloc[s].rclass = RC_INT;
      alloc[s].preg   = rn1_preg[s];
    end
    rn1_sum       = '0;
    rn1_sum.valid = rn1_valid_q;
    rn1_sum.tid   = rn1_tid_q;
    rn1_sum.count = rn1_count_q;
  end

  // Take a checkpoint for the first branch of the group when one is free
  always_comb begin
    robid_t mask;
    robid_t branch_robid;
    mask          = part[rn1_tid_q].mask;
    branch_robid  = rob_step(tail[rn1_tid_q], robid_t'(branch_slot), mask);
    take          = '0;
    take.valid    = rn1_valid_q && branch_any && ckpt_avail[rn1_tid_q];
    take.tid      = rn1_tid_q;
    take.int_map  = take_map;
    take.robid    = branch_robid;
    take.rob_tail = rob_step(branch_robid, robid_t'(1), mask);
    take.slot     = branch_slot;
  end

  // Write the speculative maps: RN1, then restores, walks and trap copies
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NUM_THREADS; t++) begin
        for (int unsigned e = 0; e < NUM_AREG_INT; e++) begin
          map_q[t][e] <= preg_t'(t * NUM_AREG_INT + e);
        end
      end
    end else begin
      if (rn1_live) begin
        map_q[rn1_tid_q] <= rn1_map;
      end
      if (restore.valid) begin
        map_q[restore.tid] <= restore.int_map;
      end
      for (int unsigned w = 0; w < WALK_WIDTH; w++) begin
        if (walk[w].valid && walk[w].map_write) begin
          map_q[walk[w].tid][walk[w].areg-1] <= walk[w].preg_old;
        end
      end
      if (map_copy.valid) begin
        map_q[map_copy.tid] <= map_copy.int_map;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DS
  // ---------------------------------------------------------------------------
  logic                         ds_valid_q;
  tid_t                         ds_tid_q;
  robid_t                       ds_tail_q;
  robid_t                       ds_mask_q;
  logic      [   GRP_CNT_W-1:0] ds_count_q;
  logic      [RENAME_WIDTH-1:0] ds_dst_q;
  logic      [RENAME_WIDTH-1:0] ds_branch_q;
  logic      [RENAME_WIDTH-1:0] ds_exc_q;
  preg_t     [RENAME_WIDTH-1:0] ds_preg_q;
  preg_t     [RENAME_WIDTH-1:0] ds_old_q;
  areg_idx_t [RENAME_WIDTH-1:0] ds_areg_q;
  logic                         ds_ckpt_q;
  ckpt_id_t                     ds_ckpt_id_q;
  logic      [      SLOT_W-1:0] ds_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ds_valid_q <= 1'b0;
    end else begin
      ds_valid_q <= rn1_live;
    end
  end

  always_ff @(posedge clk_i) begin
    ds_tid_q     <= rn1_tid_q;
    ds_tail_q    <= tail[rn1_tid_q];
    ds_mask_q    <= part[rn1_tid_q].mask;
    ds_count_q   <= rn1_count_q;
    ds_dst_q     <= rn1_dst;
    ds_branch_q  <= rn1_branch;
    ds_exc_q     <= exc_i;
    ds_preg_q    <= rn1_preg;
    ds_old_q     <= rn1_old;
    ds_areg_q    <= areg_i;
    ds_ckpt_q    <= take.valid;
    ds_ckpt_id_q <= ckpt_next_id;
    ds_slot_q    <= branch_slot;
  end

  always_comb begin
    for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
      ds_uop[s]             = '0;
      ds_uop[s].valid       = ds_valid_q && (GRP_CNT_W'(s) < ds_count_q);
      ds_uop[s].tid         = ds_tid_q;
      ds_uop[s].robid       = rob_step(ds_tail_q, robid_t'(s), ds_mask_q);
      ds_uop[s].uclass      = ds_branch_q[s] ? UC_BRANCH : UC_ALU;
      ds_uop[s].pdst.valid  = ds_dst_q[s];
      ds_uop[s].pdst.rclass = RC_INT;
      ds_uop[s].pdst.preg   = ds_preg_q[s];
      ds_uop[s].pdst_old    = ds_old_q[s];
      ds_uop[s].adst.valid  = ds_dst_q[s];
      ds_uop[s].adst.rclass = RC_INT;
      ds_uop[s].adst.idx    = ds_areg_q[s];
      ds_uop[s].exc_valid   = ds_exc_q[s];
      ds_uop[s].exc_cause   = EXC_ILLEGAL_INSN;
      ds_uop[s].ckpt_valid  = ds_ckpt_q && (SLOT_W'(s) == ds_slot_q) && ds_branch_q[s];
      ds_uop[s].ckpt_id     = ds_ckpt_id_q;
      ds_uop[s].ckpt_none   = ds_branch_q[s] && !ds_uop[s].ckpt_valid;
    end
  end

  // Keep the checkpoint of each branch entry for its resolution
  logic     [ROB_SIZE-1:0]             entry_ckpt_q;
  ckpt_id_t [ROB_SIZE-1:0]             entry_ckpt_id_q;
  logic     [ROB_SIZE-1:0]             branch_q;
  logic     [ROB_SIZE-1:0]             resolved_q;
  logic     [ROB_SIZE-1:0][FAIR_W-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      branch_q   <= '0;
      resolved_q <= '0;
      age_q      <= '0;
    end else begin
      for (int unsigned i = 0; i < ROB_SIZE; i++) begin
        if (live[i] && !done[i] && !(complete_i.valid && (complete_i.robid == robid_t'(i)))) begin
          age_q[i] <= age_q[i] + 1'b1;
        end else begin
          age_q[i] <= '0;
        end
      end
      if (br_ex_i.valid) begin
        resolved_q[br_ex_i.robid] <= 1'b1;
      end
      for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
        if (ds_uop[s].valid) begin
          branch_q[ds_uop[s].robid]   <= ds_branch_q[s];
          resolved_q[ds_uop[s].robid] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
      if (ds_uop[s].valid) begin
        entry_ckpt_q[ds_uop[s].robid]    <= ds_uop[s].ckpt_valid;
        entry_ckpt_id_q[ds_uop[s].robid] <= ds_ckpt_id_q;
      end
    end
  end

  // Register the resolution for the checkpoints as ALU0 does, dropping a
  // branch that the squash of this cycle kills
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      br_res_q <= '0;
    end else begin
      br_res_q <= (br_ex_i.valid && !squash_hit(squash, br_ex_i.tid, br_ex_i.robid)) ? br_ex_i : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbor constraints
  // ---------------------------------------------------------------------------
  logic   [NUM_THREADS-1:0][ROB_CNT_W-1:0] used_q;
  tmask_t                                  squashed_q;
  tmask_t                                  walk_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q      <= '0;
      squashed_q  <= '0;
      walk_busy_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_THREADS; t++) begin
        used_q[t] <= used_q[t] - release_count[t] +
            ((rn1_live && (rn1_tid_q == tid_t'(t))) ? ROB_CNT_W'(rn1_count_q) : '0);
        squashed_q[t] <= squash.valid && (squash.tid == tid_t'(t));
      end
      walk_busy_q <= walk_busy;
    end
  end

  always_comb begin
    int unsigned dsts;
    int unsigned branches;
    assume (rst_ni == started_q);

    // Picks name one to four uops within the free list's limit and the ROB
    // credits, and wait out squashes, walks and the group at RN1
    if (pick_valid_i) begin
      assume (pick_count_i != '0);
      assume (pick_count_i <= GRP_CNT_W'(RENAME_WIDTH));
      assume (pick_regs_i <= int_limit[pick_tid_i]);
      assume (pick_regs_i <= pick_count_i);
      assume (!walk_busy[pick_tid_i] && !walk_busy_q[pick_tid_i]);
      assume (!squashed_q[pick_tid_i]);
      assume (!(squash.valid && (squash.tid == pick_tid_i)));
      assume (int'(used_q[pick_tid_i]) + int'(pick_count_i) + (rn1_valid_q ? int'(rn1_count_q) : 0)
              <= int'(part[pick_tid_i].mask));
    end

    // The RN1 group has as many destinations as were promised, in x1 to the
    // last renamed register, and at most one branch
    dsts     = 0;
    branches = 0;
    for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
      if (rn1_valid_q && (GRP_CNT_W'(s) < rn1_count_q)) begin
        dsts += int'(dst_i[s]);
        branches += int'(branch_i[s]);
        assume (!dst_i[s] || ((areg_i[s] != '0) && (int'(areg_i[s]) <= int'(NUM_AREG_INT))));
        assume (!(dst_i[s] && branch_i[s]));
      end
    end
    if (rn1_valid_q) begin
      assume (dsts == int'(rn1_regs_q));
      assume (branches <= 1);
    end

    // Completions name live, written entries once, branches after their
    // resolution
    if (complete_i.valid) begin
      assume (live[complete_i.robid] && !done[complete_i.robid]);
      assume (entry_tid[complete_i.robid] == complete_i.tid);
      assume (!branch_q[complete_i.robid] || resolved_q[complete_i.robid]);
      assume (!(br_ex_i.valid && (br_ex_i.robid == complete_i.robid)));
      assume (!complete_i.exc_valid);
    end

    // Every live entry completes within FAIR cycles
    for (int unsigned i = 0; i < ROB_SIZE; i++) begin
      assume (age_q[i] < FAIR_W'(FAIR));
    end

    // A branch resolves once, while live, with the checkpoint it took
    if (br_ex_i.valid) begin
      assume (live[br_ex_i.robid] && !done[br_ex_i.robid]);
      assume (branch_q[br_ex_i.robid] && !resolved_q[br_ex_i.robid]);
      assume (entry_tid[br_ex_i.robid] == br_ex_i.tid);
      assume (br_ex_i.ckpt_valid == entry_ckpt_q[br_ex_i.robid]);
      assume (br_ex_i.ckpt_id == entry_ckpt_id_q[br_ex_i.robid]);
    end
  end

  // ---------------------------------------------------------------------------
  // Ownership: every register is exactly one of free, committed and in flight
  // ---------------------------------------------------------------------------
  logic [NUM_PREG_INT-1:0] own_free;
  logic [NUM_PREG_INT-1:0] own_committed;
  logic [NUM_PREG_INT-1:0] own_flight;
  logic [NUM_PREG_INT-1:0] own_twice;

  always_comb begin
    own_free      = u_free.u_int_list.bitmap_q;
    own_committed = '0;
    own_flight    = '0;
    own_twice     = '0;
    for (int unsigned i = 0; i < PREPICK_DEPTH; i++) begin
      if (i < int'(u_free.u_int_list.count_q)) begin
        if (own_free[u_free.u_int_list.queue_q[i]]) begin
          own_twice[u_free.u_int_list.queue_q[i]] = 1'b1;
        end
        own_free[u_free.u_int_list.queue_q[i]] = 1'b1;
      end
    end
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      for (int unsigned e = 0; e < NUM_AREG_INT; e++) begin
        if (own_committed[u_rob.int_cmap[t][e]]) begin
          own_twice[u_rob.int_cmap[t][e]] = 1'b1;
        end
        own_committed[u_rob.int_cmap[t][e]] = 1'b1;
      end
    end
    for (int unsigned i = 0; i < ROB_SIZE; i++) begin
      if (held[i] && u_check.dst_q[i]) begin
        if (own_flight[entry_preg[i]]) begin
          own_twice[entry_preg[i]] = 1'b1;
        end
        own_flight[entry_preg[i]] = 1'b1;
      end
    end
    for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
      if (ds_valid_q && (GRP_CNT_W'(s) < ds_count_q) && ds_dst_q[s]) begin
        if (own_flight[ds_preg_q[s]]) begin
          own_twice[ds_preg_q[s]] = 1'b1;
        end
        own_flight[ds_preg_q[s]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_owner_once : assert (own_twice == '0);
      a_owner_one_kind :
      assert (((own_free & own_committed) | (own_free & own_flight) |
                                 (own_committed & own_flight)) == '0);
      a_owner_every : assert ((own_free | own_committed | own_flight) == '1);
    end
  end

`ifndef RKS_OWNER_REUSE
  // Show that restores, walk frees and traps are reachable
  always_comb begin
    if (started_q) begin
      cover (restore.valid && (restore.int_count != '0));
      cover (walk[0].valid);
      cover (commit[0].valid && commit[0].trap);
      cover (commit[0].valid && commit[0].dst_valid);
    end
  end
`endif

`ifdef RKS_OWNER_CHECK
  // ---------------------------------------------------------------------------
  // Ownership per register, with its lemmas
  // ---------------------------------------------------------------------------
  logic [RENAME_WIDTH-1:0] ds_dst;
  logic [RENAME_WIDTH-1:0] rn1_alloc;

  always_comb begin
    for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
      ds_dst[s]    = ds_valid_q && (GRP_CNT_W'(s) < ds_count_q) && ds_dst_q[s];
      rn1_alloc[s] = rn1_live && rn1_dst[s];
    end
  end

  rks_owner_check u_own (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .free_bitmap_i(u_free.u_int_list.bitmap_q),
      .free_queue_i (u_free.u_int_list.queue_q),
      .free_count_i (u_free.u_int_list.count_q),
      .cmap_i       (u_rob.int_cmap),
      .spec_map_i   (map_q),
      .entry_held_i (held),
      .entry_dst_i  (u_check.dst_q),
      .entry_preg_i (entry_preg),
      .ds_dst_i     (ds_dst),
      .ds_preg_i    (ds_preg_q),
      .ckpt_valid_i (u_ckpt.valid_q),
      .ckpt_vec_i   (u_ckpt.u_int_vec.vec_q),
      .alloc_i      (rn1_alloc),
      .alloc_preg_i (rn1_preg),
      .ds_uop_i     (ds_uop),
      .commit_i     (commit),
      .walk_i       (walk),
      .restore_i    (restore)
  );
`endif

`ifdef RKS_OWNER_REUSE
  // ---------------------------------------------------------------------------
  // Reuse: every register allocated, freed and allocated again
  // ---------------------------------------------------------------------------
  logic [NUM_PREG_INT-1:0] reuse_alloc;
  logic [NUM_PREG_INT-1:0] reuse_free;
  logic [NUM_PREG_INT-1:0] allocated_q;
  logic [NUM_PREG_INT-1:0] freed_q;
  logic [NUM_PREG_INT-1:0] reused_q;

  // Collect the cycle's allocations and frees per register
  always_comb begin
    reuse_alloc = '0;
    reuse_free  = '0;
    for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
      if (rn1_live && rn1_dst[s]) begin
        reuse_alloc[rn1_preg[s]] = 1'b1;
      end
    end
    for (int unsigned c = 0; c < COMMIT_WIDTH; c++) begin
      if (commit[c].valid && commit[c].dst_valid && !commit[c].trap) begin
        reuse_free[commit[c].preg_old] = 1'b1;
      end
    end
    for (int unsigned w = 0; w < WALK_WIDTH; w++) begin
      if (walk[w].valid) begin
        reuse_free[walk[w].preg] = 1'b1;
      end
    end
    if (restore.valid) begin
      reuse_free = reuse_free | restore.int_free;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
      freed_q     <= '0;
      reused_q    <= '0;
    end else begin
      allocated_q <= allocated_q | reuse_alloc;
      freed_q     <= freed_q | (reuse_free & allocated_q);
      reused_q    <= reused_q | (reuse_alloc & freed_q);
    end
  end

`ifdef RKS_REUSE_WITNESS
  // Ask for a trace that reuses one of the registers of a mask as a failure
  // of this assertion, because the ABC engines take no cover points
  always_comb begin
    if (started_q) begin
      a_not_reused : assert ((reused_q & NUM_PREG_INT'(`RKS_REUSE_WITNESS)) == '0);
    end
  end
`else
`ifndef RKS_REUSE_POINTS
`define RKS_REUSE_POINTS '1
`endif
  localparam logic [NUM_PREG_INT-1:0] REUSE_POINTS = NUM_PREG_INT'(`RKS_REUSE_POINTS);

  // Keep each point reached once it is, so that the task can skip the first
  // steps and still find every register at its last step. A task can take
  // a mask of registers, so that each solver call stays small.
  for (genvar r = 0; r < NUM_PREG_INT; r++) begin : g_reuse
    if (REUSE_POINTS[r]) begin : g_point
      always_comb begin
        if (started_q) begin
          c_reuse : cover (reused_q[r]);
        end
      end
    end
  end
`endif
`endif

endmodule
