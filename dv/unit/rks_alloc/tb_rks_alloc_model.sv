// Suspension and thread-order reference model

package tb_rks_alloc_model;
  import rks_pkg::*;

  // Window cycle, counted from 0, from which a decision is visible
  localparam int unsigned VISIBLE_CYCLE = 5;

  class alloc_model;
    // Current window and the settings it started with
    int unsigned win_len;
    int unsigned th_o;
    int unsigned th_ih;
    int unsigned cycle;
    longint      acc                 [NUM_THREADS];
    longint      total;

    // Window that ended last
    int unsigned last_len;
    int unsigned last_th_o;
    int unsigned last_th_ih;
    longint      last_acc            [NUM_THREADS];
    longint      last_total;

    // Visible suspension and counts
    bit          susp_valid;
    int unsigned susp_tid;
    longint      susp_count          [NUM_THREADS];

    // Thread that the last decision suspended. A clear of SUSP_EN ends the
    // suspension but keeps this record.
    bit          decided_valid;
    int unsigned decided_tid;
    bit          enable_dropped;

    // Facts about the last decision, for directed checks
    bit          last_over_total;
    bit          last_over_single;
    longint      last_lhs_total;
    longint      last_rhs_total;
    longint      last_lhs_single;
    longint      last_rhs_single;
    int unsigned last_candidate;
    int unsigned decisions;
    int unsigned suspensions;

    // Decisions in which each rule changed the outcome
    int unsigned parked_highest;
    int unsigned refused_after_clear;

    // Thread order
    int unsigned starve              [NUM_THREADS];
    int unsigned demote              [NUM_THREADS];
    int unsigned rr;
    int unsigned prio                [NUM_THREADS];
    bit          resolving           [NUM_THREADS];

    function new();
      reset();
    endfunction

    function void reset();
      win_len        = WINDOW_RESET;
      th_o           = TH_O_RESET;
      th_ih          = TH_IH_RESET;
      cycle          = 0;
      total          = 0;
      last_len       = 0;
      last_th_o      = 0;
      last_th_ih     = 0;
      last_total     = 0;
      susp_valid     = 0;
      susp_tid       = 0;
      decided_valid  = 0;
      decided_tid    = 0;
      enable_dropped = 0;
      rr             = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        acc[t]        = 0;
        last_acc[t]   = 0;
        susp_count[t] = 0;
        starve[t]     = 0;
        demote[t]     = 0;
        prio[t]       = t;
        resolving[t]  = 0;
      end
    endfunction

    // Decide from the window that ended, with this cycle's enable and active set
    function void decide(bit susp_en, tmask_t active);
      int     n_active;
      longint max_acc;
      int     cand;
      bit     found;
      bit     parked_above;
      bit     eligible;
      bit     suspend;
      n_active = $countones(active);

      // Choose among the threads active in this cycle, lowest on a tie
      found    = 0;
      max_acc  = 0;
      cand     = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (active[t] && (!found || (last_acc[t] > max_acc))) begin
          found   = 1;
          max_acc = last_acc[t];
          cand    = t;
        end
      end
      parked_above = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!active[t] && (last_acc[t] > max_acc)) begin
          parked_above = 1;
        end
      end

      last_lhs_total   = 256 * last_total;
      last_rhs_total   = longint'(last_th_o) * longint'(last_len) * longint'(POOL_INT);
      last_lhs_single  = 256 * max_acc;
      last_rhs_single  = longint'(last_th_ih) * last_total;
      last_over_total  = last_lhs_total > last_rhs_total;
      last_over_single = last_lhs_single > last_rhs_single;
      last_candidate   = cand;
      decisions++;

      // Refuse the thread that the last decision suspended
      eligible = susp_en && (n_active >= 2) && last_over_total && last_over_single;
      suspend  = eligible && !(decided_valid && (decided_tid == cand));

      // Count the decisions that each rule changed
      if (susp_en && (n_active >= 2) && last_over_total && parked_above) begin
        parked_highest++;
      end
      if (eligible && !suspend && enable_dropped) begin
        refused_after_clear++;
      end

      decided_valid  = suspend;
      decided_tid    = cand;
      enable_dropped = 0;
      if (suspend) begin
        susp_valid = 1;
        susp_tid   = cand;
        susp_count[cand]++;
        suspensions++;
      end else begin
        susp_valid = 0;
      end
    endfunction

    // Advance one clock with the inputs seen in that cycle
    function void step(cfg_t cfg, tmask_t active, int unsigned occ[NUM_THREADS],
                       int unsigned icount[NUM_THREADS], tmask_t elig, bit pick_valid,
                       int unsigned pick_tid, int resolving_tid);
      int unsigned this_cycle;
      this_cycle = cycle;

      // Accumulate occupancy
      for (int t = 0; t < NUM_THREADS; t++) begin
        acc[t] += occ[t];
        total += occ[t];
      end

      // Decision of the previous window becomes visible after this cycle
      if (this_cycle == VISIBLE_CYCLE - 1) begin
        decide(cfg.susp_en, active);
      end
      if (!cfg.susp_en) begin
        susp_valid     = 0;
        enable_dropped = 1;
      end

      // Close the window
      if (this_cycle == win_len - 1) begin
        last_len   = win_len;
        last_th_o  = th_o;
        last_th_ih = th_ih;
        last_total = total;
        for (int t = 0; t < NUM_THREADS; t++) begin
          last_acc[t] = acc[t];
          acc[t]      = 0;
        end
        total   = 0;
        cycle   = 0;
        win_len = cfg.window;
        th_o    = cfg.th_o;
        th_ih   = cfg.th_ih;
      end else begin
        cycle++;
      end

      order(cfg, active, icount, elig, pick_valid, pick_tid, resolving_tid);
    endfunction

    // Priority order for the next cycle
    function void order(cfg_t cfg, tmask_t active, int unsigned icount[NUM_THREADS], tmask_t elig,
                        bit pick_valid, int unsigned pick_tid, int resolving_tid);
      bit starved[NUM_THREADS];
      bit demoted[NUM_THREADS];
      int unsigned key[NUM_THREADS];
      int unsigned list[$];

      // Starvation counts, then the round-robin pointer. A thread with a
      // branch in ALU0's register read goes behind the others. A thread whose
      // count reaches the limit in this cycle does so at most IQ_SIZE times
      // between its picks.
      for (int t = 0; t < NUM_THREADS; t++) begin
        bit picked;
        bit at_limit;
        picked = pick_valid && (pick_tid == t);
        at_limit = (starve[t] == STARVE_LIMIT) || ((starve[t] == STARVE_LIMIT - 1) && elig[t]);
        demoted[t] = (resolving_tid == t) && !(at_limit && !picked && (demote[t] == IQ_SIZE));
        if (!active[t] || picked) begin
          demote[t] = 0;
        end else if ((resolving_tid == t) && at_limit && (demote[t] < IQ_SIZE)) begin
          demote[t]++;
        end
        if (!active[t] || picked) begin
          starve[t] = 0;
        end else if (elig[t] && (starve[t] < STARVE_LIMIT)) begin
          starve[t]++;
        end
        starved[t]   = cfg.icount_en && active[t] && (starve[t] >= STARVE_LIMIT);
        resolving[t] = demoted[t] && active[t];
      end
      if (pick_valid) begin
        rr = (pick_tid + 1) % NUM_THREADS;
      end

      // Sort by active, resolving, starved, ICOUNT, then distance from the pointer
      for (int t = 0; t < NUM_THREADS; t++) begin
        int unsigned distance;
        distance = (t + NUM_THREADS - rr) % NUM_THREADS;
        key[t] = ((active[t] ? 0 : 1) << 24) | ((demoted[t] ? 1 : 0) << 23) |
                 ((starved[t] ? 0 : 1) << 22) |
                 ((cfg.icount_en ? icount[t] : 0) << 8) | distance;
      end
      list.delete();
      for (int t = 0; t < NUM_THREADS; t++) begin
        int pos;
        pos = list.size();
        for (int i = 0; i < list.size(); i++) begin
          if (key[t] < key[list[i]]) begin
            pos = i;
            break;
          end
        end
        list.insert(pos, t);
      end
      for (int i = 0; i < NUM_THREADS; i++) begin
        prio[i] = list[i];
      end
    endfunction
  endclass

endpackage
