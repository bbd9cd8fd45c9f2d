// Read ports lent one cycle ahead

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_iq_read
  import rks_pkg::*;
(
    input logic clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Demand of the borrowing ports and integer ports the ALU ports will read
    input logic [NUM_PORTS-NUM_ALU-1:0][1:0] dem_int_i,
    input logic [NUM_PORTS-NUM_ALU-1:0][1:0] dem_fp_i,
    input logic [    NUM_IQ_INT_RD-1:0]      busy_i,
    // Integer ports that no ALU uop can request in the next cycle
    input logic [    NUM_IQ_INT_RD-1:0]      idle_i,

    // ALU ports whose requesting uop needs a port lent away
    input logic [NUM_ALU-1:0] alu_wait_i,

    // A single-cycle ALU2 uop waits, so ALU2 lends no port
    input logic alu2_hold_i,

    // The load port's select found a load that fits its loan, and the LSU
    // holds a fill in this cycle
    input logic load_found_i,
    input logic fill_pending_i,

    // Loans of this cycle, from flops
    output logic [          NUM_ALU-1:0][1:0] alu_lent_o,
    output logic [NUM_PORTS-NUM_ALU-1:0][1:0] loan_int_o,
    output logic [NUM_PORTS-NUM_ALU-1:0][1:0] loan_fp_o,
    // The first borrowing port got none of its integer demand, because ALU0
    // and ALU1 were held (read by assertions)
    output logic                              unserved_o,
    // The load port was kept first for a load that fill-pending refused
    // (read by assertions)
    output logic                              kept_o,

    // Selects of this cycle, and the sources that need a register-file port
    input logic   [NUM_PORTS-1:0]      sel_valid_i,
    input issue_t [NUM_PORTS-1:0]      sel_uop_i,
    input logic   [NUM_PORTS-1:0][2:0] sel_need_i,

    output rd_port_t [NUM_PORTS-1:0][2:0] rd_o
);

  localparam int unsigned NumSrc = 3;
  localparam int unsigned NumReq = NUM_PORTS - NUM_ALU;
  localparam int unsigned ReqW = (NumReq > 1) ? $clog2(NumReq) : 1;
  localparam int unsigned CntW = 2;
  localparam int unsigned SumW = 4;
  localparam int unsigned FpFull = 3;
  localparam int unsigned ReqFp0 = (int'(PORT_FP0) - NUM_ALU) % NumReq;
  localparam int unsigned ReqFp1 = (int'(PORT_FP1) - NUM_ALU) % NumReq;
  localparam int unsigned ReqLoad = int'(PORT_LOAD) - NUM_ALU;
  localparam int unsigned NumVictim = NUM_ALU - 1;

  // Ports not read by an ALU uop go first, second sources before first ones
  localparam int unsigned FreeOrder[NUM_IQ_INT_RD] = '{3, 5, 1, 2, 4, 0};

  typedef logic [CntW-1:0] cnt_t;
  typedef logic [SumW-1:0] sum_t;

  logic [       NumReq-1:0][NUM_IQ_INT_RD-1:0] loan_int_q;
  logic [       NumReq-1:0][NUM_IQ_INT_RD-1:0] loan_int_d;
  logic [       NumReq-1:0][ NUM_IQ_FP_RD-1:0] loan_fp_q;
  logic [       NumReq-1:0][ NUM_IQ_FP_RD-1:0] loan_fp_d;
  cnt_t [       NumReq-1:0]                    int_cnt_q;
  cnt_t [       NumReq-1:0]                    int_cnt_d;
  cnt_t [       NumReq-1:0]                    fp_cnt_q;
  cnt_t [       NumReq-1:0]                    fp_cnt_d;
  logic [NUM_IQ_INT_RD-1:0]                    lent_q;
  logic [NUM_IQ_INT_RD-1:0]                    lent_d;
  logic [      NUM_ALU-1:0]                    hold_q;
  logic [      NUM_ALU-1:0]                    hold_d;
  logic [         ReqW-1:0]                    first_q;
  logic [         ReqW-1:0]                    first_d;
  logic [              1:0]                    victim_q;
  logic [              1:0]                    victim_d;
  logic                                        busy_lent;
  logic                                        loan_short_q;
  logic                                        loan_kept_q;
  logic                                        keep_q;
  logic                                        keep_d;
  logic                                        keep_load;
  logic                                        unserved;
  logic [      NUM_ALU-1:0]                    held;

  // ---------------------------------------------------------------------------
  // Loans of the next cycle
  // ---------------------------------------------------------------------------
  logic [       NumReq-1:0]                    hungry;
  logic                                        found;
  logic [         ReqW-1:0]                    first;
  logic [         ReqW-1:0]                    first_int;
  logic                                        first_served;
  sum_t [       NumReq-1:0][       NumReq-1:0] int_ahead;
  sum_t [       NumReq-1:0][       NumReq-1:0] fp_ahead;
  sum_t [       NumReq-1:0][       NumReq-1:0] kept_ahead;
  sum_t [       NumReq-1:0]                    int_before;
  sum_t [       NumReq-1:0]                    fp_before;
  logic [NUM_IQ_INT_RD-1:0]                    int_free;
  logic [NUM_IQ_INT_RD-1:0]                    idle_free;
  sum_t                                        dem_total;
  logic [       NumReq-1:0]                    int_default;
  sum_t [NUM_IQ_INT_RD-1:0]                    free_rank;
  sum_t                                        free_count;
  logic [              1:0]                    victim;
  logic                                        victim_ok;
  logic                                        first_short;
  logic [NUM_IQ_INT_RD-1:0]                    victim_loan;
  cnt_t                                        victim_cnt;
  logic [       NumReq-1:0]                    int_fits;
  logic [       NumReq-1:0]                    fp_fits;
  sum_t                                        fp_total;
  logic                                        fp0_full;

  // Find the first port with a demand from the round-robin pointer. A load
  // port kept for a refused load ranks first for the integer ports only,
  // because a load reads no FP port.
  always_comb begin
    logic [ReqW:0] idx;
    found = 1'b0;
    first = first_q;
    idx   = '0;
    for (int q = 0; q < NumReq; q++) begin
      hungry[q] = (dem_int_i[q] != '0) || (dem_fp_i[q] != '0);
    end
    keep_load = keep_q && hungry[ReqLoad];
    for (int k = 0; k < NumReq; k++) begin
      idx = {1'b0, first_q} + (ReqW + 1)'(k);
      if (idx >= (ReqW + 1)'(NumReq)) begin
        idx = idx - (ReqW + 1)'(NumReq);
      end
      if (!found && hungry[idx[ReqW-1:0]]) begin
        found = 1'b1;
        first = idx[ReqW-1:0];
      end
    end
    found     = found || keep_load;
    first_int = keep_load ? ReqW'(ReqLoad) : first;
  end

  // Sum the demand ranked ahead of each port for every port that may rank
  // first, then pick the sums of the actual first port. This keeps the
  // priority search off the adders. A kept load port moves to the front of
  // the integer order, so the ports it passes add its demand.
  always_comb begin
    for (int f = 0; f < NumReq; f++) begin
      sum_t int_run;
      sum_t fp_run;
      logic past_load;
      int_run   = '0;
      fp_run    = '0;
      past_load = 1'b0;
      for (int k = 0; k < NumReq; k++) begin
        int_ahead[f][(f+k)%NumReq] = int_run;
        fp_ahead[f][(f+k)%NumReq] = fp_run;
        kept_ahead[f][(f+k)%NumReq] = ((f + k) % NumReq == ReqLoad) ? '0 :
            past_load ? int_run : (int_run + sum_t'(dem_int_i[ReqLoad]));
        past_load = past_load || ((f + k) % NumReq == ReqLoad);
        int_run = int_run + sum_t'(dem_int_i[(f+k)%NumReq]);
        fp_run = fp_run + sum_t'(dem_fp_i[(f+k)%NumReq]);
      end
    end
    for (int q = 0; q < NumReq; q++) begin
      int_before[q] = keep_load ? kept_ahead[first][q] : int_ahead[first][q];
      fp_before[q]  = fp_ahead[first][q];
    end
  end

  // Number the ports that are neither busy nor held, idle ones first, each
  // group in the free order
  always_comb begin
    sum_t seen;
    seen = '0;
    for (int a = 0; a < NUM_ALU; a++) begin
      held[a] = hold_q[a] || ((a == int'(PORT_ALU2)) && alu2_hold_i);
    end
    for (int j = 0; j < NUM_IQ_INT_RD; j++) begin
      int_free[j]  = !busy_i[j] && !held[j/2];
      idle_free[j] = int_free[j] && idle_i[j];
    end
    free_rank = '0;
    for (int k = 0; k < NUM_IQ_INT_RD; k++) begin
      if (idle_free[FreeOrder[k]]) begin
        free_rank[FreeOrder[k]] = seen;
      end
      seen = seen + sum_t'(idle_free[FreeOrder[k]]);
    end
    for (int k = 0; k < NUM_IQ_INT_RD; k++) begin
      if (!idle_free[FreeOrder[k]]) begin
        free_rank[FreeOrder[k]] = seen;
      end
      seen = seen + sum_t'(int_free[FreeOrder[k]] && !idle_free[FreeOrder[k]]);
    end
    free_count = seen;
  end

  // Pick ALU0 or ALU1 from the victim pointer, whichever is not held. ALU2
  // never lends a busy port, so its uops lose a port only in their first
  // ready cycle, which its write-slot rule relies on.
  always_comb begin
    logic [2:0] alu;
    victim    = victim_q;
    victim_ok = 1'b0;
    alu       = '0;
    for (int k = NumVictim - 1; k >= 0; k--) begin
      alu = {1'b0, victim_q} + 3'(k);
      if (alu >= 3'(NumVictim)) begin
        alu = alu - 3'(NumVictim);
      end
      if (!hold_q[alu[1:0]]) begin
        victim    = alu[1:0];
        victim_ok = 1'b1;
      end
    end
  end

  // Lend busy ports of the victim to the first port when too few are free,
  // port 2k before 2k + 1
  always_comb begin
    logic [1:0] pair_busy;
    sum_t       missing;
    logic       lent_low;
    logic       lent_high;
    first_short = found && (sum_t'(dem_int_i[first_int]) > free_count);
    missing     = sum_t'(dem_int_i[first_int]) - free_count;
    pair_busy   = '0;
    for (int a = 0; a < NUM_ALU; a++) begin
      if (victim == 2'(a)) begin
        pair_busy = busy_i[2*a+:2];
      end
    end
    victim_loan = '0;
    for (int a = 0; a < NUM_ALU; a++) begin
      if (victim == 2'(a)) begin
        victim_loan[2*a]   = pair_busy[0];
        victim_loan[2*a+1] = pair_busy[1] && ((missing > sum_t'(1)) || !pair_busy[0]);
      end
    end
    lent_low   = victim_loan[0] | victim_loan[2] | victim_loan[4];
    lent_high  = victim_loan[1] | victim_loan[3] | victim_loan[5];
    victim_cnt = cnt_t'(free_count) + {1'b0, lent_low} + {1'b0, lent_high};
    busy_lent  = first_short && victim_ok;
  end

  // Rank of each borrowing port for the idle ports lent by default
  function automatic int unsigned default_rank(int unsigned q);
    if (HAS_FP && (q == ReqFp1)) begin
      return 2;
    end else if (HAS_FP && (q == ReqFp0)) begin
      return 3;
    end
    return q;
  endfunction

  // Sum every demand; idle ports ranked past it are left over
  always_comb begin
    dem_total = '0;
    for (int q = 0; q < NumReq; q++) begin
      dem_total = dem_total + sum_t'(dem_int_i[q]);
    end
  end

  // Give each port its whole demand from its slice of the free ports, or
  // nothing, and its whole FP demand from its slice of the FP ports
  always_comb begin
    loan_int_d = '0;
    loan_fp_d  = '0;
    int_cnt_d  = '0;
    fp_total   = '0;
    for (int q = 0; q < NumReq; q++) begin
      int_fits[q] = (int_before[q] + sum_t'(dem_int_i[q])) <= free_count;
      fp_fits[q]  = HAS_FP && ((fp_before[q] + sum_t'(dem_fp_i[q])) <= sum_t'(NUM_IQ_FP_RD));
      if (first_short && (first_int == ReqW'(q))) begin
        if (victim_ok) begin
          loan_int_d[q] = int_free | victim_loan;
          int_cnt_d[q]  = victim_cnt;
        end
      end else if (int_fits[q]) begin
        for (int j = 0; j < NUM_IQ_INT_RD; j++) begin
          loan_int_d[q][j] = int_free[j] && (free_rank[j] >= int_before[q]) &&
                             (free_rank[j] < (int_before[q] + sum_t'(dem_int_i[q])));
        end
        int_cnt_d[q] = dem_int_i[q];
      end

      // Lend an idle port left over after the whole demand by default, one
      // to each borrowing port in the order load, store, FP1, FP0. An idle
      // port cannot refuse an ALU uop, and a part that becomes ready in the
      // next cycle, which no demand counts yet, can use it.
      int_default[q] = 1'b0;
      for (int j = 0; j < NUM_IQ_INT_RD; j++) begin
        if (idle_free[j] && (free_rank[j] == (dem_total + sum_t'(default_rank(q))))) begin
          loan_int_d[q][j] = 1'b1;
          int_default[q]   = 1'b1;
        end
      end
      int_cnt_d[q] = int_cnt_d[q] + cnt_t'(int_default[q]);
      if (fp_fits[q]) begin
        for (int j = 0; j < NUM_IQ_FP_RD; j++) begin
          loan_fp_d[q][j] = (sum_t'(j) >= fp_before[q]) &&
                            (sum_t'(j) < (fp_before[q] + sum_t'(dem_fp_i[q])));
        end
        fp_total = fp_total + sum_t'(dem_fp_i[q]);
      end
    end

    // Lend the FP ports left over to FP0 and FP1 in turn, all to FP1 when FP0
    // got three for its own demand
    fp0_full = fp_fits[ReqFp0] && (dem_fp_i[ReqFp0] == 2'(FpFull));
    if (HAS_FP && (NumReq > 2)) begin
      for (int j = 0; j < NUM_IQ_FP_RD; j++) begin
        if (sum_t'(j) >= fp_total) begin
          if ((1'(j % 2) != fp_total[0]) || fp0_full) begin
            loan_fp_d[ReqFp1][j] = 1'b1;
          end else begin
            loan_fp_d[ReqFp0][j] = 1'b1;
          end
        end
      end
    end

    for (int q = 0; q < NumReq; q++) begin
      fp_cnt_d[q] = '0;
      for (int j = 0; j < NUM_IQ_FP_RD; j++) begin
        fp_cnt_d[q] = fp_cnt_d[q] + cnt_t'(loan_fp_d[q][j]);
      end
    end
  end

  // Move the pointers past the port served first and the ALU port lent. A
  // first port left short because ALU0 and ALU1 are held keeps its rank, and
  // both holds end within two decisions. Behind a kept load port the first
  // port of the normal order keeps its rank unless it got its whole integer
  // demand. Hold an ALU port for the decision after a cycle in which one of
  // its requesting uops needed a lent port.
  always_comb begin
    lent_d = '0;
    for (int q = 0; q < NumReq; q++) begin
      lent_d = lent_d | loan_int_d[q];
    end
    unserved = first_short && !victim_ok;
    first_served = !keep_load || (first == ReqW'(ReqLoad)) || (dem_int_i[first] == '0) ||
                   int_fits[first];
    first_d = first_q;
    if (found && !unserved && first_served) begin
      first_d = (first == ReqW'(NumReq - 1)) ? '0 : first + 1'b1;
    end
    victim_d = victim_q;
    if (busy_lent) begin
      victim_d = (victim == 2'(NumVictim - 1)) ? '0 : victim + 1'b1;
    end
    hold_d = alu_wait_i;
  end

  // Keep the load port first after a fitting load was refused by fill-pending,
  // until a load is selected, the port has no demand or a kept loan that was
  // served finds no load. The late input meets only this mux in front of the
  // flop.
  assign keep_d = load_found_i ? fill_pending_i : (keep_load && !(loan_kept_q && !loan_short_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loan_int_q   <= '0;
      loan_fp_q    <= '0;
      int_cnt_q    <= '0;
      fp_cnt_q     <= '0;
      lent_q       <= '0;
      hold_q       <= '0;
      first_q      <= '0;
      victim_q     <= 2'(PORT_ALU1);
      loan_short_q <= 1'b0;
      loan_kept_q  <= 1'b0;
      keep_q       <= 1'b0;
    end else begin
      loan_int_q   <= loan_int_d;
      loan_fp_q    <= loan_fp_d;
      int_cnt_q    <= int_cnt_d;
      fp_cnt_q     <= fp_cnt_d;
      lent_q       <= lent_d;
      hold_q       <= hold_d;
      first_q      <= first_d;
      victim_q     <= victim_d;
      loan_short_q <= unserved;
      loan_kept_q  <= keep_load;
      keep_q       <= keep_d;
    end
  end

  always_comb begin
    for (int a = 0; a < NUM_ALU; a++) begin
      alu_lent_o[a] = lent_q[2*a+:2];
    end
  end

  assign loan_int_o = int_cnt_q;
  assign loan_fp_o  = fp_cnt_q;
  assign unserved_o = loan_short_q;
  assign kept_o     = loan_kept_q;

  // ---------------------------------------------------------------------------
  // Read ports of every source
  // ---------------------------------------------------------------------------
  // The k-th source of a class reads the k-th lowest port of its loan
  logic [NumReq-1:0][(1<<CntW)-1:0][2:0] int_port;
  logic [NumReq-1:0][(1<<CntW)-1:0][2:0] fp_port;

  always_comb begin
    for (int q = 0; q < NumReq; q++) begin
      cnt_t int_rank;
      cnt_t fp_rank;
      int_port[q] = '0;
      fp_port[q]  = '0;
      int_rank    = '0;
      fp_rank     = '0;
      for (int j = 0; j < NUM_IQ_INT_RD; j++) begin
        if (loan_int_q[q][j]) begin
          int_port[q][int_rank] = 3'(j);
          int_rank = int_rank + 1'b1;
        end
      end
      for (int j = 0; j < NUM_IQ_FP_RD; j++) begin
        if (loan_fp_q[q][j]) begin
          fp_port[q][fp_rank] = 3'(j);
          fp_rank = fp_rank + 1'b1;
        end
      end
    end
  end

  logic [NUM_PORTS-1:0][NumSrc-1:0] need_int;
  logic [NUM_PORTS-1:0][NumSrc-1:0] need_fp;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      pr_t  [NumSrc-1:0] srcs;
      cnt_t              int_rank;
      cnt_t              fp_rank;
      srcs     = {sel_uop_i[p].psrc3, sel_uop_i[p].psrc2, sel_uop_i[p].psrc1};
      int_rank = '0;
      fp_rank  = '0;
      for (int s = 0; s < NumSrc; s++) begin
        need_int[p][s]   = sel_need_i[p][s] && (srcs[s].rclass == RC_INT);
        need_fp[p][s]    = sel_need_i[p][s] && (srcs[s].rclass == RC_FP);
        rd_o[p][s]       = '0;
        rd_o[p][s].valid = sel_valid_i[p] && sel_need_i[p][s];
        if (p < NUM_ALU) begin
          rd_o[p][s].idx = 3'(2 * p + s);
        end else if (need_int[p][s]) begin
          rd_o[p][s].idx = int_port[(p-NUM_ALU)%NumReq][int_rank];
          int_rank       = int_rank + 1'b1;
        end else if (need_fp[p][s]) begin
          rd_o[p][s].idx = fp_port[(p-NUM_ALU)%NumReq][fp_rank];
          fp_rank        = fp_rank + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_IQ_INT_RD-1:0][3:0] int_readers;
  logic [ NUM_IQ_FP_RD-1:0][3:0] fp_readers;
  logic [NUM_IQ_INT_RD-1:0][3:0] int_lenders;
  logic [ NUM_IQ_FP_RD-1:0][3:0] fp_lenders;
  logic [       NumReq-1:0]      loan_fits;
  logic [      NUM_ALU-1:0]      alu_off_lent;

  always_comb begin
    int_readers = '0;
    fp_readers  = '0;
    int_lenders = '0;
    fp_lenders  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NumSrc; s++) begin
        if (rd_o[p][s].valid && need_int[p][s]) begin
          int_readers[int'(rd_o[p][s].idx)%NUM_IQ_INT_RD] =
              int_readers[int'(rd_o[p][s].idx)%NUM_IQ_INT_RD] + 1'b1;
        end
        if (rd_o[p][s].valid && need_fp[p][s]) begin
          fp_readers[int'(rd_o[p][s].idx)%NUM_IQ_FP_RD] =
              fp_readers[int'(rd_o[p][s].idx)%NUM_IQ_FP_RD] + 1'b1;
        end
      end
    end
    for (int q = 0; q < NumReq; q++) begin
      int n_int;
      int n_fp;
      n_int = 0;
      n_fp  = 0;
      for (int j = 0; j < NUM_IQ_INT_RD; j++) begin
        int_lenders[j] = int_lenders[j] + 4'(loan_int_q[q][j]);
        n_int += int'(loan_int_q[q][j]);
      end
      for (int j = 0; j < NUM_IQ_FP_RD; j++) begin
        fp_lenders[j] = fp_lenders[j] + 4'(loan_fp_q[q][j]);
        n_fp += int'(loan_fp_q[q][j]);
      end
      loan_fits[q] = (n_int == int'(int_cnt_q[q])) && (n_fp == int'(fp_cnt_q[q])) &&
          (!sel_valid_i[NUM_ALU+q] ||
           (($countones(need_int[NUM_ALU+q]) <= n_int) && ($countones(need_fp[NUM_ALU+q]) <= n_fp)))
          ;
    end
    for (int a = 0; a < NUM_ALU; a++) begin
      alu_off_lent[a] = !sel_valid_i[a] || ((sel_need_i[a][1:0] & lent_q[2*a+:2]) == '0);
    end
  end

  for (genvar j = 0; j < NUM_IQ_INT_RD; j++) begin : g_int_port_chk
    `RKS_ASSERT_INV(a_int_port_one_reader, int_readers[j] <= 4'd1)
    `RKS_ASSERT_INV(a_int_port_one_loan, int_lenders[j] <= 4'd1)
    `RKS_ASSERT_INV(a_lent_exact, lent_q[j] == (int_lenders[j] != '0))
  end
  for (genvar j = 0; j < NUM_IQ_FP_RD; j++) begin : g_fp_port_chk
    `RKS_ASSERT_INV(a_fp_port_one_reader, fp_readers[j] <= 4'd1)
    `RKS_ASSERT_INV(a_fp_port_one_loan, fp_lenders[j] <= 4'd1)
  end
  `RKS_ASSERT_INV(a_loan_fits, &loan_fits)
  `RKS_ASSERT_INV(a_alu_off_lent, &alu_off_lent)

  // Record fill-pending over the last four cycles. A refusal sets keep_q, the
  // next decision ranks the load port first, and a kept loan that is served
  // ends it unless the input refuses a load again. Two kept decisions left
  // short by held ALU ports add two cycles.
  logic [3:0] fill_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_hist_q <= '0;
    end else begin
      fill_hist_q <= {fill_hist_q[2:0], fill_pending_i};
    end
  end

  `RKS_ASSERT_INV(a_keep_follows_fill, !keep_q || (fill_hist_q != '0))
  `RKS_ASSERT_INV(a_keep_ends_on_low, !(loan_kept_q && !loan_short_q && !fill_pending_i) || !keep_d)
`endif

  `RKS_COVER(c_busy_port_lent, busy_lent)
  `RKS_COVER(c_all_ports_lent, lent_q == '1)
  `RKS_COVER(c_load_kept, loan_kept_q)

endmodule
