// Reorder buffer, commit, walk and traps

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_rob
  import rks_pkg::*;
  import rks_rob_pkg::*;
(
    input  logic                                            clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the thread enables, the group size, the DS fields kept in an entry
    // and the mispredict fields of a resolution are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                            cfg_i,
    input  rn1_sum_t                                        rn1_sum_i,
    input  rn_uop_t       [RENAME_WIDTH-1:0]                ds_uop_i,
    input  complete_t     [   NUM_PORTS-1:0]                complete_i,
    input  refetch_t                                        refetch_i,
    input  br_res_t                                         br_ex_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output robid_t        [ NUM_THREADS-1:0]                tail_o,
    output robid_t        [ NUM_THREADS-1:0]                head_o,
    output part_t         [ NUM_THREADS-1:0]                part_o,
    output tmask_t                                          active_o,
    output logic                                            drain_o,
    output logic          [ NUM_THREADS-1:0][ROB_CNT_W-1:0] release_o,
    output squash_t                                         squash_o,
    output tmask_t                                          squash_thread_o,
    output redirect_t     [ NUM_THREADS-1:0]                redirect_o,
    output commit_t       [COMMIT_WIDTH-1:0]                commit_o,
    output walk_t         [  WALK_WIDTH-1:0]                walk_o,
    output tmask_t                                          walk_busy_o,
    output map_copy_t                                       map_copy_o,
    output logic          [ NUM_THREADS-1:0][          2:0] st_release_o,
    input  logic          [ NUM_THREADS-1:0]                st_release_ready_i,
    input  logic          [ NUM_THREADS-1:0]                st_drain_i,
    input  logic          [ NUM_THREADS-1:0][          2:0] irq_i,
    input  csr_req_t                                        csr_req_i,
    output csr_rsp_t                                        csr_rsp_o,
    output fp_csr_t       [ NUM_THREADS-1:0]                fp_csr_o,
    output logic          [COMMIT_WIDTH-1:0]                cmt_valid_o,
    output commit_trace_t [COMMIT_WIDTH-1:0]                cmt_o
);

  localparam int unsigned NUM_READ = NUM_THREADS + 1;
  localparam int unsigned WALK_READ = NUM_THREADS;
  localparam int unsigned BANKS = 4;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  tmask_t                                      active_q;
  logic                                        drain_q;
  robid_t    [ NUM_THREADS-1:0]                head_q;
  robid_t    [ NUM_THREADS-1:0]                head_out_q;
  rob_rows_t [ NUM_THREADS-1:0]                head_row_q;
  logic      [ NUM_THREADS-1:0][    BANKS-1:0] head_bank_q;
  robid_t    [ NUM_THREADS-1:0]                tail_q;
  logic      [ NUM_THREADS-1:0][ROB_CNT_W-1:0] count_q;
  commit_t   [COMMIT_WIDTH-1:0]                cmt_q;
  logic      [ NUM_THREADS-1:0][          2:0] st_rel_q;
  logic      [ NUM_THREADS-1:0][ROB_CNT_W-1:0] release_q;
  logic      [ NUM_THREADS-1:0][  OUTST_W-1:0] outst_q;
  logic      [ NUM_THREADS-1:0][          2:0] irq_q;
  tid_t                                        rr_q;

  tmask_t                                      active_d;
  logic                                        drain_d;
  robid_t    [ NUM_THREADS-1:0]                head_d;
  rob_rows_t [ NUM_THREADS-1:0]                head_row_d;
  logic      [ NUM_THREADS-1:0][    BANKS-1:0] head_bank_d;
  robid_t    [ NUM_THREADS-1:0]                tail_d;
  logic      [ NUM_THREADS-1:0][ROB_CNT_W-1:0] count_d;
  commit_t   [COMMIT_WIDTH-1:0]                cmt_d;
  logic      [ NUM_THREADS-1:0][          2:0] st_rel_d;
  logic      [ NUM_THREADS-1:0][ROB_CNT_W-1:0] release_d;
  logic      [ NUM_THREADS-1:0][  OUTST_W-1:0] outst_d;

  part_t     [ NUM_THREADS-1:0]                part_q;
  part_t     [ NUM_THREADS-1:0]                part_next;
  tmask_t                                      target;
  squash_t                                     squash_q;
  trap_t                                       trap_q;

  // ---------------------------------------------------------------------------
  // Partitions
  // ---------------------------------------------------------------------------
  // Keep the partitions in flops, loaded at the repartition, because the head
  // windows and the commit select behind them would otherwise start from the
  // decode of the active set
  always_comb begin
    target = (cfg_i.thread_en == '0) ? tmask_t'(1) : cfg_i.thread_en;
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      part_next[t] = part_of(target, t);
    end
  end

  // ---------------------------------------------------------------------------
  // Entries and their four-entry windows at each head and at the walk
  // ---------------------------------------------------------------------------
  logic        [NUM_READ-1:0][BANKS-1:0]      read_bank;
  rob_rows_t   [NUM_READ-1:0]                 read_row;
  rob_info_t   [NUM_READ-1:0][BANKS-1:0]      win_info;
  rob_status_t [NUM_READ-1:0][BANKS-1:0]      win_status;
  logic        [NUM_READ-1:0][BANKS-1:0][4:0] win_fflags;
  robid_t      [NUM_READ-1:0][BANKS-1:0]      win_idx;
  robid_t                                     walk_read_pos;
  tid_t                                       walk_read_tid;
  logic                                       rn1_live;

  // Read the head windows at rows and banks kept in flops, because the row
  // arithmetic and the head's own fanout would otherwise lead the commit
  // select. The bank is held one-hot, which also keeps synthesis from merging
  // it into the head register.
  always_comb begin
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      read_bank[t] = head_bank_q[t];
      read_row[t]  = head_row_q[t];
    end
    read_bank[WALK_READ] = BANKS'(1) << walk_read_pos[1:0];
    read_row[WALK_READ]  = rob_rows(walk_read_pos, part_q[walk_read_tid].mask);
  end

  // FP instructions that trap at DS, from the thread's CSR flops
  fp_csr_t [ NUM_THREADS-1:0] fp_csr;
  logic    [RENAME_WIDTH-1:0] ds_illegal;

  always_comb begin
    for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
      ds_illegal[s] = fp_illegal(ds_uop_i[s], fp_csr[ds_uop_i[s].tid]);
    end
  end

  rks_rob_entries #(
      .NUM_READ(NUM_READ)
  ) u_entries (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .squash_i     (squash_q),
      .squash_mask_i(part_q[squash_q.tid].mask),
      .alloc_valid_i(rn1_live),
      .alloc_tail_i (tail_q[rn1_sum_i.tid]),
      .alloc_mask_i (part_q[rn1_sum_i.tid].mask),
      .alloc_count_i(rn1_sum_i.count),
      .ds_uop_i     (ds_uop_i),
      .ds_illegal_i (ds_illegal),
      .complete_i   (complete_i),
      .refetch_i    (refetch_i),
      .read_bank_i  (read_bank),
      .read_row_i   (read_row),
      .win_info_o   (win_info),
      .win_status_o (win_status),
      .win_fflags_o (win_fflags),
      .win_idx_o    (win_idx)
  );

  // ---------------------------------------------------------------------------
  // Traps, squash and redirect
  // ---------------------------------------------------------------------------
  rob_info_t   [NUM_THREADS-1:0]      head_info;
  rob_status_t [NUM_THREADS-1:0]      head_status;
  logic        [NUM_THREADS-1:0][2:0] irq_taken;
  xlen_t       [NUM_THREADS-1:0]      mtvec;
  xlen_t       [NUM_THREADS-1:0]      mepc;
  tmask_t                             hold;
  xlen_t                              trap_mcause;

  always_comb begin
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      head_info[t]   = win_info[t][0];
      head_status[t] = win_status[t][0];
    end
  end

  rks_rob_trap u_trap (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active_q),
      .count_i        (count_q),
      .outst_i        (outst_q),
      .head_i         (head_q),
      .part_i         (part_q),
      .head_info_i    (head_info),
      .head_status_i  (head_status),
      .complete_i     (complete_i),
      .br_ex_i        (br_ex_i),
      .irq_taken_i    (irq_taken),
      .mtvec_i        (mtvec),
      .mepc_i         (mepc),
      .hold_o         (hold),
      .squash_o       (squash_q),
      .squash_thread_o(squash_thread_o),
      .trap_o         (trap_q),
      .mcause_o       (trap_mcause),
      .redirect_o     (redirect_o)
  );

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  rob_info_t   [NUM_THREADS-1:0][    BANKS-1:0]      retire_info;
  rob_status_t [NUM_THREADS-1:0][    BANKS-1:0]      retire_status;
  logic        [NUM_THREADS-1:0][    BANKS-1:0][4:0] retire_fflags;
  robid_t      [NUM_THREADS-1:0][    BANKS-1:0]      retire_idx;
  logic        [NUM_THREADS-1:0][CMT_CNT_W-1:0]      retired;
  logic        [NUM_THREADS-1:0][      BANKS:0][2:0] st_prefix;
  logic        [NUM_THREADS-1:0][          4:0]      fflags_acc;
  tmask_t                                            fp_dirty;

  always_comb begin
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      retire_info[t]   = win_info[t];
      retire_status[t] = win_status[t];
      retire_fflags[t] = win_fflags[t];
      retire_idx[t]    = win_idx[t];
    end
  end

  rks_rob_retire #(
      .BANKS(BANKS)
  ) u_retire (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_info_i  (retire_info),
      .head_status_i(retire_status),
      .head_fflags_i(retire_fflags),
      .head_idx_i   (retire_idx),
      .count_i      (count_q),
      .outst_i      (outst_q),
      .hold_i       (hold),
      .trap_i       (trap_q),
      .first_i      (rr_q),
      .ready_i      (st_release_ready_i),
      .cmt_o        (cmt_d),
      .retired_o    (retired),
      .st_release_o (st_rel_d),
      .st_prefix_o  (st_prefix),
      .fflags_o     (fflags_acc),
      .fp_dirty_o   (fp_dirty)
  );

  // ---------------------------------------------------------------------------
  // Walk engine
  // ---------------------------------------------------------------------------
  walk_req_t                   walk_req;
  walk_req_t                   trap_walk_req;
  robid_t                      trap_stop;
  walk_done_t                  walk_done;
  rob_info_t  [WALK_WIDTH-1:0] walk_info;

  // Start a trap walk after the trap's own retirement, since the thread
  // retires nothing else while its trap is out
  assign trap_stop = rob_step(head_q[trap_q.tid], robid_t'(trap_q.retire), part_q[trap_q.tid].mask);

  always_comb begin
    walk_req = '0;
    walk_req.valid = squash_q.valid && (squash_q.kind == SQ_WALK);
    walk_req.tid = squash_q.tid;
    walk_req.stop = squash_q.first;
    walk_req.empty = ((tail_q[squash_q.tid] - squash_q.first) & part_q[squash_q.tid].mask) == '0;

    trap_walk_req = '0;
    trap_walk_req.valid = trap_q.valid;
    trap_walk_req.tid = trap_q.tid;
    trap_walk_req.stop = trap_stop;
    trap_walk_req.empty = (count_q[trap_q.tid] == ROB_CNT_W'(trap_q.retire));

    for (int unsigned k = 0; k < WALK_WIDTH; k++) begin
      walk_info[k] = win_info[WALK_READ][WALK_WIDTH-1-k];
    end
  end

  rks_rob_walk u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .part_i      (part_q),
      .tail_i      (tail_q),
      .walk_req_i  (walk_req),
      .cancel_i    (squash_q.valid && (squash_q.kind == SQ_RESTORE)),
      .cancel_tid_i(squash_q.tid),
      .trap_req_i  (trap_walk_req),
      .read_pos_o  (walk_read_pos),
      .read_tid_o  (walk_read_tid),
      .read_info_i (walk_info),
      .walk_o      (walk_o),
      .busy_o      (walk_busy_o),
      .done_o      (walk_done)
  );

  // ---------------------------------------------------------------------------
  // Heads, tails, counts and releases
  // ---------------------------------------------------------------------------
  logic [NUM_THREADS-1:0][ROB_CNT_W-1:0] squash_release;
  logic                                  repartition;

  always_comb begin
    rn1_live    = rn1_sum_i.valid && !(squash_q.valid && (squash_q.tid == rn1_sum_i.tid));
    repartition = 1'b1;
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      repartition = repartition && (count_q[t] == '0);
    end
    repartition = repartition && drain_q && (target != active_q) && !rn1_sum_i.valid &&
                  (walk_busy_o == '0);
    active_d = repartition ? target : active_q;
    drain_d = (target != active_d);

    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      logic [ROB_CNT_W-1:0] count_kept;
      logic [  OUTST_W-1:0] outst_kept;
      tail_d[t]         = tail_q[t];
      squash_release[t] = '0;

      if (rn1_live && (rn1_sum_i.tid == tid_t'(t))) begin
        tail_d[t] = rob_step(tail_q[t], robid_t'(rn1_sum_i.count), part_q[t].mask);
      end

      if (squash_q.valid && (squash_q.kind == SQ_RESTORE) && (squash_q.tid == tid_t'(t))) begin
        tail_d[t]         = squash_q.first;
        squash_release[t] = ROB_CNT_W'((tail_q[t] - squash_q.first) & part_q[t].mask);
      end

      if (walk_done.valid && (walk_done.tid == tid_t'(t))) begin
        if (walk_done.trap) begin
          tail_d[t]         = head_q[t];
          squash_release[t] = count_q[t];
        end else begin
          tail_d[t]         = walk_done.stop;
          squash_release[t] = ROB_CNT_W'((tail_q[t] - walk_done.stop) & part_q[t].mask);
        end
      end

      count_kept = count_q[t] - squash_release[t];
      if (rn1_live && (rn1_sum_i.tid == tid_t'(t))) begin
        count_kept = count_kept + ROB_CNT_W'(rn1_sum_i.count);
      end

      // Step the head, its rows, the count, the release and the outstanding
      // stores by every retire count, and let the retire count, which settles
      // last, pick one
      outst_kept     = outst_q[t] - OUTST_W'(st_drain_i[t]);
      head_d[t]      = head_q[t];
      head_row_d[t]  = head_row_q[t];
      head_bank_d[t] = head_bank_q[t];
      count_d[t]     = count_kept;
      release_d[t]   = squash_release[t];
      outst_d[t]     = outst_kept;
      for (int unsigned r = 1; r <= COMMIT_WIDTH; r++) begin
        if (retired[t] == CMT_CNT_W'(r)) begin
          head_d[t] = rob_step(head_q[t], robid_t'(r), part_q[t].mask);
          head_row_d[t] =
              rob_rows(rob_step(head_q[t], robid_t'(r), part_q[t].mask), part_q[t].mask);
          head_bank_d[t] = BANKS'(1) << 2'(head_q[t][1:0] + 2'(r));
          count_d[t] = count_kept - ROB_CNT_W'(r);
          release_d[t] = squash_release[t] + ROB_CNT_W'(r);
          outst_d[t] = outst_kept + OUTST_W'(st_prefix[t][r]);
        end
      end

      if (repartition) begin
        head_d[t]      = part_next[t].base;
        head_row_d[t]  = rob_rows(part_next[t].base, part_next[t].mask);
        head_bank_d[t] = BANKS'(1) << part_next[t].base[1:0];
        tail_d[t]      = part_next[t].base;
        count_d[t]     = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drain with a parked thread holding entries
  // ---------------------------------------------------------------------------
  logic park_busy_q;
  logic park_busy_d;

  always_comb begin
    park_busy_d = park_busy_q;
    if (!drain_q && drain_d) begin
      park_busy_d = 1'b0;
      for (int unsigned t = 0; t < NUM_THREADS; t++) begin
        if (active_q[t] && !target[t] && (count_q[t] != '0)) begin
          park_busy_d = 1'b1;
        end
      end
    end
    if (repartition) begin
      park_busy_d = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Thread state registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '1;
      drain_q  <= 1'b0;
      for (int unsigned t = 0; t < NUM_THREADS; t++) begin
        head_q[t]      <= part_of('1, t).base;
        head_out_q[t]  <= part_of('1, t).base;
        head_row_q[t]  <= rob_rows(part_of('1, t).base, part_of('1, t).mask);
        head_bank_q[t] <= BANKS'(1) << 2'(part_of('1, t).base);
        tail_q[t]      <= part_of('1, t).base;
        part_q[t]      <= part_of('1, t);
      end
      count_q     <= '0;
      cmt_q       <= '0;
      st_rel_q    <= '0;
      release_q   <= '0;
      outst_q     <= '0;
      irq_q       <= '0;
      rr_q        <= '0;
      park_busy_q <= 1'b0;
    end else begin
      active_q    <= active_d;
      drain_q     <= drain_d;
      head_q      <= head_d;
      head_out_q  <= head_d;
      head_row_q  <= head_row_d;
      head_bank_q <= head_bank_d;
      tail_q      <= tail_d;
      count_q     <= count_d;
      cmt_q       <= cmt_d;
      st_rel_q    <= st_rel_d;
      release_q   <= release_d;
      outst_q     <= outst_d;
      irq_q       <= irq_i;
      rr_q        <= rr_q + 1'b1;
      park_busy_q <= park_busy_d;
      if (repartition) begin
        part_q <= part_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Committed maps
  // ---------------------------------------------------------------------------
  // Write the maps from the commit register, a cycle after retirement, to keep
  // them off the release-ready path. A thread retires nothing in the cycle its
  // trap is chosen, so the copy that the trap reads a cycle later is complete.
  int_map_t [NUM_THREADS-1:0] int_cmap;
  fp_map_t  [NUM_THREADS-1:0] fp_cmap;

  rks_rob_cmap #(
      .NUM_AREG  (NUM_AREG_INT),
      .FIRST_AREG(1),
      .RCLASS    (RC_INT)
  ) u_int_cmap (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .retire_i(cmt_q),
      .map_o   (int_cmap)
  );

`ifdef RKS_FP
  rks_rob_cmap #(
      .NUM_AREG  (NUM_AREG_FP),
      .FIRST_AREG(0),
      .RCLASS    (RC_FP)
  ) u_fp_cmap (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .retire_i(cmt_q),
      .map_o   (fp_cmap)
  );
`else
  assign fp_cmap = '0;
`endif

  always_comb begin
    map_copy_o         = '0;
    map_copy_o.valid   = trap_q.valid;
    map_copy_o.tid     = trap_q.tid;
    map_copy_o.int_map = int_cmap[trap_q.tid];
    map_copy_o.fp_map  = fp_cmap[trap_q.tid];
  end

  // ---------------------------------------------------------------------------
  // CSR files
  // ---------------------------------------------------------------------------
  xlen_t  [NUM_THREADS-1:0] csr_rdata;
  tmask_t                   csr_illegal;
  logic                     csr_killed;

  // A CSR uop runs only at its head, so only a trap squash of its thread can
  // kill it. The write is then dropped at the edge and the read still answers.
  assign csr_killed = squash_q.valid && squash_q.all && (squash_q.tid == csr_req_i.tid);

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_csr
    rks_rob_csr #(
        .HART_ID(t)
    ) u_csr (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .irq_i       (irq_q[t]),
        .access_i    (csr_req_i.valid && (csr_req_i.tid == tid_t'(t)) && !csr_killed),
        .addr_i      (csr_req_i.addr),
        .op_i        (csr_req_i.op),
        .operand_i   (csr_req_i.operand),
        .write_i     (csr_req_i.write),
        .rdata_o     (csr_rdata[t]),
        .illegal_o   (csr_illegal[t]),
        .trap_i      (trap_q.valid && trap_q.entry && (trap_q.tid == tid_t'(t))),
        .trap_cause_i(trap_mcause),
        .trap_epc_i  (trap_q.pc),
        .trap_tval_i (trap_q.tval),
        .mret_i      (trap_q.valid && (trap_q.kind == TRAP_MRET) && (trap_q.tid == tid_t'(t))),
        .retire_i    (retired[t]),
        .fflags_i    (fflags_acc[t]),
        .fp_dirty_i  (fp_dirty[t]),
        .mtvec_o     (mtvec[t]),
        .mepc_o      (mepc[t]),
        .fp_csr_o    (fp_csr[t]),
        .irq_taken_o (irq_taken[t])
    );
  end

  assign csr_rsp_o    = '{illegal: csr_illegal[csr_req_i.tid], rdata: csr_rdata[csr_req_i.tid]};

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign tail_o       = tail_q;
  assign head_o       = head_out_q;
  assign part_o       = part_q;
  assign active_o     = active_q;
  assign drain_o      = drain_q;
  assign squash_o     = squash_q;
  assign fp_csr_o     = fp_csr;
  assign release_o    = release_q;
  assign commit_o     = cmt_q;
  assign st_release_o = st_rel_q;

  always_comb begin
    for (int unsigned s = 0; s < COMMIT_WIDTH; s++) begin
      cmt_valid_o[s]     = cmt_q[s].valid;
      cmt_o[s]           = '0;
      cmt_o[s].tid       = cmt_q[s].tid;
      cmt_o[s].robid     = cmt_q[s].robid;
      cmt_o[s].pc        = cmt_q[s].pc;
      cmt_o[s].dst_valid = cmt_q[s].dst_valid;
      cmt_o[s].rclass    = cmt_q[s].rclass;
      cmt_o[s].areg      = cmt_q[s].areg;
      cmt_o[s].preg      = cmt_q[s].preg;
      cmt_o[s].store     = cmt_q[s].store;
      cmt_o[s].trap      = cmt_q[s].trap;
      cmt_o[s].cause     = cmt_q[s].cause;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_assert_thread
    // Check the partition flops against the active set
    `RKS_ASSERT_INV(a_part_matches, part_q[t] == part_of(active_q, t))
    // Check the row flops against the head
    `RKS_ASSERT_INV(a_head_rows, head_row_q[t] == rob_rows(head_q[t], part_q[t].mask))
    `RKS_ASSERT_INV(a_head_bank, head_bank_q[t] == (BANKS'(1) << head_q[t][1:0]))
    // Check heads, tails and counts against the partition
    `RKS_ASSERT_INV(a_head_in_part,
                    !active_q[t] || ((head_q[t] & ~part_q[t].mask) == part_q[t].base))
    `RKS_ASSERT_INV(a_tail_in_part,
                    !active_q[t] || ((tail_q[t] & ~part_q[t].mask) == part_q[t].base))
    `RKS_ASSERT_INV(a_count_fits, count_q[t] <= ROB_CNT_W'(part_q[t].mask) + 1'b1)
    `RKS_ASSERT_INV(
        a_count_matches,
        ((tail_q[t] - head_q[t]) & part_q[t].mask) == (robid_t'(count_q[t]) & part_q[t].mask))
    `RKS_ASSERT_INV(a_parked_empty, active_q[t] || (count_q[t] == '0))
    // Check that releases never exceed what the thread holds
    `RKS_ASSERT_INV(a_release_covered, count_q[t] >= ROB_CNT_W'(retired[t]) + squash_release[t])
    `RKS_ASSERT_INV(a_rn1_fits,
                    !(rn1_live && (rn1_sum_i.tid == tid_t'(t))) ||
                    (count_q[t] + ROB_CNT_W'(rn1_sum_i.count) <=
                     ROB_CNT_W'(part_q[t].mask) + 1'b1 + ROB_CNT_W'(retired[t]) + squash_release[t]))
    `RKS_ASSERT_INV(a_outstanding_no_underflow,
                    !st_drain_i[t] || (outst_q[t] != '0) || (st_rel_d[t] != '0))
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_assert_port
    // Check that completions name allocated entries of their thread
    `RKS_ASSERT_INV(a_complete_allocated, !complete_i[p].valid || (rob_age(
                    complete_i[p].robid, head_q[complete_i[p].tid], part_q[complete_i[p].tid].mask
                    ) < robid_t'(count_q[complete_i[p].tid])) ||
                        (count_q[complete_i[p].tid] ==
                         ROB_CNT_W'(part_q[complete_i[p].tid].mask) + 1'b1))
  end

  // Cover a repartition after a drain that began with a parked thread's entries
  `RKS_COVER(c_corner_park_repartition, repartition && park_busy_q)

  // Check that a thread retires only its mret or fence.i while its trap is out
  `RKS_ASSERT_INV(a_trap_retire_alone,
                  !trap_q.valid || (retired[trap_q.tid] == CMT_CNT_W'(trap_q.retire)))

  // Check the copy that drives head_o, kept apart from the heavily loaded head
  `RKS_ASSERT_INV(a_head_copy, head_out_q == head_q)

  // Check the walk's ordering rule
  `RKS_ASSERT_INV(a_walk_one_thread,
                  !(walk_o[0].valid && walk_o[1].valid) || (walk_o[0].tid == walk_o[1].tid))

endmodule
