// Commit offers, slot select and commit records

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_rob_retire
  import rks_pkg::*;
  import rks_rob_pkg::*;
#(
    parameter int unsigned BANKS = 4
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  rob_info_t   [ NUM_THREADS-1:0][    BANKS-1:0]      head_info_i,
    input  rob_status_t [ NUM_THREADS-1:0][    BANKS-1:0]      head_status_i,
    input  logic        [ NUM_THREADS-1:0][    BANKS-1:0][4:0] head_fflags_i,
    input  robid_t      [ NUM_THREADS-1:0][    BANKS-1:0]      head_idx_i,
    input  logic        [ NUM_THREADS-1:0][ROB_CNT_W-1:0]      count_i,
    input  logic        [ NUM_THREADS-1:0][  OUTST_W-1:0]      outst_i,
    input  tmask_t                                             hold_i,
    // Only the valid, thread, kind and cause fields of the trap are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  trap_t                                              trap_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tid_t                                               first_i,
    input  tmask_t                                             ready_i,
    output commit_t     [COMMIT_WIDTH-1:0]                     cmt_o,
    output logic        [ NUM_THREADS-1:0][CMT_CNT_W-1:0]      retired_o,
    output logic        [ NUM_THREADS-1:0][          2:0]      st_release_o,
    output logic        [ NUM_THREADS-1:0][      BANKS:0][2:0] st_prefix_o,
    output logic        [ NUM_THREADS-1:0][          4:0]      fflags_o,
    output tmask_t                                             fp_dirty_o
);

  localparam int unsigned NUM_CASES = 1 << NUM_THREADS;

  // ---------------------------------------------------------------------------
  // Offers with and without the release ready
  // ---------------------------------------------------------------------------
  logic [NUM_THREADS-1:0][CMT_CNT_W-1:0] offer_held;
  logic [NUM_THREADS-1:0][CMT_CNT_W-1:0] offer_ready;

  always_comb begin
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      logic [BANKS-1:0] entry_ok;
      logic             run_held;
      logic             run_ready;
      for (int unsigned k = 0; k < BANKS; k++) begin
        entry_ok[k] = (ROB_CNT_W'(k) < count_i[t]) && head_status_i[t][k].done &&
                      !head_status_i[t][k].killed && !head_status_i[t][k].exc &&
                      !head_status_i[t][k].refetch && !head_info_i[t][k].mret &&
                      !head_info_i[t][k].fence_i &&
                      (!head_info_i[t][k].fence || ((k == 0) && (outst_i[t] == '0)));
      end
      run_held       = 1'b1;
      run_ready      = 1'b1;
      offer_held[t]  = '0;
      offer_ready[t] = '0;
      for (int unsigned k = 0; k < BANKS; k++) begin
        run_held  = run_held && entry_ok[k] && !head_info_i[t][k].store;
        run_ready = run_ready && entry_ok[k];
        if (run_held) begin
          offer_held[t] = CMT_CNT_W'(k + 1);
        end
        if (run_ready) begin
          offer_ready[t] = CMT_CNT_W'(k + 1);
        end
      end

      // Hold a head with a trap due, because an interrupt must not see its
      // head retire between the choice and the squash
      if (hold_i[t]) begin
        offer_held[t]  = '0;
        offer_ready[t] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot select for every combination of release readies
  // ---------------------------------------------------------------------------
  // The release ready arrives late from the LSU. Assign the slots for each
  // combination of the ready bits from flops alone, and let the ready bits
  // pick one assignment just in front of the commit and thread registers.
  logic [NUM_CASES-1:0][COMMIT_WIDTH-1:0]                case_valid;
  tid_t [NUM_CASES-1:0][COMMIT_WIDTH-1:0]                case_tid;
  logic [NUM_CASES-1:0][COMMIT_WIDTH-1:0][          1:0] case_offset;
  logic [NUM_CASES-1:0][ NUM_THREADS-1:0][CMT_CNT_W-1:0] case_take;
  logic [NUM_CASES-1:0][ NUM_THREADS-1:0][CMT_CNT_W-1:0] case_retired;

  for (genvar c = 0; c < NUM_CASES; c++) begin : g_case
    logic [NUM_THREADS-1:0][CMT_CNT_W-1:0] offer;

    always_comb begin
      for (int unsigned t = 0; t < NUM_THREADS; t++) begin
        offer[t] = c[t] ? offer_ready[t] : offer_held[t];
      end
    end

    rks_rob_commit u_commit (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .offer_i      (offer),
        .trap_slot_i  (trap_i.valid && (trap_i.entry || trap_i.retire)),
        .trap_tid_i   (trap_i.tid),
        .first_i      (first_i),
        .slot_valid_o (case_valid[c]),
        .slot_tid_o   (case_tid[c]),
        .slot_offset_o(case_offset[c]),
        .take_o       (case_take[c])
    );

    // Add an mret or fence.i in slot 0 before the ready select
    always_comb begin
      for (int unsigned t = 0; t < NUM_THREADS; t++) begin
        case_retired[c][t] = case_take[c][t] +
            CMT_CNT_W'(trap_i.valid && trap_i.retire && (trap_i.tid == tid_t'(t)));
      end
    end
  end

  logic [COMMIT_WIDTH-1:0]      slot_valid;
  tid_t [COMMIT_WIDTH-1:0]      slot_tid;
  logic [COMMIT_WIDTH-1:0][1:0] slot_offset;

  assign slot_valid  = case_valid[ready_i];
  assign slot_tid    = case_tid[ready_i];
  assign slot_offset = case_offset[ready_i];
  assign retired_o   = case_retired[ready_i];

  // ---------------------------------------------------------------------------
  // Commit records
  // ---------------------------------------------------------------------------
  always_comb begin
    cmt_o = '0;
    for (int unsigned s = 0; s < COMMIT_WIDTH; s++) begin
      tid_t       t;
      logic [1:0] k;
      t = slot_tid[s];
      k = slot_offset[s];
      if (slot_valid[s]) begin
        cmt_o[s].valid = 1'b1;
        cmt_o[s].tid   = t;
        cmt_o[s].robid = head_idx_i[t][k];
        cmt_o[s].pc    = head_info_i[t][k].pc;
        if ((s == 0) && trap_i.valid && trap_i.entry) begin
          cmt_o[s].trap  = 1'b1;
          cmt_o[s].cause = trap_i.cause;
        end else begin
          cmt_o[s].dst_valid = head_info_i[t][k].dst_valid;
          cmt_o[s].rclass    = head_info_i[t][k].rclass;
          cmt_o[s].areg      = head_info_i[t][k].areg;
          cmt_o[s].preg      = head_info_i[t][k].preg;
          cmt_o[s].preg_old  = head_info_i[t][k].preg_old;
          cmt_o[s].load      = head_info_i[t][k].load;
          cmt_o[s].store     = head_info_i[t][k].store;
          cmt_o[s].serialize = head_info_i[t][k].serialize;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stores, FP flags and FP writes of each retire count
  // ---------------------------------------------------------------------------
  // A thread retires a prefix of its head window, so form the store count,
  // flags and FP write of every prefix from the window alone and let the
  // retire count pick one. An mret or fence.i is neither a store nor an FP
  // write, and a trap entry retires nothing.
  logic [NUM_THREADS-1:0][BANKS:0][4:0] fflags_prefix;
  logic [NUM_THREADS-1:0][BANKS:0]      fp_dirty_prefix;

  always_comb begin
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      st_prefix_o[t][0]     = '0;
      fflags_prefix[t][0]   = '0;
      fp_dirty_prefix[t][0] = 1'b0;
      for (int unsigned k = 0; k < BANKS; k++) begin
        st_prefix_o[t][k+1] = st_prefix_o[t][k] + 3'(head_info_i[t][k].store);
        fflags_prefix[t][k+1] = fflags_prefix[t][k] | head_fflags_i[t][k];
        fp_dirty_prefix[t][k+1] = fp_dirty_prefix[t][k] ||
            (head_info_i[t][k].dst_valid && (head_info_i[t][k].rclass == RC_FP));
      end
    end
  end

  // Pick by the retire count
  always_comb begin
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      st_release_o[t] = '0;
      fflags_o[t]     = '0;
      fp_dirty_o[t]   = 1'b0;
      for (int unsigned r = 1; r <= BANKS; r++) begin
        if (retired_o[t] == CMT_CNT_W'(r)) begin
          st_release_o[t] = st_prefix_o[t][r];
          fflags_o[t]     = fflags_prefix[t][r];
          fp_dirty_o[t]   = fp_dirty_prefix[t][r];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < COMMIT_WIDTH; s++) begin : g_assert_slot
    // Check that only completed, live entries retire and traps sit in slot 0
    `RKS_ASSERT_INV(a_retire_done,
                    !cmt_o[s].valid || cmt_o[s].trap ||
                                   (((s == 0) && trap_i.valid && trap_i.retire) ?
                                    head_status_i[trap_i.tid][0].done :
                                    head_status_i[slot_tid[s]][slot_offset[s]].done))
    `RKS_ASSERT_INV(
        a_retire_live,
        !cmt_o[s].valid || cmt_o[s].trap || !head_status_i[slot_tid[s]][slot_offset[s]].killed)
    `RKS_ASSERT_INV(a_trap_slot_first, !cmt_o[s].trap || (s == 0))
    // Check that a store retires only with its thread's release ready
    `RKS_ASSERT_INV(a_store_ready, !cmt_o[s].valid || !cmt_o[s].store || ready_i[cmt_o[s].tid])
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_assert_thread
    // Check that the ready bit only lengthens an offer
    `RKS_ASSERT_INV(a_offer_ready_covers, offer_ready[t] >= offer_held[t])
  end

`ifndef SYNTHESIS
  // Count the stores of each thread in the commit records
  logic [NUM_THREADS-1:0][2:0] record_stores;

  always_comb begin
    record_stores = '0;
    for (int unsigned s = 0; s < COMMIT_WIDTH; s++) begin
      if (cmt_o[s].valid && !cmt_o[s].trap && cmt_o[s].store) begin
        record_stores[cmt_o[s].tid] = record_stores[cmt_o[s].tid] + 1'b1;
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_assert_prefix
    // Check the store count picked by the retire count against the records
    `RKS_ASSERT_INV(a_store_prefix, st_release_o[t] == record_stores[t])
    `RKS_ASSERT_INV(a_retire_in_window, retired_o[t] <= CMT_CNT_W'(BANKS))
  end
`endif

endmodule
