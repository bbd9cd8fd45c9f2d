// Thread priority and suspension policy

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_alloc
  import rks_pkg::*;
(
    input  logic                                      clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Queue caps and the thread-enable target are read by other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                      cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tmask_t                                    active_i,
    input  logic    [NUM_THREADS-1:0][PREG_CNT_W-1:0] int_occ_i,
    input  logic    [NUM_THREADS-1:0][  ICOUNT_W-1:0] icount_i,
    input  tmask_t                                    elig_i,
    // Only the thread of the pick is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  pick_t                                     pick_i,
    // Only the valid bit, thread and class of ALU0's register-read uop are read
    input  issue_t                                    alu0_rr_i,
    // Only the cover of a starved thread's mispredict reads the resolution,
    // which synthesis leaves unconnected
    input  br_res_t                                   br_res_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output tid_t    [NUM_THREADS-1:0]                 prio_o,
    output tmask_t                                    resolving_o,
    output tmask_t                                    susp_o,
    output logic    [NUM_THREADS-1:0][     ACC_W-1:0] acc_last_o,
    output logic    [NUM_THREADS-1:0][          31:0] susp_count_o,
    output logic                                      susp_valid_o,
    output tid_t                                      susp_tid_o
);

  // Window cycle (from 0) in which the decision is registered. The two
  // products take one cycle per two threshold bits before it.
  localparam int unsigned DecideCycle = 4;
  localparam int unsigned ProdW = ACC_W + 8;
  localparam int unsigned StarveW = $clog2(STARVE_LIMIT + 1);
  localparam int unsigned DemoteW = $clog2(IQ_SIZE + 1);
  localparam int unsigned OccSumW = PREG_CNT_W + TID_W;

  // Multiply a window length by the shared pool size, one adder per set bit
  function automatic logic [ACC_W-1:0] pool_times(logic [WINDOW_W-1:0] window);
    logic [ACC_W-1:0] product;
    product = '0;
    for (int b = 0; b < 32; b++) begin
      if (POOL_INT[b]) begin
        product = product + (ACC_W'(window) << b);
      end
    end
    return product;
  endfunction

  // ---------------------------------------------------------------------------
  // Window and accumulators
  // ---------------------------------------------------------------------------
  logic [   WINDOW_W-1:0]            win_q;
  logic [   WINDOW_W-1:0]            win_d;
  logic [   WINDOW_W-1:0]            cycle_q;
  logic [   WINDOW_W-1:0]            cycle_d;
  logic [            7:0]            th_o_q;
  logic [            7:0]            th_o_d;
  logic [            7:0]            th_ih_q;
  logic [            7:0]            th_ih_d;
  logic [NUM_THREADS-1:0][ACC_W-1:0] acc_q;
  logic [NUM_THREADS-1:0][ACC_W-1:0] acc_d;
  logic [      ACC_W-1:0]            total_q;
  logic [      ACC_W-1:0]            total_d;
  logic [NUM_THREADS-1:0][ACC_W-1:0] acc_last_q;
  logic [NUM_THREADS-1:0][ACC_W-1:0] acc_last_d;
  logic [      ACC_W-1:0]            total_last_q;
  logic [      ACC_W-1:0]            total_last_d;
  logic [    OccSumW-1:0]            occ_sum;
  logic                              window_end;

  always_comb begin
    occ_sum = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      occ_sum = occ_sum + OccSumW'(int_occ_i[t]);
    end
  end

  assign window_end = cycle_q == (win_q - 1'b1);

  always_comb begin
    win_d        = win_q;
    th_o_d       = th_o_q;
    th_ih_d      = th_ih_q;
    acc_last_d   = acc_last_q;
    total_last_d = total_last_q;
    for (int t = 0; t < NUM_THREADS; t++) begin
      acc_d[t] = acc_q[t] + ACC_W'(int_occ_i[t]);
    end
    total_d = total_q + ACC_W'(occ_sum);
    cycle_d = cycle_q + 1'b1;

    // Close the window and take the new settings
    if (window_end) begin
      acc_last_d   = acc_d;
      total_last_d = total_d;
      acc_d        = '0;
      total_d      = '0;
      cycle_d      = '0;
      win_d        = cfg_i.window;
      th_o_d       = cfg_i.th_o;
      th_ih_d      = cfg_i.th_ih;
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold products after the window end
  // ---------------------------------------------------------------------------
  // prod_o = th_o x W x pool and prod_ih = th_ih x total, two bits a cycle
  logic [      ACC_W-1:0]                  wpool_q;
  logic [      ACC_W-1:0]                  wpool_d;
  logic [            7:0]                  th_o_bits_q;
  logic [            7:0]                  th_o_bits_d;
  logic [            7:0]                  th_ih_bits_q;
  logic [            7:0]                  th_ih_bits_d;
  logic [      ProdW-1:0]                  prod_o_q;
  logic [      ProdW-1:0]                  prod_o_d;
  logic [      ProdW-1:0]                  prod_ih_q;
  logic [      ProdW-1:0]                  prod_ih_d;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0] beats_q;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0] beats_d;

  always_comb begin
    wpool_d      = wpool_q;
    th_o_bits_d  = th_o_bits_q;
    th_ih_bits_d = th_ih_bits_q;
    prod_o_d     = prod_o_q;
    prod_ih_d    = prod_ih_q;
    beats_d      = beats_q;

    if (window_end) begin
      wpool_d      = pool_times(win_q);
      th_o_bits_d  = th_o_q;
      th_ih_bits_d = th_ih_q;
      prod_o_d     = '0;
      prod_ih_d    = '0;
    end else if (cycle_q < WINDOW_W'(DecideCycle)) begin
      prod_o_d = (prod_o_q << 2) +
                 (th_o_bits_q[7] ? (ProdW'(wpool_q) << 1) : '0) +
                 (th_o_bits_q[6] ? ProdW'(wpool_q) : '0);
      prod_ih_d = (prod_ih_q << 2) +
                  (th_ih_bits_q[7] ? (ProdW'(total_last_q) << 1) : '0) +
                  (th_ih_bits_q[6] ? ProdW'(total_last_q) : '0);
      th_o_bits_d = th_o_bits_q << 2;
      th_ih_bits_d = th_ih_bits_q << 2;
    end

    // Rank every pair of accumulators, lower thread first on a tie. The
    // candidate is chosen from these in the decision cycle, because only the
    // threads active in that cycle may be suspended.
    if (cycle_q == '0) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int u = 0; u < NUM_THREADS; u++) begin
          beats_d[t][u] = (t < u) ? (acc_last_q[t] >= acc_last_q[u]) :
              (acc_last_q[t] > acc_last_q[u]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Suspension decision
  // ---------------------------------------------------------------------------
  logic                           susp_valid_q;
  logic                           susp_valid_d;
  tid_t                           susp_tid_q;
  tid_t                           susp_tid_d;
  logic                           last_valid_q;
  logic                           last_valid_d;
  tid_t                           last_tid_q;
  tid_t                           last_tid_d;
  logic   [NUM_THREADS-1:0][31:0] susp_count_q;
  logic   [NUM_THREADS-1:0][31:0] susp_count_d;
  tmask_t                         candidate;
  tmask_t                         over_single;
  tid_t                           cand_tid;
  logic                           over_total;
  logic                           shared;
  logic                           decide;

  assign shared     = thread_count(active_i) >= TCNT_W'(2);
  assign over_total = {total_last_q, 8'b0} > prod_o_q;

  // Pick the highest accumulator among the threads active now
  always_comb begin
    cand_tid = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      candidate[t] = active_i[t];
      for (int u = 0; u < NUM_THREADS; u++) begin
        if ((u != t) && active_i[u] && !beats_q[t][u]) begin
          candidate[t] = 1'b0;
        end
      end
      over_single[t] = {acc_last_q[t], 8'b0} > prod_ih_q;
      if (candidate[t]) begin
        cand_tid = tid_t'(t);
      end
    end
  end

  // The record of the last decision survives a clear of SUSP_EN, so that a
  // thread suspended in one window is never suspended in the next
  assign decide = cfg_i.susp_en && shared && over_total && |(candidate & over_single) &&
                  !(last_valid_q && (last_tid_q == cand_tid));

  always_comb begin
    susp_valid_d = susp_valid_q;
    susp_tid_d   = susp_tid_q;
    last_valid_d = last_valid_q;
    last_tid_d   = last_tid_q;
    susp_count_d = susp_count_q;
    if (cycle_q == WINDOW_W'(DecideCycle)) begin
      susp_valid_d = decide;
      last_valid_d = decide;
      if (decide) begin
        susp_tid_d             = cand_tid;
        last_tid_d             = cand_tid;
        susp_count_d[cand_tid] = susp_count_q[cand_tid] + 1'b1;
      end
    end
    if (!cfg_i.susp_en) begin
      susp_valid_d = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Priority order
  // ---------------------------------------------------------------------------
  // The order is formed for every possible pick of this cycle, and the pick
  // only selects one at the end, because it arrives late.
  logic   [NUM_THREADS-1:0][    StarveW-1:0] starve_q;
  logic   [NUM_THREADS-1:0][    StarveW-1:0] starve_d;
  tmask_t                                    starve_next;
  logic   [NUM_THREADS-1:0][NUM_THREADS-1:0] ic_less;
  logic   [NUM_THREADS-1:0][NUM_THREADS-1:0] ic_same;
  tmask_t                                    branch_rr;
  tmask_t                                    exempt;
  logic   [NUM_THREADS-1:0][    DemoteW-1:0] demote_q;
  logic   [NUM_THREADS-1:0][    DemoteW-1:0] demote_d;
  tid_t                                      rr_q;
  tid_t                                      rr_d;
  tid_t   [  NUM_THREADS:0][NUM_THREADS-1:0] order;
  tmask_t [  NUM_THREADS:0]                  order_last;
  tid_t   [NUM_THREADS-1:0]                  prio_q;
  tid_t   [NUM_THREADS-1:0]                  prio_d;
  tmask_t                                    resolving_q;
  tmask_t                                    resolving_d;

  // Starvation counts
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      starve_next[t] = (starve_q[t] == StarveW'(STARVE_LIMIT)) ||
                       ((starve_q[t] == StarveW'(STARVE_LIMIT - 1)) && elig_i[t]);
      if (!active_i[t] || (pick_i.valid && (pick_i.tid == tid_t'(t)))) begin
        starve_d[t] = '0;
      end else if (elig_i[t] && (starve_q[t] != StarveW'(STARVE_LIMIT))) begin
        starve_d[t] = starve_q[t] + 1'b1;
      end else begin
        starve_d[t] = starve_q[t];
      end
    end
  end

  // Compare ICOUNT once for every pair
  always_comb begin
    for (int u = 0; u < NUM_THREADS; u++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        ic_less[u][t] = icount_i[u] < icount_i[t];
        ic_same[u][t] = icount_i[u] == icount_i[t];
      end
    end
  end

  // A thread whose branch or jump reads its registers in this cycle resolves
  // in the next one, which is the cycle of this order. Put it behind the
  // others, starved or not, so that a pick of its possibly wrong path, which a
  // mispredict discards at RN1, is made only when no other thread can rename.
  // A waiting thread adds no INT0 entries, so it has at most IQ_SIZE branches
  // left to resolve. The count of its starved demotions stops there and keeps
  // the progress bound whatever ALU0's register read carries.
  always_comb begin
    branch_rr = '0;
    if (alu0_rr_i.valid && ((alu0_rr_i.uclass == UC_BRANCH) || (alu0_rr_i.uclass == UC_JAL) ||
                            (alu0_rr_i.uclass == UC_JALR))) begin
      branch_rr[alu0_rr_i.tid] = 1'b1;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      exempt[t] = starve_next[t] && (demote_q[t] == DemoteW'(IQ_SIZE));
      if (!active_i[t] || (pick_i.valid && (pick_i.tid == tid_t'(t)))) begin
        demote_d[t] = '0;
      end else if (branch_rr[t] && starve_next[t] && !exempt[t]) begin
        demote_d[t] = demote_q[t] + 1'b1;
      end else begin
        demote_d[t] = demote_q[t];
      end
    end
  end

  // Rank every thread for each possible pick
  for (genvar v = 0; v <= NUM_THREADS; v++) begin : g_order
    tid_t                                rr_next;
    tmask_t                              starved;
    tmask_t                              resolving;
    logic   [NUM_THREADS-1:0][TID_W-1:0] rr_distance;
    logic   [NUM_THREADS-1:0][TID_W-1:0] rank;

    always_comb begin
      if (v == NUM_THREADS) begin
        rr_next = rr_q;
      end else begin
        rr_next = (v == NUM_THREADS - 1) ? '0 : tid_t'(v + 1);
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        starved[t] = cfg_i.icount_en && active_i[t] && starve_next[t] && (t != v);
        resolving[t] = branch_rr[t] && !(exempt[t] && (t != v));
        rr_distance[t] = TID_W'(tid_t'(t) - rr_next);
      end
      order_last[v] = resolving & active_i;
    end

    always_comb begin
      order[v] = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        rank[t] = '0;
        for (int u = 0; u < NUM_THREADS; u++) begin
          logic ahead;
          if (active_i[u] != active_i[t]) begin
            ahead = active_i[u];
          end else if (resolving[u] != resolving[t]) begin
            ahead = resolving[t];
          end else if (starved[u] != starved[t]) begin
            ahead = starved[u];
          end else if (cfg_i.icount_en && !ic_same[u][t]) begin
            ahead = ic_less[u][t];
          end else begin
            ahead = rr_distance[u] < rr_distance[t];
          end
          if ((u != t) && ahead) begin
            rank[t] = rank[t] + 1'b1;
          end
        end
        order[v][rank[t]] = tid_t'(t);
      end
    end
  end

  // Register the threads put last for resolving with the order, because
  // rks_disp keeps their restore marks from lifting them over it
  always_comb begin
    if (pick_i.valid) begin
      rr_d        = (pick_i.tid == tid_t'(NUM_THREADS - 1)) ? '0 : pick_i.tid + 1'b1;
      prio_d      = order[pick_i.tid];
      resolving_d = order_last[pick_i.tid];
    end else begin
      rr_d        = rr_q;
      prio_d      = order[NUM_THREADS];
      resolving_d = order_last[NUM_THREADS];
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q        <= WINDOW_W'(WINDOW_RESET);
      cycle_q      <= '0;
      th_o_q       <= 8'(TH_O_RESET);
      th_ih_q      <= 8'(TH_IH_RESET);
      acc_q        <= '0;
      total_q      <= '0;
      acc_last_q   <= '0;
      total_last_q <= '0;
      wpool_q      <= '0;
      th_o_bits_q  <= '0;
      th_ih_bits_q <= '0;
      prod_o_q     <= '0;
      prod_ih_q    <= '0;
      beats_q      <= '0;
      susp_valid_q <= 1'b0;
      susp_tid_q   <= '0;
      last_valid_q <= 1'b0;
      last_tid_q   <= '0;
      susp_count_q <= '0;
      starve_q     <= '0;
      demote_q     <= '0;
      rr_q         <= '0;
      resolving_q  <= '0;
      for (int i = 0; i < NUM_THREADS; i++) begin
        prio_q[i] <= tid_t'(i);
      end
    end else begin
      win_q        <= win_d;
      cycle_q      <= cycle_d;
      th_o_q       <= th_o_d;
      th_ih_q      <= th_ih_d;
      acc_q        <= acc_d;
      total_q      <= total_d;
      acc_last_q   <= acc_last_d;
      total_last_q <= total_last_d;
      wpool_q      <= wpool_d;
      th_o_bits_q  <= th_o_bits_d;
      th_ih_bits_q <= th_ih_bits_d;
      prod_o_q     <= prod_o_d;
      prod_ih_q    <= prod_ih_d;
      beats_q      <= beats_d;
      susp_valid_q <= susp_valid_d;
      susp_tid_q   <= susp_tid_d;
      last_valid_q <= last_valid_d;
      last_tid_q   <= last_tid_d;
      susp_count_q <= susp_count_d;
      starve_q     <= starve_d;
      demote_q     <= demote_d;
      rr_q         <= rr_d;
      prio_q       <= prio_d;
      resolving_q  <= resolving_d;
    end
  end

  assign prio_o       = prio_q;
  assign resolving_o  = resolving_q;
  assign acc_last_o   = acc_last_q;
  assign susp_count_o = susp_count_q;
  assign susp_valid_o = susp_valid_q;
  assign susp_tid_o   = susp_tid_q;

  always_comb begin
    susp_o = '0;
    susp_o[susp_tid_q] = susp_valid_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic prio_perm;

  always_comb begin
    tmask_t seen;
    seen = '0;
    for (int i = 0; i < NUM_THREADS; i++) begin
      seen[prio_q[i]] = 1'b1;
    end
    prio_perm = &seen;
  end

  `RKS_ASSERT_INV(a_prio_permutation, prio_perm)
  `RKS_ASSERT_INV(a_occupancy_pool, occ_sum <= OccSumW'(POOL_INT))
  `RKS_ASSERT_INV(
      a_window_range,
      (cfg_i.window >= WINDOW_W'(WINDOW_MIN)) && (cfg_i.window <= WINDOW_W'(WINDOW_MAX)))
  `RKS_ASSERT_INV(a_window_cycle, cycle_q < win_q)
  `RKS_ASSERT_INV(a_total_sum, total_q <= ACC_W'(POOL_INT) * ACC_W'(win_q))
  // Bound each suspension by the window in which it was decided
  logic [NUM_THREADS-1:0][WINDOW_W:0] susp_run_q;
  logic [   WINDOW_W-1:0]             susp_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      susp_run_q <= '0;
      susp_len_q <= '0;
    end else begin
      if (cycle_q == WINDOW_W'(DecideCycle)) begin
        susp_len_q <= win_q;
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        susp_run_q[t] <= susp_o[t] ? susp_run_q[t] + 1'b1 : '0;
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_susp_length
    `RKS_ASSERT_INV(a_susp_length, !susp_o[t] || (susp_run_q[t] < (WINDOW_W + 1)'(susp_len_q)))
  end

`ifndef RKS_SBY
  // Count starved threads put last for a branch that mispredicts. The order of
  // the resolution cycle is formed in the cycle before it, and the resolution
  // is registered in the cycle after it.
  tmask_t      starved_branch_q;
  tmask_t      starved_branch_r_q;
  logic        starved_mispredict;
  int unsigned starved_mispredicts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starved_branch_q      <= '0;
      starved_branch_r_q    <= '0;
      starved_mispredicts_q <= 0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        starved_branch_q[t] <= branch_rr[t] && starve_next[t] &&
                               !(pick_i.valid && (pick_i.tid == tid_t'(t)));
      end
      starved_branch_r_q <= starved_branch_q;
      if (starved_mispredict) begin
        starved_mispredicts_q <= starved_mispredicts_q + 1;
      end
    end
  end

  assign starved_mispredict = br_res_i.valid && br_res_i.mispredict &&
                              starved_branch_r_q[br_res_i.tid];

  `RKS_COVER(c_starved_mispredict, starved_mispredict)
`endif

  `RKS_ASSERT_INV(a_candidate_one_hot, (candidate & (candidate - 1'b1)) == '0)
  `RKS_ASSERT_INV(a_susp_active,
                  !((cycle_q == WINDOW_W'(DecideCycle)) && decide) || active_i[cand_tid])
  `RKS_ASSERT(
      a_susp_one_window,
      (susp_valid_q && (cycle_q == WINDOW_W'(DecideCycle))) |=> !susp_valid_q || (susp_tid_q != $past
      (susp_tid_q)))
`endif

  if (WINDOW_MIN <= DecideCycle + 1) begin : g_window_check
    $error("rks_alloc: the shortest window must outlast the decision");
  end

endmodule
