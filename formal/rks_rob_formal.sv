// ROB proof harness

`include "rks_defines.svh"

module rks_rob_formal
  import rks_pkg::*;
  import rks_rob_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input rn1_sum_t                      rn1_sum_i,
    input logic       [RENAME_WIDTH-1:0] dst_valid_i,
    input preg_t      [RENAME_WIDTH-1:0] preg_i,
    input preg_t      [RENAME_WIDTH-1:0] preg_old_i,
    input uop_class_e [RENAME_WIDTH-1:0] uclass_i,
    input logic       [RENAME_WIDTH-1:0] exc_i,
    input complete_t  [   NUM_PORTS-1:0] complete_i,
    input br_res_t                       br_ex_i
);

  // Cycles within which every written, live entry completes
  localparam int unsigned FAIR = 3;
  localparam int unsigned FAIR_W = $clog2(FAIR + 1);

  cfg_t                                            cfg;
  rn_uop_t       [RENAME_WIDTH-1:0]                ds_uop;
  robid_t        [ NUM_THREADS-1:0]                tail;
  robid_t        [ NUM_THREADS-1:0]                head;
  part_t         [ NUM_THREADS-1:0]                part;
  tmask_t                                          active;
  logic                                            drain;
  logic          [ NUM_THREADS-1:0][ROB_CNT_W-1:0] release_count;
  squash_t                                         squash;
  redirect_t     [ NUM_THREADS-1:0]                redirect;
  commit_t       [COMMIT_WIDTH-1:0]                commit;
  walk_t         [  WALK_WIDTH-1:0]                walk;
  tmask_t                                          walk_busy;
  map_copy_t                                       map_copy;
  logic          [ NUM_THREADS-1:0][          2:0] st_release;
  csr_rsp_t                                        csr_rsp;
  fp_csr_t       [ NUM_THREADS-1:0]                fp_csr;
  logic          [COMMIT_WIDTH-1:0]                cmt_valid;
  commit_trace_t [COMMIT_WIDTH-1:0]                cmt;

  // Keep both threads enabled. A repartition needs an empty ROB, which the
  // bounded depth barely reaches.
  always_comb begin
    cfg           = '0;
    cfg.thread_en = '1;
  end

  rks_rob u_rob (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .rn1_sum_i         (rn1_sum_i),
      .ds_uop_i          (ds_uop),
      .complete_i        (complete_i),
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
      .complete_i(complete_i),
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

  // Model RN1 to DS: a live RN1 group writes its entries from the tail in
  // the next cycle
  logic                   rn1_live;
  logic                   ds_valid_q;
  tid_t                   ds_tid_q;
  robid_t                 ds_tail_q;
  robid_t                 ds_mask_q;
  logic   [GRP_CNT_W-1:0] ds_count_q;

  assign rn1_live = rn1_sum_i.valid && !(squash.valid && (squash.tid == rn1_sum_i.tid));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ds_valid_q <= 1'b0;
      ds_tid_q   <= '0;
      ds_tail_q  <= '0;
      ds_mask_q  <= '0;
      ds_count_q <= '0;
    end else begin
      ds_valid_q <= rn1_live;
      ds_tid_q   <= rn1_sum_i.tid;
      ds_tail_q  <= tail[rn1_sum_i.tid];
      ds_mask_q  <= part[rn1_sum_i.tid].mask;
      ds_count_q <= rn1_sum_i.count;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
      ds_uop[s]             = '0;
      ds_uop[s].valid       = ds_valid_q && (GRP_CNT_W'(s) < ds_count_q);
      ds_uop[s].tid         = ds_tid_q;
      ds_uop[s].robid       = rob_step(ds_tail_q, robid_t'(s), ds_mask_q);
      ds_uop[s].uclass      = uclass_i[s];
      ds_uop[s].pdst.valid  = dst_valid_i[s];
      ds_uop[s].pdst.rclass = RC_INT;
      ds_uop[s].pdst.preg   = preg_i[s];
      ds_uop[s].pdst_old    = preg_old_i[s];
      ds_uop[s].exc_valid   = exc_i[s];
      ds_uop[s].exc_cause   = EXC_ILLEGAL_INSN;
    end
  end

  // Count ROB credits as rks_disp does, from RN1 groups and release_o
  logic   [NUM_THREADS-1:0][ROB_CNT_W-1:0] used_q;
  logic   [NUM_THREADS-1:0]                squashed_q;
  tmask_t                                  walk_busy_q;
  tmask_t                                  active_q;
  logic                                    drain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q      <= '0;
      squashed_q  <= '0;
      walk_busy_q <= '0;
      active_q    <= '1;
      drain_q     <= 1'b0;
    end else begin
      for (int unsigned t = 0; t < NUM_THREADS; t++) begin
        used_q[t] <= used_q[t] - release_count[t] +
            ((rn1_live && (rn1_sum_i.tid == tid_t'(t))) ? ROB_CNT_W'(rn1_sum_i.count) : '0);
        squashed_q[t] <= squash.valid && (squash.tid == tid_t'(t));
      end
      walk_busy_q <= walk_busy;
      active_q    <= active;
      drain_q     <= drain;
    end
  end

  // Branch resolution and completion state of each entry
  logic [ROB_SIZE-1:0]             resolved_q;
  logic [ROB_SIZE-1:0]             branch_q;
  logic [ROB_SIZE-1:0][FAIR_W-1:0] age_q;
  logic [ROB_SIZE-1:0]             completing;

  always_comb begin
    completing = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (complete_i[p].valid) begin
        completing[complete_i[p].robid] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolved_q <= '0;
      branch_q   <= '0;
      age_q      <= '0;
    end else begin
      for (int unsigned i = 0; i < ROB_SIZE; i++) begin
        if (live[i] && !done[i] && !completing[i]) begin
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
          resolved_q[ds_uop[s].robid] <= 1'b0;
          branch_q[ds_uop[s].robid]   <= uclass_i[s] == UC_BRANCH;
        end
      end
    end
  end

  // Constrain the neighbors
  always_comb begin
    assume (rst_ni == started_q);

    // RN1 groups fit the partition less one entry, and wait out squashes,
    // walks and drains
    if (rn1_sum_i.valid) begin
      assume (rn1_sum_i.count != '0);
      assume (rn1_sum_i.count <= GRP_CNT_W'(RENAME_WIDTH));
      assume (rn1_sum_i.loads == '0);
      assume (rn1_sum_i.stores == '0);
      assume (active[rn1_sum_i.tid] && active_q[rn1_sum_i.tid]);
      assume (!drain && !drain_q);
      assume (!walk_busy[rn1_sum_i.tid] && !walk_busy_q[rn1_sum_i.tid]);
      assume (!squashed_q[rn1_sum_i.tid]);
      assume (int'(used_q[rn1_sum_i.tid]) + int'(rn1_sum_i.count) <= int'(part[rn1_sum_i.tid].mask));
    end

    // Plain ALU ops, branches and no-ops with distinct destinations
    for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
      assume (uclass_i[s] inside {UC_ALU, UC_BRANCH, UC_NOP});
      if (ds_uop[s].valid && dst_valid_i[s]) begin
        for (int unsigned i = 0; i < ROB_SIZE; i++) begin
          assume (!held[i] || (entry_preg[i] != preg_i[s]));
        end
        for (int unsigned j = 0; j < s; j++) begin
          assume (!ds_uop[j].valid || !dst_valid_i[j] || (preg_i[j] != preg_i[s]));
        end
      end
    end

    // Completions come from ALU0 and the load port. They name live, written
    // entries once, branches only after their resolution, and faults only
    // from the load port.
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      assume (!complete_i[p].valid || (p == 32'(PORT_ALU0)) || (p == 32'(PORT_LOAD)));
      if (complete_i[p].valid) begin
        assume (live[complete_i[p].robid] && !done[complete_i[p].robid]);
        assume (entry_tid[complete_i[p].robid] == complete_i[p].tid);
        assume (!branch_q[complete_i[p].robid] || resolved_q[complete_i[p].robid]);
        assume (!(br_ex_i.valid && (br_ex_i.robid == complete_i[p].robid)));
        assume (!complete_i[p].exc_valid || (p == 32'(PORT_LOAD)));
        assume (complete_i[p].exc_cause == EXC_LOAD_ACCESS);
        for (int unsigned q = 0; q < p; q++) begin
          assume (!complete_i[q].valid || (complete_i[q].robid != complete_i[p].robid));
        end
      end
    end

    // Every live entry completes within FAIR cycles of its DS write
    for (int unsigned i = 0; i < ROB_SIZE; i++) begin
      assume (age_q[i] < FAIR_W'(FAIR));
    end

    // A branch resolves once, while live and before it completes
    if (br_ex_i.valid) begin
      assume (live[br_ex_i.robid] && !done[br_ex_i.robid]);
      assume (branch_q[br_ex_i.robid] && !resolved_q[br_ex_i.robid]);
      assume (entry_tid[br_ex_i.robid] == br_ex_i.tid);
    end
  end

  // Show that commits of both threads, walks, traps and a restore during a
  // walk are reachable
  always_comb begin
    if (started_q) begin
      cover (commit[0].valid && commit[3].valid && (commit[0].tid != commit[3].tid));
      cover (walk[0].valid && (walk[0].tid == 1'b1));
      cover (commit[0].valid && commit[0].trap);
      cover (squash.valid && (squash.kind == SQ_RESTORE) && walk_busy[squash.tid]);
    end
  end

endmodule
