// Trap choice, squash and redirect registers

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_rob_trap
  import rks_pkg::*;
  import rks_rob_pkg::*;
(
    input  logic                                         clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  tmask_t                                       active_i,
    input  logic        [NUM_THREADS-1:0][ROB_CNT_W-1:0] count_i,
    input  logic        [NUM_THREADS-1:0][  OUTST_W-1:0] outst_i,
    input  robid_t      [NUM_THREADS-1:0]                head_i,
    input  part_t       [NUM_THREADS-1:0]                part_i,
    // Only the trap, serialize and PC fields of the head entry are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  rob_info_t   [NUM_THREADS-1:0]                head_info_i,
    input  rob_status_t [NUM_THREADS-1:0]                head_status_i,
    input  complete_t   [  NUM_PORTS-1:0]                complete_i,
    input  br_res_t                                      br_ex_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NUM_THREADS-1:0][          2:0] irq_taken_i,
    input  xlen_t       [NUM_THREADS-1:0]                mtvec_i,
    input  xlen_t       [NUM_THREADS-1:0]                mepc_i,
    output tmask_t                                       hold_o,
    output squash_t                                      squash_o,
    output tmask_t                                       squash_thread_o,
    output trap_t                                        trap_o,
    output xlen_t                                        mcause_o,
    output redirect_t   [NUM_THREADS-1:0]                redirect_o
);

  localparam int unsigned LOAD_PORT = 32'(PORT_LOAD);
  localparam int unsigned STORE_PORT = 32'(PORT_STORE);

  squash_t                           squash_q;
  tmask_t                            squash_keep_q;
  trap_t                             trap_q;
  tmask_t                            redirect_valid_q;
  xlen_t                             redirect_pc_q;
  redirect_cause_e                   redirect_cause_q;
  tmask_t                            tval_valid_q;
  robid_t          [NUM_THREADS-1:0] tval_robid_q;
  xlen_t           [NUM_THREADS-1:0] tval_q;

  squash_t                           squash_d;
  tmask_t                            squash_keep_d;
  trap_t                             trap_d;
  tmask_t                            redirect_valid_d;
  xlen_t                             redirect_pc_d;
  redirect_cause_e                   redirect_cause_d;
  tmask_t                            tval_valid_d;
  robid_t          [NUM_THREADS-1:0] tval_robid_d;
  xlen_t           [NUM_THREADS-1:0] tval_d;

  // ---------------------------------------------------------------------------
  // Trap candidates at the heads
  // ---------------------------------------------------------------------------
  tmask_t                            trap_req;
  trap_kind_e      [NUM_THREADS-1:0] trap_kind_of;
  logic                              trap_valid;
  tid_t                              trap_tid;
  trap_kind_e                        trap_kind;
  xlen_t                             trap_pc;
  logic                              trap_rvc;
  logic            [           31:0] trap_insn;
  exc_cause_e                        trap_exc;

  // A thread whose trap squash is broadcast this cycle still shows its old
  // head, so it is left out until the kill lands at the edge
  always_comb begin
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      logic present;
      present = active_i[t] && (count_i[t] != '0) && head_status_i[t].written &&
                !head_status_i[t].killed && !(trap_q.valid && (trap_q.tid == tid_t'(t)));
      trap_req[t] = 1'b0;
      trap_kind_of[t] = TRAP_EXCEPTION;
      if (present && (irq_taken_i[t] != '0) && !head_info_i[t].serialize) begin
        trap_req[t]     = 1'b1;
        trap_kind_of[t] = TRAP_INTERRUPT;
      end else if (present && head_status_i[t].done && head_status_i[t].exc) begin
        trap_req[t]     = 1'b1;
        trap_kind_of[t] = TRAP_EXCEPTION;
      end else if (present && head_status_i[t].refetch) begin
        trap_req[t]     = 1'b1;
        trap_kind_of[t] = TRAP_REFETCH;
      end else if (present && head_status_i[t].done && head_info_i[t].mret) begin
        trap_req[t]     = 1'b1;
        trap_kind_of[t] = TRAP_MRET;
      end else if (present && head_status_i[t].done && head_info_i[t].fence_i &&
                   (outst_i[t] == '0)) begin
        trap_req[t]     = 1'b1;
        trap_kind_of[t] = TRAP_FENCE_I;
      end
    end
  end

  // Hold the commits of a thread with a trap due or broadcast
  always_comb begin
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      hold_o[t] = trap_req[t] || (trap_q.valid && (trap_q.tid == tid_t'(t)));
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
    trap_pc   = head_info_i[trap_tid].pc;
    trap_rvc  = head_info_i[trap_tid].rvc;
    trap_insn = head_info_i[trap_tid].insn;
    trap_exc  = head_status_i[trap_tid].cause;
  end

  // Form the trap's cause, tval and redirect
  logic            [4:0] irq_code;
  trap_t                 trap_pick;
  xlen_t                 trap_redirect_pc;
  redirect_cause_e       trap_redirect_cause;

  always_comb begin
    if (irq_taken_i[trap_tid][2]) begin
      irq_code = IRQ_EXTERNAL_M;
    end else if (irq_taken_i[trap_tid][1]) begin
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
        trap_redirect_pc = mepc_i[trap_tid];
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
        trap_redirect_pc = mtvec_i[trap_tid];
        trap_redirect_cause = RDR_TRAP;
      end
    endcase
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
    mp_first = rob_step(br_ex_i.robid, robid_t'(1), part_i[br_ex_i.tid].mask);
    mp_squash = squash_make(br_ex_i.ckpt_valid ? SQ_RESTORE : SQ_WALK, br_ex_i.tid, 1'b0, mp_first,
                            head_i[br_ex_i.tid]);
    trap_squash = '0;
    if (trap_valid) begin
      trap_squash = squash_make(SQ_TRAP, trap_tid, 1'b1, head_i[trap_tid], head_i[trap_tid]);
    end

    squash_d = mispredict ? mp_squash : trap_squash;

    // Keep every thread but the squashed one
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      squash_keep_d[t] = !squash_d.valid || (squash_d.tid != tid_t'(t));
    end
    trap_d = trap_pick;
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

  // ---------------------------------------------------------------------------
  // Oldest memory-exception address per thread
  // ---------------------------------------------------------------------------
  // Compare every completion with the other and with the held one in
  // parallel, because the completions arrive late in the cycle
  always_comb begin
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      logic   [NUM_PORTS-1:0] hit;
      logic   [NUM_PORTS-1:0] take;
      robid_t [NUM_PORTS-1:0] age;
      robid_t                 held_age;
      tval_valid_d[t] = tval_valid_q[t] && !squash_hit(squash_q, tid_t'(t), tval_robid_q[t]);
      tval_robid_d[t] = tval_robid_q[t];
      tval_d[t]       = tval_q[t];
      held_age        = rob_age(tval_robid_q[t], head_i[t], part_i[t].mask);
      hit             = '0;
      take            = '0;
      age             = '0;
      for (int unsigned p = LOAD_PORT; p <= STORE_PORT; p++) begin
        hit[p] = complete_i[p].valid && complete_i[p].exc_valid &&
                 (complete_i[p].tid == tid_t'(t)) &&
                 !squash_hit(squash_q, complete_i[p].tid, complete_i[p].robid);
        age[p] = rob_age(complete_i[p].robid, head_i[t], part_i[t].mask);
      end
      for (int unsigned p = LOAD_PORT; p <= STORE_PORT; p++) begin
        take[p] = hit[p] && (!tval_valid_d[t] || (age[p] < held_age));
        for (int unsigned q = LOAD_PORT; q <= STORE_PORT; q++) begin
          if ((q < p) && hit[q] && (age[q] <= age[p])) begin
            take[p] = 1'b0;
          end
          if ((q > p) && hit[q] && (age[q] < age[p])) begin
            take[p] = 1'b0;
          end
        end
      end
      for (int unsigned p = LOAD_PORT; p <= STORE_PORT; p++) begin
        if (take[p]) begin
          tval_valid_d[t] = 1'b1;
          tval_robid_d[t] = complete_i[p].robid;
          tval_d[t]       = complete_i[p].tval;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squash_q         <= '0;
      squash_keep_q    <= '1;
      redirect_valid_q <= '0;
      redirect_pc_q    <= '0;
      redirect_cause_q <= RDR_MISPREDICT;
      trap_q           <= '0;
      tval_valid_q     <= '0;
      tval_robid_q     <= '0;
      tval_q           <= '0;
    end else begin
      squash_q         <= squash_d;
      squash_keep_q    <= squash_keep_d;
      redirect_valid_q <= redirect_valid_d;
      redirect_pc_q    <= redirect_pc_d;
      redirect_cause_q <= redirect_cause_d;
      trap_q           <= trap_d;
      tval_valid_q     <= tval_valid_d;
      tval_robid_q     <= tval_robid_d;
      tval_q           <= tval_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign squash_o = squash_q;

  // Drive the per-thread squash for the RN0 pick from flops of its own, away
  // from the heavily loaded broadcast. They hold the inverse, because the
  // same mask in true form equals the redirect valid bits and synthesis
  // would merge the two registers.
  assign squash_thread_o = ~squash_keep_q;
  assign trap_o = trap_q;
  assign mcause_o = {trap_q.cause[5], (XLEN - 6)'(0), trap_q.cause[4:0]};

  always_comb begin
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      redirect_o[t] = '0;
      if (redirect_valid_q[t]) begin
        redirect_o[t] = '{valid: 1'b1, pc: redirect_pc_q, cause: redirect_cause_q};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Check one squash and one redirect a cycle
  `RKS_ASSERT_INV(a_one_redirect, (redirect_valid_q & (redirect_valid_q - 1'b1)) == '0)
  `RKS_ASSERT_INV(a_trap_with_squash,
                  trap_q.valid == (squash_q.valid && (squash_q.kind == SQ_TRAP)))
  // Check that a mispredict always leaves its branch and older uops alive,
  // which needs one unused entry in the partition
  `RKS_ASSERT_INV(a_mispredict_not_at_head, !mispredict || (mp_first != head_i[br_ex_i.tid]))
  `RKS_ASSERT_INV(
      a_tval_matches_head,
      !(trap_valid && (trap_kind == TRAP_EXCEPTION) && (trap_exc inside {EXC_LOAD_MISALIGNED, EXC_LOAD_ACCESS, EXC_STORE_MISALIGNED, EXC_STORE_ACCESS})) || (tval_valid_q[trap_tid] && (tval_robid_q[trap_tid] == head_i[trap_tid])))
  `RKS_ASSERT_INV(
      a_no_resolve_when_flushed,
      !(br_ex_i.valid && !mp_killed && (count_i[br_ex_i.tid] != '0) && head_status_i[br_ex_i.tid].killed))

endmodule
