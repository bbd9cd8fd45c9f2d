// Read-port arbitration model

package tb_rks_read_arb;
  import rks_pkg::*;

  localparam int NUM_REQ = NUM_PORTS - NUM_ALU;

  // Arbitrate among the load, store and FP ports, as rks_iq does at select
  class arb_model;
    longint since[NUM_REQ];

    function new();
      foreach (since[q]) since[q] = 0;
    endfunction

    // True when port a goes before port b in this cycle's order: refused
    // parts first, by their first refusal, then port order
    function automatic bit ahead(int a, int b, bit retry[NUM_REQ]);
      if (retry[a] != retry[b]) return retry[a];
      if (retry[a] && (since[a] != since[b])) return since[a] < since[b];
      return a < b;
    endfunction

    // Grants and the first read port of each class of every port
    function automatic void decide(bit present[NUM_REQ], bit retry[NUM_REQ], int need_int[NUM_REQ],
                                   int need_fp[NUM_REQ], int idle_int, int idle_fp,
                                   output bit grant[NUM_REQ], output int int_base[NUM_REQ],
                                   output int fp_base[NUM_REQ]);
      int order[$];
      int used_int;
      int used_fp;
      bit block_int;
      bit block_fp;
      for (int q = 0; q < NUM_REQ; q++) begin
        int pos;
        pos = 0;
        while ((pos < order.size()) && ahead(order[pos], q, retry)) pos++;
        order.insert(pos, q);
      end
      used_int  = 0;
      used_fp   = 0;
      block_int = 1'b0;
      block_fp  = 1'b0;
      foreach (grant[q]) begin
        grant[q]    = 1'b0;
        int_base[q] = 0;
        fp_base[q]  = 0;
      end
      foreach (order[i]) begin
        int q;
        bit fit_int;
        bit fit_fp;
        q = order[i];
        if (!present[q]) continue;
        fit_int = (need_int[q] == 0) || (!block_int && (used_int + need_int[q] <= idle_int));
        fit_fp  = (need_fp[q] == 0) || (!block_fp && (used_fp + need_fp[q] <= idle_fp));
        if (fit_int && fit_fp) begin
          grant[q]    = 1'b1;
          int_base[q] = used_int;
          fp_base[q]  = used_fp;
          used_int += need_int[q];
          used_fp += need_fp[q];
        end else if (retry[q]) begin
          block_int |= !fit_int;
          block_fp |= !fit_fp;
        end
      end
    endfunction

    // A first refusal makes the port the last of the refused ones
    function automatic void update(bit refused[NUM_REQ], bit retry[NUM_REQ], longint cycle);
      for (int q = 0; q < NUM_REQ; q++) begin
        if (refused[q] && !retry[q]) since[q] = cycle;
      end
    endfunction
  endclass

endpackage
