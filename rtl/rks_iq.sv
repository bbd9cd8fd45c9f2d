// Issue queues, wakeup and select

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_iq
  import rks_pkg::*;
(
    input  logic                                                             clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rn_uop_t       [ RENAME_WIDTH-1:0]                                ds_uop_i,
    input  src_rdy_t      [ RENAME_WIDTH-1:0][            2:0]               ds_rdy_i,
    input  squash_t                                                          squash_i,
    input  robid_t        [  NUM_THREADS-1:0]                                rob_head_i,
    output issue_t        [    NUM_PORTS-1:0]                                iss_o,
    input  fp_csr_t       [  NUM_THREADS-1:0]                                fp_csr_i,
    output wakeup_t       [     NUM_WAKE-1:0]                                wakeup_o,
    input  wakeup_t       [NUM_LATE_WAKE-1:0]                                late_wakeup_i,
    input  shadow_free_t                                                     shadow_free_i,
    output shadow_alloc_t                                                    shadow_alloc_o,
    input  ldvec_t                                                           ld_clear_i,
    input  ldvec_t                                                           ld_cancel_i,
    input  logic                                                             fill_pending_i,
    input  tmask_t                                                           restore_mask_i,
    output logic          [       NUM_IQ-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_release_o
);

  localparam int unsigned NumWakeIn = NUM_WAKE + NUM_LATE_WAKE;

  // ---------------------------------------------------------------------------
  // Nets
  // ---------------------------------------------------------------------------
  wakeup_t  [   NumWakeIn-1:0]                                    wake_all;
  src_rdy_t [RENAME_WIDTH-1:0][             2:0]                  wr_rdy;
  logic     [RENAME_WIDTH-1:0][             2:0]                  wr_early;
  logic     [      NUM_IQ-1:0][RENAME_WIDTH-1:0]                  wr_valid;
  logic     [      NUM_IQ-1:0][ NUM_THREADS-1:0][   IQ_CNT_W-1:0] freed;
  logic     [      NUM_IQ-1:0][             1:0][NUM_THREADS-1:0] sel_leave;
  logic     [      NUM_IQ-1:0][ NUM_THREADS-1:0][   IQ_CNT_W-1:0] ds_drop;
  logic     [      NUM_IQ-1:0][ NUM_THREADS-1:0][   IQ_CNT_W-1:0] release_q;
  logic     [   NUM_PORTS-1:0]                                    sel_valid;
  logic     [   NUM_PORTS-1:0]                                    sel_kill;
  logic     [   NUM_PORTS-1:0]                                    sel_wake;
  issue_t   [   NUM_PORTS-1:0]                                    sel_uop;
  logic     [   NUM_PORTS-1:0][             2:0]                  sel_need;
  rd_port_t [   NUM_PORTS-1:0][             2:0]                  sel_rd;
  issue_t   [   NUM_PORTS-1:0]                                    iss_q;
  ldvec_t   [      NUM_IQ-1:0]                                    shadow_vec;
  ldvec_t                                                         resolve_next;
  logic     [      NUM_IQ-1:0][     IQ_SIZE-1:0]                  replay;
  logic     [      NUM_IQ-1:0]                                    replay_again;
  logic     [             2:0]                                    alu2_free;
  logic     [             1:0]                                    fp1_free;
  // Only INT1 holds single-cycle ALU2 uops
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [      NUM_IQ-1:0]                                    short_wait;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the memory queue holds loads
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [      NUM_IQ-1:0]                                    load_found;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read-port loans, and the demand for the next cycle's, by issue port. The
  // ALU ports have no demand and the borrowing ports no busy ports.
  logic     [   NUM_PORTS-1:0][             1:0]                  alu_lent;
  logic     [   NUM_PORTS-1:0][             1:0]                  loan_int;
  logic     [   NUM_PORTS-1:0][             1:0]                  loan_fp;
  logic                                                           loan_short;
  logic                                                           loan_kept;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [   NUM_PORTS-1:0][             1:0]                  dem_int;
  logic     [   NUM_PORTS-1:0][             1:0]                  dem_fp;
  logic     [   NUM_PORTS-1:0][             1:0]                  busy;
  logic     [   NUM_PORTS-1:0][             1:0]                  idle;
  logic     [   NUM_PORTS-1:0]                                    alu_wait;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic iq_e queue_of(port_e port);
    unique case (port)
      PORT_ALU0, PORT_ALU1:  return IQ_INT0;
      PORT_ALU2:             return IQ_INT1;
      PORT_LOAD, PORT_STORE: return IQ_MEM;
      default:               return IQ_FP;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Dispatch: scoreboard read ORed with this cycle's wakeups, masks applied
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int w = 0; w < NUM_WAKE; w++) begin
      wake_all[w] = wakeup_o[w];
    end
    for (int w = 0; w < NUM_LATE_WAKE; w++) begin
      wake_all[NUM_WAKE+w] = late_wakeup_i[w];
    end
  end

  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      pr_t [2:0] srcs;
      srcs = {ds_uop_i[k].psrc3, ds_uop_i[k].psrc2, ds_uop_i[k].psrc1};
      for (int s = 0; s < 3; s++) begin
        pr_t    src;
        logic   woken;
        logic   early;
        ldvec_t wake_vec;
        src      = srcs[s];
        woken    = 1'b0;
        early    = 1'b0;
        wake_vec = '0;
        for (int w = 0; w < NumWakeIn; w++) begin
          if (wake_all[w].valid && (wake_all[w].rclass == src.rclass) &&
              (wake_all[w].preg == src.preg)) begin
            woken = 1'b1;
            if (w < NUM_WAKE) begin
              early    = 1'b1;
              wake_vec = wake_vec | wake_all[w].ldvec;
            end
          end
        end
        wr_early[k][s] = src.valid && !ds_uop_i[k].src_in_group[s] && early;
        if (!src.valid) begin
          wr_rdy[k][s] = '{ready: 1'b1, ldvec: '0};
        end else if (ds_uop_i[k].src_in_group[s]) begin
          wr_rdy[k][s] = '{ready: 1'b0, ldvec: '0};
        end else if (woken) begin
          wr_rdy[k][s] = '{ready: 1'b1, ldvec: wake_vec};
        end else if (ds_rdy_i[k][s].ready && ((ds_rdy_i[k][s].ldvec & ld_cancel_i) == '0)) begin
          wr_rdy[k][s] = '{ready: 1'b1, ldvec: ds_rdy_i[k][s].ldvec & ~ld_clear_i};
        end else begin
          wr_rdy[k][s] = '{ready: 1'b0, ldvec: '0};
        end
      end
    end
  end

  // Queue writes; a uop killed here, carrying an exception or raising the FP
  // illegal-instruction check releases its reserved entry through
  // iq_release_o instead. Without FP an FP uop reserved no entry.
  always_comb begin
    wr_valid = '0;
    ds_drop  = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      iq_e  queue;
      logic drop;
      queue = queue_of(ds_uop_i[k].port);
      drop = ds_uop_i[k].exc_valid || fp_illegal(ds_uop_i[k], fp_csr_i[ds_uop_i[k].tid]) ||
          squash_hit(squash_i, ds_uop_i[k].tid, ds_uop_i[k].robid);
      if (ds_uop_i[k].valid && (ds_uop_i[k].uclass != UC_NOP) && (int'(queue) < NUM_IQ)) begin
        if (drop) begin
          ds_drop[queue][ds_uop_i[k].tid] = ds_drop[queue][ds_uop_i[k].tid] + 1'b1;
        end else begin
          wr_valid[queue][k] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  rks_iq_queue #(
      .NUM_QPORTS(2),
      .PORT0     (PORT_ALU0),
      .PORT1     (PORT_ALU1)
  ) u_int0 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (wr_valid[IQ_INT0]),
      .wr_uop_i      (ds_uop_i),
      .wr_rdy_i      (wr_rdy),
      .wr_early_i    (wr_early),
      .squash_i      (squash_i),
      .rob_head_i    (rob_head_i),
      .wakeup_i      (wake_all),
      .ld_clear_i    (ld_clear_i),
      .ld_cancel_i   (ld_cancel_i),
      .resolve_next_i(resolve_next),
      .fill_pending_i(fill_pending_i),
      .br_hold_i     (restore_mask_i),
      .alu2_free_i   (alu2_free),
      .fp1_free_i    (fp1_free),
      .alu_lent_i    (alu_lent[PORT_ALU1:PORT_ALU0]),
      .loan_int_i    (loan_int[PORT_ALU1:PORT_ALU0]),
      .loan_fp_i     (loan_fp[PORT_ALU1:PORT_ALU0]),
      .loan_short_i  (loan_short),
      .loan_kept_i   (loan_kept),
      .sel_valid_o   (sel_valid[PORT_ALU1:PORT_ALU0]),
      .sel_uop_o     (sel_uop[PORT_ALU1:PORT_ALU0]),
      .sel_kill_o    (sel_kill[PORT_ALU1:PORT_ALU0]),
      .sel_wake_o    (sel_wake[PORT_ALU1:PORT_ALU0]),
      .sel_need_o    (sel_need[PORT_ALU1:PORT_ALU0]),
      .dem_int_o     (dem_int[PORT_ALU1:PORT_ALU0]),
      .dem_fp_o      (dem_fp[PORT_ALU1:PORT_ALU0]),
      .busy_o        (busy[PORT_ALU1:PORT_ALU0]),
      .alu_wait_o    (alu_wait[PORT_ALU1:PORT_ALU0]),
      .short_wait_o  (short_wait[IQ_INT0]),
      .idle_o        (idle[PORT_ALU1:PORT_ALU0]),
      .load_found_o  (load_found[IQ_INT0]),
      .freed_o       (freed[IQ_INT0]),
      .sel_leave_o   (sel_leave[IQ_INT0]),
      .shadow_vec_o  (shadow_vec[IQ_INT0]),
      .replay_o      (replay[IQ_INT0]),
      .replay_again_o(replay_again[IQ_INT0])
  );

  rks_iq_queue #(
      .NUM_QPORTS(1),
      .PORT0     (PORT_ALU2),
      .PORT1     (PORT_ALU2)
  ) u_int1 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (wr_valid[IQ_INT1]),
      .wr_uop_i      (ds_uop_i),
      .wr_rdy_i      (wr_rdy),
      .wr_early_i    (wr_early),
      .squash_i      (squash_i),
      .rob_head_i    (rob_head_i),
      .wakeup_i      (wake_all),
      .ld_clear_i    (ld_clear_i),
      .ld_cancel_i   (ld_cancel_i),
      .resolve_next_i(resolve_next),
      .fill_pending_i(fill_pending_i),
      .br_hold_i     ('0),
      .alu2_free_i   (alu2_free),
      .fp1_free_i    (fp1_free),
      .alu_lent_i    (alu_lent[PORT_ALU2]),
      .loan_int_i    (loan_int[PORT_ALU2]),
      .loan_fp_i     (loan_fp[PORT_ALU2]),
      .loan_short_i  (loan_short),
      .loan_kept_i   (loan_kept),
      .sel_valid_o   (sel_valid[PORT_ALU2]),
      .sel_uop_o     (sel_uop[PORT_ALU2]),
      .sel_kill_o    (sel_kill[PORT_ALU2]),
      .sel_wake_o    (sel_wake[PORT_ALU2]),
      .sel_need_o    (sel_need[PORT_ALU2]),
      .dem_int_o     (dem_int[PORT_ALU2]),
      .dem_fp_o      (dem_fp[PORT_ALU2]),
      .busy_o        (busy[PORT_ALU2]),
      .alu_wait_o    (alu_wait[PORT_ALU2]),
      .short_wait_o  (short_wait[IQ_INT1]),
      .idle_o        (idle[PORT_ALU2]),
      .load_found_o  (load_found[IQ_INT1]),
      .freed_o       (freed[IQ_INT1]),
      .sel_leave_o   (sel_leave[IQ_INT1][0]),
      .shadow_vec_o  (shadow_vec[IQ_INT1]),
      .replay_o      (replay[IQ_INT1]),
      .replay_again_o(replay_again[IQ_INT1])
  );

  assign sel_leave[IQ_INT1][1] = '0;

  rks_iq_queue #(
      .NUM_QPORTS(2),
      .PORT0     (PORT_LOAD),
      .PORT1     (PORT_STORE)
  ) u_mem (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (wr_valid[IQ_MEM]),
      .wr_uop_i      (ds_uop_i),
      .wr_rdy_i      (wr_rdy),
      .wr_early_i    (wr_early),
      .squash_i      (squash_i),
      .rob_head_i    (rob_head_i),
      .wakeup_i      (wake_all),
      .ld_clear_i    (ld_clear_i),
      .ld_cancel_i   (ld_cancel_i),
      .resolve_next_i(resolve_next),
      .fill_pending_i(fill_pending_i),
      .br_hold_i     ('0),
      .alu2_free_i   (alu2_free),
      .fp1_free_i    (fp1_free),
      .alu_lent_i    (alu_lent[PORT_STORE:PORT_LOAD]),
      .loan_int_i    (loan_int[PORT_STORE:PORT_LOAD]),
      .loan_fp_i     (loan_fp[PORT_STORE:PORT_LOAD]),
      .loan_short_i  (loan_short),
      .loan_kept_i   (loan_kept),
      .sel_valid_o   (sel_valid[PORT_STORE:PORT_LOAD]),
      .sel_uop_o     (sel_uop[PORT_STORE:PORT_LOAD]),
      .sel_kill_o    (sel_kill[PORT_STORE:PORT_LOAD]),
      .sel_wake_o    (sel_wake[PORT_STORE:PORT_LOAD]),
      .sel_need_o    (sel_need[PORT_STORE:PORT_LOAD]),
      .dem_int_o     (dem_int[PORT_STORE:PORT_LOAD]),
      .dem_fp_o      (dem_fp[PORT_STORE:PORT_LOAD]),
      .busy_o        (busy[PORT_STORE:PORT_LOAD]),
      .alu_wait_o    (alu_wait[PORT_STORE:PORT_LOAD]),
      .short_wait_o  (short_wait[IQ_MEM]),
      .idle_o        (idle[PORT_STORE:PORT_LOAD]),
      .load_found_o  (load_found[IQ_MEM]),
      .freed_o       (freed[IQ_MEM]),
      .sel_leave_o   (sel_leave[IQ_MEM]),
      .shadow_vec_o  (shadow_vec[IQ_MEM]),
      .replay_o      (replay[IQ_MEM]),
      .replay_again_o(replay_again[IQ_MEM])
  );

  if (HAS_FP) begin : g_fp
    rks_iq_queue #(
        .NUM_QPORTS(2),
        .PORT0     (PORT_FP0),
        .PORT1     (PORT_FP1)
    ) u_fp (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .wr_valid_i    (wr_valid[NUM_IQ-1]),
        .wr_uop_i      (ds_uop_i),
        .wr_rdy_i      (wr_rdy),
        .wr_early_i    (wr_early),
        .squash_i      (squash_i),
        .rob_head_i    (rob_head_i),
        .wakeup_i      (wake_all),
        .ld_clear_i    (ld_clear_i),
        .ld_cancel_i   (ld_cancel_i),
        .resolve_next_i(resolve_next),
        .fill_pending_i(fill_pending_i),
        .br_hold_i     ('0),
        .alu2_free_i   (alu2_free),
        .fp1_free_i    (fp1_free),
        .alu_lent_i    (alu_lent[NUM_PORTS-1:NUM_PORTS-2]),
        .loan_int_i    (loan_int[NUM_PORTS-1:NUM_PORTS-2]),
        .loan_fp_i     (loan_fp[NUM_PORTS-1:NUM_PORTS-2]),
        .loan_short_i  (loan_short),
        .loan_kept_i   (loan_kept),
        .sel_valid_o   (sel_valid[NUM_PORTS-1:NUM_PORTS-2]),
        .sel_uop_o     (sel_uop[NUM_PORTS-1:NUM_PORTS-2]),
        .sel_kill_o    (sel_kill[NUM_PORTS-1:NUM_PORTS-2]),
        .sel_wake_o    (sel_wake[NUM_PORTS-1:NUM_PORTS-2]),
        .sel_need_o    (sel_need[NUM_PORTS-1:NUM_PORTS-2]),
        .dem_int_o     (dem_int[NUM_PORTS-1:NUM_PORTS-2]),
        .dem_fp_o      (dem_fp[NUM_PORTS-1:NUM_PORTS-2]),
        .busy_o        (busy[NUM_PORTS-1:NUM_PORTS-2]),
        .alu_wait_o    (alu_wait[NUM_PORTS-1:NUM_PORTS-2]),
        .short_wait_o  (short_wait[NUM_IQ-1]),
        .idle_o        (idle[NUM_PORTS-1:NUM_PORTS-2]),
        .load_found_o  (load_found[NUM_IQ-1]),
        .freed_o       (freed[NUM_IQ-1]),
        .sel_leave_o   (sel_leave[NUM_IQ-1]),
        .shadow_vec_o  (shadow_vec[NUM_IQ-1]),
        .replay_o      (replay[NUM_IQ-1]),
        .replay_again_o(replay_again[NUM_IQ-1])
    );
  end

  // ---------------------------------------------------------------------------
  // Read ports, wakeups and pipes
  // ---------------------------------------------------------------------------
  rks_iq_read u_read (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dem_int_i     (dem_int[NUM_PORTS-1:NUM_ALU]),
      .dem_fp_i      (dem_fp[NUM_PORTS-1:NUM_ALU]),
      .busy_i        (busy[NUM_ALU-1:0]),
      .idle_i        (idle[NUM_ALU-1:0]),
      .alu_wait_i    (alu_wait[NUM_ALU-1:0]),
      .alu2_hold_i   (short_wait[IQ_INT1]),
      .load_found_i  (load_found[IQ_MEM]),
      .fill_pending_i(fill_pending_i),
      .alu_lent_o    (alu_lent[NUM_ALU-1:0]),
      .loan_int_o    (loan_int[NUM_PORTS-1:NUM_ALU]),
      .loan_fp_o     (loan_fp[NUM_PORTS-1:NUM_ALU]),
      .unserved_o    (loan_short),
      .kept_o        (loan_kept),
      .sel_valid_i   (sel_valid),
      .sel_uop_i     (sel_uop),
      .sel_need_i    (sel_need),
      .rd_o          (sel_rd)
  );

  // ALU ports borrow nothing, and borrowing ports lend nothing
  assign alu_lent[NUM_PORTS-1:NUM_ALU] = '0;
  assign loan_int[NUM_ALU-1:0]         = '0;
  assign loan_fp[NUM_ALU-1:0]          = '0;

  rks_iq_pipe u_pipe (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sel_valid_i   (sel_valid),
      .sel_uop_i     (sel_uop),
      .sel_kill_i    (sel_kill),
      .sel_wake_i    (sel_wake),
      .squash_i      (squash_i),
      .ld_clear_i    (ld_clear_i),
      .ld_cancel_i   (ld_cancel_i),
      .shadow_free_i (shadow_free_i),
      .wakeup_o      (wakeup_o),
      .shadow_alloc_o(shadow_alloc_o),
      .resolve_next_o(resolve_next),
      .alu2_free_o   (alu2_free),
      .fp1_free_o    (fp1_free)
  );

  // ---------------------------------------------------------------------------
  // Issue registers and release counts
  // ---------------------------------------------------------------------------
  // Add the selected entries that leave last, to keep the select off the
  // per-entry counts. The load port's entry is added after everything else,
  // so that fill-pending meets only the final increment.
  logic [NUM_IQ-1:0][NUM_THREADS-1:0][         1:0] sel_left;
  logic [NUM_IQ-1:0][NUM_THREADS-1:0]               load_left;
  logic [NUM_IQ-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] release_base;

  always_comb begin
    for (int q = 0; q < NUM_IQ; q++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (q == int'(IQ_MEM)) begin
          sel_left[q][t]  = 2'(sel_leave[q][1][t]);
          load_left[q][t] = sel_leave[q][0][t] && !fill_pending_i;
        end else begin
          sel_left[q][t]  = 2'(sel_leave[q][0][t]) + 2'(sel_leave[q][1][t]);
          load_left[q][t] = 1'b0;
        end
        release_base[q][t] = freed[q][t] + ds_drop[q][t] + IQ_CNT_W'(sel_left[q][t]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_q     <= '0;
      release_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        iss_q[p]       <= sel_uop[p];
        iss_q[p].valid <= sel_valid[p] && !sel_kill[p];
        iss_q[p].rd    <= sel_rd[p];
      end
      for (int q = 0; q < NUM_IQ; q++) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          release_q[q][t] <= load_left[q][t] ? (release_base[q][t] + 1'b1) : release_base[q][t];
        end
      end
    end
  end

  assign iss_o        = iss_q;
  assign iq_release_o = release_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  `RKS_ASSERT_INV(a_no_spec_select,
                  !sel_valid[PORT_LOAD] || sel_kill[PORT_LOAD] || (sel_uop[PORT_LOAD].ldvec == '0))
  `RKS_ASSERT_INV(a_no_load_in_fill_gap, !fill_pending_i || !sel_valid[PORT_LOAD])

  // The queues merge wakeup vectors without the masks, and late vectors not at all
  for (genvar w = 0; w < NUM_WAKE; w++) begin : g_wake_assert
    `RKS_ASSERT_INV(a_wake_vec_cleared,
                    !wakeup_o[w].valid || ((wakeup_o[w].ldvec & (ld_clear_i | ld_cancel_i)) == '0))
  end
  for (genvar w = 0; w < NUM_LATE_WAKE; w++) begin : g_late_assert
    `RKS_ASSERT_INV(a_late_wake_no_vec, !late_wakeup_i[w].valid || (late_wakeup_i[w].ldvec == '0))
  end
`endif

  // ---------------------------------------------------------------------------
  // Cover properties
  // ---------------------------------------------------------------------------
  logic [$clog2(NUM_IQ * IQ_SIZE + 1)-1:0] replay_count;

  always_comb begin
    replay_count = '0;
    for (int q = 0; q < NUM_IQ; q++) begin
      for (int i = 0; i < IQ_SIZE; i++) begin
        replay_count = replay_count + replay[q][i];
      end
    end
  end

  `RKS_COVER(c_replay_none, (ld_cancel_i != '0) && (replay_count == '0))
  `RKS_COVER(c_replay_one, (ld_cancel_i != '0) && (replay_count == 1))
  `RKS_COVER(c_replay_many, (ld_cancel_i != '0) && (replay_count >= 4))
  `RKS_COVER(c_replay_again, replay_again != '0)
  `RKS_COVER(c_shadow_hit_int0, (shadow_vec[IQ_INT0] & ld_clear_i) != '0)
  `RKS_COVER(c_shadow_hit_int1, (shadow_vec[IQ_INT1] & ld_clear_i) != '0)
  `RKS_COVER(c_shadow_hit_mem, (shadow_vec[IQ_MEM] & ld_clear_i) != '0)
  `RKS_COVER(c_shadow_miss_int0, (shadow_vec[IQ_INT0] & ld_cancel_i) != '0)
  `RKS_COVER(c_shadow_miss_int1, (shadow_vec[IQ_INT1] & ld_cancel_i) != '0)
  `RKS_COVER(c_shadow_miss_mem, (shadow_vec[IQ_MEM] & ld_cancel_i) != '0)

  if (HAS_FP) begin : g_fp_cover
    `RKS_COVER(c_shadow_hit_fp, (shadow_vec[NUM_IQ-1] & ld_clear_i) != '0)
    `RKS_COVER(c_shadow_miss_fp, (shadow_vec[NUM_IQ-1] & ld_cancel_i) != '0)
  end

endmodule
