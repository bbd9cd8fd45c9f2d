// Read-port loan model

package tb_rks_read_arb;
  import rks_pkg::*;

  localparam int NUM_REQ = NUM_PORTS - NUM_ALU;

  // Integer ports lent without a busy ALU reader, in this order
  localparam int FREE_ORDER[NUM_IQ_INT_RD] = '{3, 5, 1, 2, 4, 0};

  // Lend read ports to the load, store and FP ports one cycle ahead, as rks_iq
  // does: decide() at the end of a cycle sets the loans of the next one
  class arb_model;
    int first;
    int victim;
    bit loan_int   [NUM_REQ][NUM_IQ_INT_RD];
    bit loan_fp    [NUM_REQ][ NUM_IQ_FP_RD];
    int n_busy_lent;

    function new();
      first       = 0;
      victim      = int'(PORT_ALU1);
      n_busy_lent = 0;
      foreach (loan_int[q, j]) loan_int[q][j] = 1'b0;
      foreach (loan_fp[q, j]) loan_fp[q][j] = 1'b0;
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

    // Loans of the next cycle from this cycle's demand and busy ALU ports
    function automatic void decide(int dem_int[NUM_REQ], int dem_fp[NUM_REQ],
                                   bit busy[NUM_IQ_INT_RD]);
      int f;
      bit used_int[NUM_IQ_INT_RD];
      bit used_fp [ NUM_IQ_FP_RD];
      foreach (loan_int[q, j]) loan_int[q][j] = 1'b0;
      foreach (loan_fp[q, j]) loan_fp[q][j] = 1'b0;
      foreach (used_int[j]) used_int[j] = 1'b0;
      foreach (used_fp[j]) used_fp[j] = 1'b0;

      // The first port with a demand from the pointer gets it all
      f = -1;
      for (int k = 0; k < NUM_REQ; k++) begin
        int q = (first + k) % NUM_REQ;
        if ((f < 0) && ((dem_int[q] > 0) || (dem_fp[q] > 0))) f = q;
      end
      if (f >= 0) begin
        int got = 0;
        bit took_busy = 1'b0;
        foreach (FREE_ORDER[k]) begin
          int j = FREE_ORDER[k];
          if (!busy[j] && got < dem_int[f]) begin
            loan_int[f][j] = 1'b1;
            used_int[j] = 1'b1;
            got++;
          end
        end
        for (int k = 0; k < NUM_IQ_INT_RD; k++) begin
          int j = 2 * ((victim + k / 2) % NUM_ALU) + k % 2;
          if (busy[j] && got < dem_int[f]) begin
            loan_int[f][j] = 1'b1;
            used_int[j] = 1'b1;
            got++;
            took_busy = 1'b1;
          end
        end
        for (int j = 0; j < NUM_IQ_FP_RD; j++) begin
          if (j < dem_fp[f]) begin
            loan_fp[f][j] = 1'b1;
            used_fp[j] = 1'b1;
          end
        end
        first = (f + 1) % NUM_REQ;
        if (took_busy) begin
          victim = (victim + 1) % NUM_ALU;
          n_busy_lent++;
        end
      end

      // The others in port order, each class whole or not at all
      for (int q = 0; q < NUM_REQ; q++) begin
        int free_int = 0;
        int free_fp = 0;
        if (q == f) continue;
        foreach (FREE_ORDER[k]) if (!busy[FREE_ORDER[k]] && !used_int[FREE_ORDER[k]]) free_int++;
        foreach (used_fp[j]) if (!used_fp[j]) free_fp++;
        if (free_int >= dem_int[q]) begin
          int got = 0;
          foreach (FREE_ORDER[k]) begin
            int j = FREE_ORDER[k];
            if (!busy[j] && !used_int[j] && got < dem_int[q]) begin
              loan_int[q][j] = 1'b1;
              used_int[j] = 1'b1;
              got++;
            end
          end
        end
        if (HAS_FP && free_fp >= dem_fp[q]) begin
          int got = 0;
          for (int j = 0; j < NUM_IQ_FP_RD; j++) begin
            if (!used_fp[j] && got < dem_fp[q]) begin
              loan_fp[q][j] = 1'b1;
              used_fp[j] = 1'b1;
              got++;
            end
          end
        end
      end
    endfunction
  endclass

endpackage
