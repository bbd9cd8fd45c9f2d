// Read-port loan model

package tb_rks_read_arb;
  import rks_pkg::*;

  localparam int NUM_REQ = NUM_PORTS - NUM_ALU;

  // Integer ports lent without a busy ALU reader, in this order
  localparam int FREE_ORDER[NUM_IQ_INT_RD] = '{3, 5, 1, 2, 4, 0};
  localparam int NUM_VICTIM = NUM_ALU - 1;
  localparam int LOAD_REQ = int'(PORT_LOAD) - NUM_ALU;

  // Lend read ports to the load, store and FP ports one cycle ahead, as rks_iq
  // does: decide() at the end of a cycle sets the loans of the next one. Only
  // ALU0 and ALU1 lend busy ports.
  class arb_model;
    int first;
    int victim;
    bit loan_int    [      NUM_REQ] [NUM_IQ_INT_RD];
    bit loan_fp     [      NUM_REQ] [ NUM_IQ_FP_RD];
    int n_busy_lent;
    bit hold        [      NUM_ALU];
    // Integer ports that no ALU uop can request next cycle, set before decide()
    bit idle        [NUM_IQ_INT_RD];
    // The first port of the current loans got none of its integer demand
    bit unserved;
    // A fitting load was refused by fill-pending and no load was selected
    // since, so the load port ranks first while it has a demand
    bit keep;
    // The current loans ranked the load port first for that reason
    bit kept;
    // fill-pending of the last five cycles, most recent first
    bit fill_hist   [            5];

    function new();
      first       = 0;
      victim      = int'(PORT_ALU1);
      n_busy_lent = 0;
      foreach (loan_int[q, j]) loan_int[q][j] = 1'b0;
      foreach (loan_fp[q, j]) loan_fp[q][j] = 1'b0;
      foreach (hold[a]) hold[a] = 1'b0;
      foreach (idle[j]) idle[j] = 1'b0;
      unserved = 1'b0;
      keep     = 1'b0;
      kept     = 1'b0;
      foreach (fill_hist[k]) fill_hist[k] = 1'b0;
    endfunction

    // A store or FP part does not count a cycle with fill-pending high in any
    // of the two to five cycles before it
    function automatic bit fill_recent();
      return fill_hist[1] || fill_hist[2] || fill_hist[3] || fill_hist[4];
    endfunction

    // Order of the borrowing ports for idle ports lent by default: load,
    // store, FP1, FP0
    static function int default_rank(int q);
      if (HAS_FP && q == (int'(PORT_FP1) - NUM_ALU)) return 2;
      if (HAS_FP && q == (int'(PORT_FP0) - NUM_ALU)) return 3;
      return q;
    endfunction

    // Integer port j is lent to a borrowing port in this cycle
    function automatic bit lent(int j);
      for (int q = 0; q < NUM_REQ; q++) if (loan_int[q][j]) return 1'b1;
      return 1'b0;
    endfunction

    function automatic int int_count(int q);
      int n = 0;
      foreach (loan_int[q][j]) n += int'(loan_int[q][j]);
      return n;
    endfunction

    function automatic int fp_count(int q);
      int n = 0;
      foreach (loan_fp[q][j]) n += int'(loan_fp[q][j]);
      return n;
    endfunction

    // A part of borrowing port q fits this cycle's loan
    function automatic bit fits(int q, int need_int, int need_fp);
      return need_int <= int_count(q) && need_fp <= fp_count(q);
    endfunction

    // The k-th lowest integer or FP port lent to q
    function automatic int int_port(int q, int k);
      int n = 0;
      for (int j = 0; j < NUM_IQ_INT_RD; j++) begin
        if (loan_int[q][j]) begin
          if (n == k) return j;
          n++;
        end
      end
      return -1;
    endfunction

    function automatic int fp_port(int q, int k);
      int n = 0;
      for (int j = 0; j < NUM_IQ_FP_RD; j++) begin
        if (loan_fp[q][j]) begin
          if (n == k) return j;
          n++;
        end
      end
      return -1;
    endfunction

    // Hold an ALU port for the decision after a cycle in which one of its
    // requesting uops needed a lent port
    function automatic void update_hold(bit wait_alu[NUM_ALU]);
      foreach (hold[a]) hold[a] = wait_alu[a];
    endfunction

    // Loans of the next cycle from this cycle's demand, busy and held ALU
    // ports. Each port gets its slice of the free ports behind the demand
    // ranked ahead of it, whole or not at all. ALU2 counts as held while a
    // single-cycle uop of it waits.
    function automatic void decide(int dem_int[NUM_REQ], int dem_fp[NUM_REQ],
                                   bit busy[NUM_IQ_INT_RD], bit alu2_hold = 1'b0);
      int f;
      int f_int;
      int rank      [      NUM_REQ];
      int int_rank  [      NUM_REQ];
      int free_rank [NUM_IQ_INT_RD];
      bit free      [NUM_IQ_INT_RD];
      int n_free;
      int v;
      int fp_total;
      int fp_granted[      NUM_REQ];
      bit f_served;
      foreach (loan_int[q, j]) loan_int[q][j] = 1'b0;
      foreach (loan_fp[q, j]) loan_fp[q][j] = 1'b0;

      f = -1;
      for (int k = 0; k < NUM_REQ; k++) begin
        int q = (first + k) % NUM_REQ;
        if ((f < 0) && ((dem_int[q] > 0) || (dem_fp[q] > 0))) f = q;
      end
      // A kept load port moves to the front of the integer order only; the
      // FP order and the other ports follow the pointer
      kept = keep && ((dem_int[LOAD_REQ] > 0) || (dem_fp[LOAD_REQ] > 0));
      foreach (rank[q]) rank[q] = (q + NUM_REQ - ((f < 0) ? first : f)) % NUM_REQ;
      foreach (int_rank[q]) begin
        int_rank[q] = rank[q];
        if (kept) int_rank[q] = (q == LOAD_REQ) ? -1 : rank[q];
      end
      f_int  = kept ? LOAD_REQ : f;

      // Free ports are numbered idle ones first, each group in the free order
      n_free = 0;
      foreach (FREE_ORDER[k]) begin
        int j = FREE_ORDER[k];
        free[j] = !busy[j] && !hold[j/2] && !(j / 2 == int'(PORT_ALU2) && alu2_hold);
        if (free[j] && idle[j]) free_rank[j] = n_free++;
      end
      foreach (FREE_ORDER[k]) begin
        int j = FREE_ORDER[k];
        if (free[j] && !idle[j]) free_rank[j] = n_free++;
      end
      v = -1;
      for (int k = 0; k < NUM_VICTIM; k++) begin
        int a = (victim + k) % NUM_VICTIM;
        if (v < 0 && !hold[a]) v = a;
      end

      unserved = f_int >= 0 && dem_int[f_int] > n_free && v < 0;
      fp_total = 0;
      f_served = !kept || f == LOAD_REQ || (f >= 0 && dem_int[f] == 0);
      foreach (fp_granted[q]) fp_granted[q] = 0;
      for (int q = 0; q < NUM_REQ; q++) begin
        int int_before = 0;
        int fp_before = 0;
        for (int r = 0; r < NUM_REQ; r++) begin
          if (int_rank[r] < int_rank[q]) int_before += dem_int[r];
          if (rank[r] < rank[q]) fp_before += dem_fp[r];
        end
        if (f_int >= 0 && q == f_int && dem_int[q] > n_free) begin
          if (v >= 0) begin
            int short_by = dem_int[q] - n_free;
            foreach (free[j]) if (free[j]) loan_int[q][j] = 1'b1;
            if (busy[2*v]) loan_int[q][2*v] = 1'b1;
            if (busy[2*v+1] && (short_by > 1 || !busy[2*v])) loan_int[q][2*v+1] = 1'b1;
            victim = (v + 1) % NUM_VICTIM;
            n_busy_lent++;
          end
        end else if (int_before + dem_int[q] <= n_free) begin
          if (kept && q == f) f_served = 1'b1;
          foreach (free[j])
          if (free[j] && free_rank[j] >= int_before && free_rank[j] < int_before + dem_int[q])
            loan_int[q][j] = 1'b1;
        end
        if (HAS_FP && fp_before + dem_fp[q] <= NUM_IQ_FP_RD) begin
          for (int j = fp_before; j < fp_before + dem_fp[q]; j++) loan_fp[q][j] = 1'b1;
          fp_granted[q] = dem_fp[q];
          fp_total += dem_fp[q];
        end
      end

      // Idle ports left over after every demand, one to each borrowing port
      begin
        int dem_total = 0;
        foreach (dem_int[q]) dem_total += dem_int[q];
        for (int q = 0; q < NUM_REQ; q++) begin
          foreach (free[j]) begin
            if (free[j] && idle[j] && free_rank[j] == dem_total + default_rank(q)) begin
              loan_int[q][j] = 1'b1;
            end
          end
        end
      end

      // FP ports left over go to FP0 and FP1 in turn, all to FP1 when FP0
      // already holds three
      if (HAS_FP && NUM_REQ > 2) begin
        int q0 = (int'(PORT_FP0) - NUM_ALU) % NUM_REQ;
        int q1 = (int'(PORT_FP1) - NUM_ALU) % NUM_REQ;
        for (int j = fp_total; j < NUM_IQ_FP_RD; j++) begin
          if ((j - fp_total) % 2 == 1 || fp_granted[q0] == 3) loan_fp[q1][j] = 1'b1;
          else loan_fp[q0][j] = 1'b1;
        end
      end
      // A first port left short because ALU0 and ALU1 are held keeps its
      // rank. Behind a kept load port, the first port of the pointer's order
      // keeps its rank unless it got its whole integer demand.
      if (f >= 0 && !unserved && f_served) first = (f + 1) % NUM_REQ;
    endfunction

    // After decide(): a load that fit its loan in this cycle, selected or
    // refused by fill-pending, sets the keep flag to the refusal. A served
    // kept loan that finds no load ends it. kept_now and unserved_now
    // describe the loans of this cycle, before decide().
    function automatic void update_keep(bit load_found, bit fill_pending, bit kept_now,
                                        bit unserved_now);
      keep = load_found ? fill_pending : (kept && !(kept_now && !unserved_now));
      for (int k = 4; k > 0; k--) fill_hist[k] = fill_hist[k-1];
      fill_hist[0] = fill_pending;
    endfunction
  endclass

endpackage
