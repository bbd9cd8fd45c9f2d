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
  localparam int unsigned LOAD_PORT = 32'(PORT_LOAD);
  localparam int unsigned STORE_PORT = 32'(PORT_STORE);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  tmask_t                                            active_q;
  logic                                              drain_q;
  robid_t          [ NUM_THREADS-1:0]                head_q;
  robid_t          [ NUM_THREADS-1:0]                tail_q;
  logic            [ NUM_THREADS-1:0][ROB_CNT_W-1:0] count_q;
  commit_t         [COMMIT_WIDTH-1:0]                cmt_q;
  logic            [ NUM_THREADS-1:0][          2:0] st_rel_q;
  logic            [ NUM_THREADS-1:0][ROB_CNT_W-1:0] release_q;
  logic            [ NUM_THREADS-1:0][  OUTST_W-1:0] outst_q;
  tmask_t                                            tval_valid_q;
  robid_t          [ NUM_THREADS-1:0]                tval_robid_q;
  xlen_t           [ NUM_THREADS-1:0]                tval_q;
  logic            [ NUM_THREADS-1:0][          2:0] irq_q;
  tid_t                                              rr_q;
  squash_t                                           squash_q;
  tmask_t                                            redirect_valid_q;
  xlen_t                                             redirect_pc_q;
  redirect_cause_e                                   redirect_cause_q;
  trap_t                                             trap_q;

  tmask_t                                            active_d;
  logic                                              drain_d;
  robid_t          [ NUM_THREADS-1:0]                head_d;
  robid_t          [ NUM_THREADS-1:0]                tail_d;
  logic            [ NUM_THREADS-1:0][ROB_CNT_W-1:0] count_d;
  commit_t         [COMMIT_WIDTH-1:0]                cmt_d;
  logic            [ NUM_THREADS-1:0][          2:0] st_rel_d;
  logic            [ NUM_THREADS-1:0][ROB_CNT_W-1:0] release_d;
  logic            [ NUM_THREADS-1:0][  OUTST_W-1:0] outst_d;
  tmask_t                                            tval_valid_d;
  robid_t          [ NUM_THREADS-1:0]                tval_robid_d;
  xlen_t           [ NUM_THREADS-1:0]                tval_d;
  squash_t                                           squash_d;
  tmask_t                                            redirect_valid_d;
  xlen_t                                             redirect_pc_d;
  redirect_cause_e                                   redirect_cause_d;
  trap_t                                             trap_d;

  part_t           [ NUM_THREADS-1:0]                part;
  part_t           [ NUM_THREADS-1:0]                part_next;
  tmask_t                                            target;

  // ---------------------------------------------------------------------------
  // Partitions
  // ---------------------------------------------------------------------------
  always_comb begin
    target = (cfg_i.thread_en == '0) ? tmask_t'(1) : cfg_i.thread_en;
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      part[t]      = part_of(active_q, t);
      part_next[t] = part_of(target, t);
    end
  end

  // ---------------------------------------------------------------------------
  // Entries and their four-entry windows at each head and at the walk
  // ---------------------------------------------------------------------------
  robid_t      [NUM_READ-1:0]                 read_start;
  robid_t      [NUM_READ-1:0]                 read_mask;
  rob_info_t   [NUM_READ-1:0][BANKS-1:0]      win_info;
  rob_status_t [NUM_READ-1:0][BANKS-1:0]      win_status;
  logic        [NUM_READ-1:0][BANKS-1:0][4:0] win_fflags;
  robid_t      [NUM_READ-1:0][BANKS-1:0]      win_idx;
  robid_t                                     walk_read_pos;
  tid_t                                       walk_read_tid;
  logic                                       rn1_live;

  always_comb begin
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      read_start[t] = head_q[t];
      read_mask[t]  = part[t].mask;
    end
    read_start[WALK_READ] = walk_read_pos;
    read_mask[WALK_READ]  = part[walk_read_tid].mask;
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
      .squash_mask_i(part[squash_q.tid].mask),
      .alloc_valid_i(rn1_live),
      .alloc_tail_i (tail_q[rn1_sum_i.tid]),
      .alloc_mask_i (part[rn1_sum_i.tid].mask),
      .alloc_count_i(rn1_sum_i.count),
      .ds_uop_i     (ds_uop_i),
      .ds_illegal_i (ds_illegal),
      .complete_i   (complete_i),
      .refetch_i    (refetch_i),
      .read_start_i (read_start),
      .read_mask_i  (read_mask),
      .win_info_o   (win_info),
      .win_status_o (win_status),
      .win_fflags_o (win_fflags),
      .win_idx_o    (win_idx)
  );

  // ---------------------------------------------------------------------------
  // Trap candidates at the heads
  // ---------------------------------------------------------------------------
  logic       [NUM_THREADS-1:0][2:0] irq_taken;
  tmask_t                            trap_req;
  trap_kind_e [NUM_THREADS-1:0]      trap_kind_of;
  logic                              trap_valid;
  tid_t                              trap_tid;
  trap_kind_e                        trap_kind;
  xlen_t                             trap_pc;
  logic                              trap_rvc;
  logic       [           31:0]      trap_insn;
  exc_cause_e                        trap_exc;

  // A thread whose trap squash is broadcast this cycle still shows its old
  // head, so it is left out until the kill lands at the edge
  always_comb begin
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      logic present;
      present = active_q[t] && (count_q[t] != '0) && win_status[t][0].written &&
                !win_status[t][0].killed && !(trap_q.valid && (trap_q.tid == tid_t'(t)));
      trap_req[t] = 1'b0;
      trap_kind_of[t] = TRAP_EXCEPTION;
      if (present && (irq_taken[t] != '0) && !win_info[t][0].serialize) begin
        trap_req[t]     = 1'b1;
        trap_kind_of[t] = TRAP_INTERRUPT;
      end else if (present && win_status[t][0].done && win_status[t][0].exc) begin
        trap_req[t]     = 1'b1;
        trap_kind_of[t] = TRAP_EXCEPTION;
      end else if (present && win_status[t][0].refetch) begin
        trap_req[t]     = 1'b1;
        trap_kind_of[t] = TRAP_REFETCH;
      end else if (present && win_status[t][0].done && win_info[t][0].mret) begin
        trap_req[t]     = 1'b1;
        trap_kind_of[t] = TRAP_MRET;
      end else if (present && win_status[t][0].done && win_info[t][0].fence_i &&
                   (outst_q[t] == '0)) begin
        trap_req[t]     = 1'b1;
        trap_kind_of[t] = TRAP_FENCE_I;
      end
    end
  end

  // Take the lowest thread's trap
  always_comb begin
    trap_valid = 1'b0;
    trap_tid   = '0;
    for (int t = NUM_THREADS - 1; t >= 0; t--) begin
      if (trap_req[t]) begin
        trap_valid = 1'b1;
        trap_tid   = tid_t'(t);
      end
    end
    trap_kind = trap_kind_of[trap_tid];
    trap_pc   = win_info[trap_tid][0].pc;
    trap_rvc  = win_info[trap_tid][0].rvc;
    trap_insn = win_info[trap_tid][0].insn;
    trap_exc  = win_status[trap_tid][0].cause;
  end

  // Form the trap's cause, tval and redirect
  xlen_t           [NUM_THREADS-1:0] mtvec;
  xlen_t           [NUM_THREADS-1:0] mepc;
  logic            [            4:0] irq_code;
  trap_t                             trap_pick;
  xlen_t                             trap_redirect_pc;
  redirect_cause_e                   trap_redirect_cause;
  xlen_t                             trap_mcause;

  always_comb begin
    if (irq_taken[trap_tid][2]) begin
      irq_code = IRQ_EXTERNAL_M;
    end else if (irq_taken[trap_tid][1]) begin
      irq_code = IRQ_SOFTWARE_M;
    end else begin
      irq_code = IRQ_TIMER_M;
    end

    trap_pick        = '0;
    trap_pick.valid  = trap_valid;
    trap_pick.tid    = trap_tid;
    trap_pick.kind   = trap_kind;
    trap_pick.entry  = (trap_kind == TRAP_EXCEPTION) || (trap_kind == TRAP_INTERRUPT);
    trap_pick.retire = (trap_kind == TRAP_MRET) || (trap_kind == TRAP_FENCE_I);
    trap_pick.pc     = trap_pc;
    if (trap_kind == TRAP_INTERRUPT) begin
      trap_pick.cause = {1'b1, irq_code};
    end else begin
      trap_pick.cause = {1'b0, trap_exc};
      unique case (trap_exc)
        EXC_ILLEGAL_INSN: trap_pick.tval = XLEN'(trap_insn);
        EXC_INSN_MISALIGNED, EXC_INSN_ACCESS, EXC_BREAKPOINT: trap_pick.tval = trap_pc;
        EXC_LOAD_MISALIGNED, EXC_LOAD_ACCESS, EXC_STORE_MISALIGNED, EXC_STORE_ACCESS:
        trap_pick.tval = tval_q[trap_tid];
        default: trap_pick.tval = '0;
      endcase
    end

    unique case (trap_kind)
      TRAP_MRET: begin
        trap_redirect_pc = mepc[trap_tid];
        trap_redirect_cause = RDR_TRAP_RET;
      end
      TRAP_FENCE_I: begin
        trap_redirect_pc = trap_pc + (trap_rvc ? XLEN'(2) : XLEN'(4));
        trap_redirect_cause = RDR_FENCE_I;
      end
      TRAP_REFETCH: begin
        trap_redirect_pc = trap_pc;
        trap_redirect_cause = RDR_REFETCH;
      end
      default: begin
        trap_redirect_pc = mtvec[trap_tid];
        trap_redirect_cause = RDR_TRAP;
      end
    endcase

    trap_mcause = {trap_q.cause[5], (XLEN - 6)'(0), trap_q.cause[4:0]};
  end

  // ---------------------------------------------------------------------------
  // Squash and redirect registers
  // ---------------------------------------------------------------------------
  logic    mp_killed;
  logic    mispredict;
  robid_t  mp_first;
  squash_t mp_squash;
  squash_t trap_squash;

  // Every field comes from flops. Only the mispredict bit of ALU0's EX stage
  // arrives late, and it is the last mux level in front of the registers.
  always_comb begin
    mp_killed = squash_hit(squash_q, br_ex_i.tid, br_ex_i.robid);
    mispredict = br_ex_i.valid && br_ex_i.mispredict && !mp_killed;
    mp_first = rob_step(br_ex_i.robid, robid_t'(1), part[br_ex_i.tid].mask);
    mp_squash = squash_make(br_ex_i.ckpt_valid ? SQ_RESTORE : SQ_WALK, br_ex_i.tid, 1'b0, mp_first,
                            head_q[br_ex_i.tid]);
    trap_squash = '0;
    if (trap_valid) begin
      trap_squash = squash_make(SQ_TRAP, trap_tid, 1'b1, head_q[trap_tid], head_q[trap_tid]);
    end

    squash_d = mispredict ? mp_squash : trap_squash;
    trap_d   = trap_pick;
    if (mispredict) begin
      trap_d.valid = 1'b0;
    end

    // Share one PC register among the threads to keep the late select narrow
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      redirect_valid_d[t] = mispredict ? (br_ex_i.tid == tid_t'(t)) :
                                         (trap_valid && (trap_tid == tid_t'(t)));
    end
    redirect_pc_d    = mispredict ? br_ex_i.target : trap_redirect_pc;
    redirect_cause_d = mispredict ? RDR_MISPREDICT : trap_redirect_cause;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squash_q         <= '0;
      redirect_valid_q <= '0;
      redirect_pc_q    <= '0;
      redirect_cause_q <= RDR_MISPREDICT;
      trap_q           <= '0;
    end else begin
      squash_q         <= squash_d;
      redirect_valid_q <= redirect_valid_d;
      redirect_pc_q    <= redirect_pc_d;
      redirect_cause_q <= redirect_cause_d;
      trap_q           <= trap_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Commit offers and slots
  // ---------------------------------------------------------------------------
  logic [ NUM_THREADS-1:0][CMT_CNT_W-1:0] offer;
  logic [ NUM_THREADS-1:0][CMT_CNT_W-1:0] take;
  logic [ NUM_THREADS-1:0][CMT_CNT_W-1:0] retired;
  logic [COMMIT_WIDTH-1:0]                slot_valid;
  tid_t [COMMIT_WIDTH-1:0]                slot_tid;
  logic [COMMIT_WIDTH-1:0][          1:0] slot_offset;
  logic [ NUM_THREADS-1:0][    BANKS-1:0] entry_ok;

  always_comb begin
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      logic run;
      for (int unsigned k = 0; k < BANKS; k++) begin
        entry_ok[t][k] = (ROB_CNT_W'(k) < count_q[t]) && win_status[t][k].done &&
                         !win_status[t][k].killed && !win_status[t][k].exc &&
                         !win_status[t][k].refetch && !win_info[t][k].mret &&
                         !win_info[t][k].fence_i &&
                         (!win_info[t][k].store || st_release_ready_i[t]) &&
                         (!win_info[t][k].fence || ((k == 0) && (outst_q[t] == '0)));
      end
      run      = 1'b1;
      offer[t] = '0;
      for (int unsigned k = 0; k < BANKS; k++) begin
        run = run && entry_ok[t][k];
        if (run) begin
          offer[t] = CMT_CNT_W'(k + 1);
        end
      end

      // Hold a head with a trap due, because an interrupt must not see its
      // head retire between the choice and the squash
      if (trap_req[t] || (trap_q.valid && (trap_q.tid == tid_t'(t)))) begin
        offer[t] = '0;
      end
    end
  end

  rks_rob_commit u_commit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .offer_i      (offer),
      .trap_slot_i  (trap_q.valid && (trap_q.entry || trap_q.retire)),
      .trap_tid_i   (trap_q.tid),
      .first_i      (rr_q),
      .slot_valid_o (slot_valid),
      .slot_tid_o   (slot_tid),
      .slot_offset_o(slot_offset),
      .take_o       (take)
  );

  // Build the commit slots of this cycle
  logic   [NUM_THREADS-1:0][4:0] fflags_acc;
  tmask_t                        fp_dirty;

  always_comb begin
    cmt_d      = '0;
    fflags_acc = '0;
    fp_dirty   = '0;
    st_rel_d   = '0;
    for (int unsigned s = 0; s < COMMIT_WIDTH; s++) begin
      tid_t       t;
      logic [1:0] k;
      t = slot_tid[s];
      k = slot_offset[s];
      if (slot_valid[s]) begin
        cmt_d[s].valid = 1'b1;
        cmt_d[s].tid   = t;
        cmt_d[s].robid = win_idx[t][k];
        cmt_d[s].pc    = win_info[t][k].pc;
        if ((s == 0) && trap_q.valid && trap_q.entry) begin
          cmt_d[s].trap  = 1'b1;
          cmt_d[s].cause = trap_q.cause;
        end else begin
          cmt_d[s].dst_valid = win_info[t][k].dst_valid;
          cmt_d[s].rclass    = win_info[t][k].rclass;
          cmt_d[s].areg      = win_info[t][k].areg;
          cmt_d[s].preg      = win_info[t][k].preg;
          cmt_d[s].preg_old  = win_info[t][k].preg_old;
          cmt_d[s].load      = win_info[t][k].load;
          cmt_d[s].store     = win_info[t][k].store;
          cmt_d[s].serialize = win_info[t][k].serialize;
          st_rel_d[t]        = st_rel_d[t] + 3'(win_info[t][k].store);
          fflags_acc[t]      = fflags_acc[t] | win_fflags[t][k];
          if (win_info[t][k].dst_valid && (win_info[t][k].rclass == RC_FP)) begin
            fp_dirty[t] = 1'b1;
          end
        end
      end
    end
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      retired[t] = take[t] + CMT_CNT_W'(trap_q.valid && trap_q.retire && (trap_q.tid == tid_t'(t)));
    end
  end

  // ---------------------------------------------------------------------------
  // Walk engine
  // ---------------------------------------------------------------------------
  walk_req_t                   walk_req;
  walk_req_t                   trap_walk_req;
  walk_done_t                  walk_done;
  rob_info_t  [WALK_WIDTH-1:0] walk_info;

  always_comb begin
    walk_req            = '0;
    walk_req.valid      = squash_q.valid && (squash_q.kind == SQ_WALK);
    walk_req.tid        = squash_q.tid;
    walk_req.stop       = squash_q.first;
    walk_req.empty      = ((tail_q[squash_q.tid] - squash_q.first) & part[squash_q.tid].mask) == '0;

    trap_walk_req       = '0;
    trap_walk_req.valid = trap_q.valid;
    trap_walk_req.tid   = trap_q.tid;
    trap_walk_req.stop  = head_d[trap_q.tid];
    trap_walk_req.empty = (count_q[trap_q.tid] == ROB_CNT_W'(retired[trap_q.tid]));

    for (int unsigned k = 0; k < WALK_WIDTH; k++) begin
      walk_info[k] = win_info[WALK_READ][WALK_WIDTH-1-k];
    end
  end

  rks_rob_walk u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .part_i      (part),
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
      head_d[t]         = rob_step(head_q[t], robid_t'(retired[t]), part[t].mask);
      tail_d[t]         = tail_q[t];
      squash_release[t] = '0;

      if (rn1_live && (rn1_sum_i.tid == tid_t'(t))) begin
        tail_d[t] = rob_step(tail_q[t], robid_t'(rn1_sum_i.count), part[t].mask);
      end

      if (squash_q.valid && (squash_q.kind == SQ_RESTORE) && (squash_q.tid == tid_t'(t))) begin
        tail_d[t]         = squash_q.first;
        squash_release[t] = ROB_CNT_W'((tail_q[t] - squash_q.first) & part[t].mask);
      end

      if (walk_done.valid && (walk_done.tid == tid_t'(t))) begin
        if (walk_done.trap) begin
          tail_d[t]         = head_q[t];
          squash_release[t] = count_q[t];
        end else begin
          tail_d[t]         = walk_done.stop;
          squash_release[t] = ROB_CNT_W'((tail_q[t] - walk_done.stop) & part[t].mask);
        end
      end

      count_d[t] = count_q[t] - ROB_CNT_W'(retired[t]) - squash_release[t];
      if (rn1_live && (rn1_sum_i.tid == tid_t'(t))) begin
        count_d[t] = count_d[t] + ROB_CNT_W'(rn1_sum_i.count);
      end
      release_d[t] = ROB_CNT_W'(retired[t]) + squash_release[t];

      if (repartition) begin
        head_d[t]  = part_next[t].base;
        tail_d[t]  = part_next[t].base;
        count_d[t] = '0;
      end

      outst_d[t] = outst_q[t] + OUTST_W'(st_rel_d[t]) - OUTST_W'(st_drain_i[t]);
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest memory-exception address per thread
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      logic   cand_valid;
      robid_t cand_robid;
      xlen_t  cand_tval;
      tval_valid_d[t] = tval_valid_q[t] && !squash_hit(squash_q, tid_t'(t), tval_robid_q[t]);
      tval_robid_d[t] = tval_robid_q[t];
      tval_d[t]       = tval_q[t];
      cand_valid      = 1'b0;
      cand_robid      = '0;
      cand_tval       = '0;
      for (int unsigned p = LOAD_PORT; p <= STORE_PORT; p++) begin
        if (complete_i[p].valid && complete_i[p].exc_valid && (complete_i[p].tid == tid_t'(t)) &&
            !squash_hit(
                squash_q, complete_i[p].tid, complete_i[p].robid
            ) && (!cand_valid || (rob_age(
                complete_i[p].robid, head_q[t], part[t].mask
            ) < rob_age(
                cand_robid, head_q[t], part[t].mask
            )))) begin
          cand_valid = 1'b1;
          cand_robid = complete_i[p].robid;
          cand_tval  = complete_i[p].tval;
        end
      end
      if (cand_valid && (!tval_valid_d[t] || (rob_age(
              cand_robid, head_q[t], part[t].mask
          ) < rob_age(
              tval_robid_q[t], head_q[t], part[t].mask
          )))) begin
        tval_valid_d[t] = 1'b1;
        tval_robid_d[t] = cand_robid;
        tval_d[t]       = cand_tval;
      end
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
        head_q[t] <= part_of('1, t).base;
        tail_q[t] <= part_of('1, t).base;
      end
      count_q      <= '0;
      cmt_q        <= '0;
      st_rel_q     <= '0;
      release_q    <= '0;
      outst_q      <= '0;
      tval_valid_q <= '0;
      tval_robid_q <= '0;
      tval_q       <= '0;
      irq_q        <= '0;
      rr_q         <= '0;
    end else begin
      active_q     <= active_d;
      drain_q      <= drain_d;
      head_q       <= head_d;
      tail_q       <= tail_d;
      count_q      <= count_d;
      cmt_q        <= cmt_d;
      st_rel_q     <= st_rel_d;
      release_q    <= release_d;
      outst_q      <= outst_d;
      tval_valid_q <= tval_valid_d;
      tval_robid_q <= tval_robid_d;
      tval_q       <= tval_d;
      irq_q        <= irq_i;
      rr_q         <= rr_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Committed maps
  // ---------------------------------------------------------------------------
  int_map_t [NUM_THREADS-1:0] int_cmap;
  fp_map_t  [NUM_THREADS-1:0] fp_cmap;

  rks_rob_cmap #(
      .NUM_AREG  (NUM_AREG_INT),
      .FIRST_AREG(1),
      .RCLASS    (RC_INT)
  ) u_int_cmap (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .retire_i(cmt_d),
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
      .retire_i(cmt_d),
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

  assign csr_rsp_o = '{illegal: csr_illegal[csr_req_i.tid], rdata: csr_rdata[csr_req_i.tid]};

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign tail_o    = tail_q;
  assign head_o    = head_q;
  assign part_o    = part;
  assign active_o  = active_q;
  assign drain_o   = drain_q;
  assign squash_o  = squash_q;
  assign fp_csr_o  = fp_csr;

  always_comb begin
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      redirect_o[t] = '0;
      if (redirect_valid_q[t]) begin
        redirect_o[t] = '{valid: 1'b1, pc: redirect_pc_q, cause: redirect_cause_q};
      end
    end
  end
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
    // Check heads, tails and counts against the partition
    `RKS_ASSERT_INV(a_head_in_part, !active_q[t] || ((head_q[t] & ~part[t].mask) == part[t].base))
    `RKS_ASSERT_INV(a_tail_in_part, !active_q[t] || ((tail_q[t] & ~part[t].mask) == part[t].base))
    `RKS_ASSERT_INV(a_count_fits, count_q[t] <= ROB_CNT_W'(part[t].mask) + 1'b1)
    `RKS_ASSERT_INV(
        a_count_matches,
        ((tail_q[t] - head_q[t]) & part[t].mask) == (robid_t'(count_q[t]) & part[t].mask))
    `RKS_ASSERT_INV(a_parked_empty, active_q[t] || (count_q[t] == '0))
    // Check that releases never exceed what the thread holds
    `RKS_ASSERT_INV(a_release_covered, count_q[t] >= ROB_CNT_W'(retired[t]) + squash_release[t])
    `RKS_ASSERT_INV(a_rn1_fits,
                    !(rn1_live && (rn1_sum_i.tid == tid_t'(t))) ||
                    (count_q[t] + ROB_CNT_W'(rn1_sum_i.count) <=
                     ROB_CNT_W'(part[t].mask) + 1'b1 + ROB_CNT_W'(retired[t]) + squash_release[t]))
    `RKS_ASSERT_INV(a_outstanding_no_underflow,
                    !st_drain_i[t] || (outst_q[t] != '0) || (st_rel_d[t] != '0))
  end

  for (genvar s = 0; s < COMMIT_WIDTH; s++) begin : g_assert_slot
    // Check that only completed, live entries retire and traps sit in slot 0
    `RKS_ASSERT_INV(a_retire_done,
                    !cmt_d[s].valid || cmt_d[s].trap ||
                                   (((s == 0) && trap_q.valid && trap_q.retire) ?
                                    win_status[trap_q.tid][0].done :
                                    win_status[slot_tid[s]][slot_offset[s]].done))
    `RKS_ASSERT_INV(
        a_retire_live,
        !cmt_d[s].valid || cmt_d[s].trap || !win_status[slot_tid[s]][slot_offset[s]].killed)
    `RKS_ASSERT_INV(a_trap_slot_first, !cmt_d[s].trap || (s == 0))
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_assert_port
    // Check that completions name allocated entries of their thread
    `RKS_ASSERT_INV(a_complete_allocated, !complete_i[p].valid || (rob_age(
                    complete_i[p].robid, head_q[complete_i[p].tid], part[complete_i[p].tid].mask
                    ) < robid_t'(count_q[complete_i[p].tid])) ||
                        (count_q[complete_i[p].tid] ==
                         ROB_CNT_W'(part[complete_i[p].tid].mask) + 1'b1))
  end

  // Check one squash and one redirect a cycle and the walk's ordering rules
  `RKS_ASSERT_INV(a_one_redirect, $onehot0(redirect_valid_q))
  `RKS_ASSERT_INV(a_trap_with_squash,
                  trap_q.valid == (squash_q.valid && (squash_q.kind == SQ_TRAP)))
  // Check that a mispredict always leaves its branch and older uops alive,
  // which needs one unused entry in the partition
  `RKS_ASSERT_INV(a_mispredict_not_at_head, !mispredict || (mp_first != head_q[br_ex_i.tid]))
  `RKS_ASSERT_INV(a_walk_one_thread,
                  !(walk_o[0].valid && walk_o[1].valid) || (walk_o[0].tid == walk_o[1].tid))
  `RKS_ASSERT_INV(
      a_tval_matches_head,
      !(trap_valid && (trap_kind == TRAP_EXCEPTION) && (trap_exc inside {EXC_LOAD_MISALIGNED, EXC_LOAD_ACCESS, EXC_STORE_MISALIGNED, EXC_STORE_ACCESS})) || (tval_valid_q[trap_tid] && (tval_robid_q[trap_tid] == head_q[trap_tid])))
  `RKS_ASSERT_INV(
      a_no_resolve_when_flushed,
      !(br_ex_i.valid && !mp_killed && (count_q[br_ex_i.tid] != '0) && win_status[br_ex_i.tid][0].killed))

endmodule
