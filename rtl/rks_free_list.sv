// Free list of one register class

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_free_list
  import rks_pkg::*;
#(
    parameter int unsigned NUM_REGS  = NUM_PREG_INT,
    parameter int unsigned NUM_FIXED = NUM_THREADS * NUM_AREG_INT,
    parameter int unsigned NUM_PUSH  = COMMIT_WIDTH + WALK_WIDTH
) (
    input  logic                                      clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  tmask_t                                    active_i,
    input  logic   [   GRP_CNT_W-1:0]                 promise_i,
    input  logic   [   GRP_CNT_W-1:0]                 pop_i,
    input  tid_t                                      pop_tid_i,
    input  logic   [RENAME_WIDTH-1:0]                 alloc_valid_i,
    input  tid_t   [RENAME_WIDTH-1:0]                 alloc_tid_i,
    input  preg_t  [RENAME_WIDTH-1:0]                 alloc_preg_i,
    input  logic   [    NUM_PUSH-1:0]                 push_valid_i,
    input  tid_t   [    NUM_PUSH-1:0]                 push_tid_i,
    input  preg_t  [    NUM_PUSH-1:0]                 push_preg_i,
    input  logic                                      restore_valid_i,
    input  tid_t                                      restore_tid_i,
    input  logic   [    NUM_REGS-1:0]                 restore_vec_i,
    input  logic   [  PREG_CNT_W-1:0]                 restore_count_i,
    output preg_t  [RENAME_WIDTH-1:0]                 head_o,
    output logic   [ NUM_THREADS-1:0][ GRP_CNT_W-1:0] limit_o,
    output logic   [ NUM_THREADS-1:0][ GRP_CNT_W-1:0] limit_unpromised_o,
    output logic   [  PREG_CNT_W-1:0]                 free_o,
    output logic   [ NUM_THREADS-1:0][PREG_CNT_W-1:0] occ_o
);

  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned BANK_SIZE = NUM_REGS / NUM_BANKS;
  localparam int unsigned BANK_W = $clog2(BANK_SIZE);
  localparam int unsigned QUEUE_CNT_W = $clog2(PREPICK_DEPTH + 1);
  localparam int unsigned PUSH_CNT_W = $clog2(NUM_PUSH + 1);
  localparam int unsigned POOL = NUM_REGS - NUM_FIXED;
  localparam int unsigned SPARE_W = PREG_CNT_W + 2;
  localparam int unsigned QUEUE_RESET = (POOL < PREPICK_DEPTH) ? POOL : PREPICK_DEPTH;
  localparam int unsigned BITMAP_FIRST = NUM_FIXED + QUEUE_RESET;
  localparam int unsigned LOW_W = 4;
  localparam int unsigned HIGH_W = PREG_W - LOW_W;

  typedef logic [QUEUE_CNT_W-1:0] queue_cnt_t;
  typedef logic [GRP_CNT_W-1:0] grp_cnt_t;
  typedef logic [PREG_CNT_W-1:0] cnt_t;
  typedef logic signed [SPARE_W-1:0] spare_t;

  // Decode a register number through two predecoded halves, so that every
  // decoder shares its first level instead of comparing the full number per bit
  function automatic logic [NUM_REGS-1:0] decode(preg_t preg);
    logic [(1<<LOW_W)-1:0]  low;
    logic [(1<<HIGH_W)-1:0] high;
    logic [NUM_REGS-1:0]    onehot;
    low = '0;
    high = '0;
    low[preg[LOW_W-1:0]] = 1'b1;
    high[preg[PREG_W-1:LOW_W]] = 1'b1;
    for (int i = 0; i < NUM_REGS; i++) begin
      onehot[i] = high[i>>LOW_W] && low[i%(1<<LOW_W)];
    end
    return onehot;
  endfunction

  // Reset limit with every thread active and the queue filled at reset
  function automatic grp_cnt_t reset_limit();
    int spare;
    spare = int'(POOL) - int'(RESERVE_REGS * (NUM_THREADS - 1));
    if (spare > int'(QUEUE_RESET)) spare = int'(QUEUE_RESET);
    if (spare > int'(RENAME_WIDTH)) spare = int'(RENAME_WIDTH);
    if (spare < 0) spare = 0;
    return grp_cnt_t'(spare);
  endfunction

  logic [NUM_REGS-1:0] bitmap_q, bitmap_d;
  preg_t [PREPICK_DEPTH-1:0] queue_q, queue_d;
  queue_cnt_t count_q, count_d;
  cnt_t free_q, free_d;
  cnt_t [NUM_THREADS-1:0] occ_q, occ_d;
  grp_cnt_t [NUM_THREADS-1:0] limit_q, limit_d;
  // Limits without the promise of the cycle's pick, for a cycle in which that
  // pick is discarded at RN1
  grp_cnt_t   [NUM_THREADS-1:0]                  limit_unpromised_q;
  tmask_t                                        active_q;
  grp_cnt_t                                      promise_q;

  logic       [  NUM_BANKS-1:0]                  pick_valid;
  preg_t      [  NUM_BANKS-1:0]                  pick_preg;
  logic       [  NUM_BANKS-1:0]                  accept;
  logic       [  NUM_BANKS-1:0][QUEUE_CNT_W-1:0] accept_slot;
  queue_cnt_t                                    accept_count;
  queue_cnt_t                                    base;
  queue_cnt_t                                    room;
  logic       [ PUSH_CNT_W-1:0]                  push_count;

  // Pick the lowest free register of each bank
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      pick_valid[b] = 1'b0;
      pick_preg[b]  = '0;
      for (int j = BANK_SIZE - 1; j >= 0; j--) begin
        if (bitmap_q[j*NUM_BANKS+b]) begin
          pick_valid[b] = 1'b1;
          pick_preg[b]  = preg_t'({BANK_W'(j), 2'(b)});
        end
      end
    end
  end

  // Accept picks in bank order while the queue has room after this cycle's pops
  assign base = count_q - queue_cnt_t'(pop_i);
  assign room = queue_cnt_t'(PREPICK_DEPTH) - base;

  always_comb begin
    accept_count = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      accept_slot[b] = accept_count;
      accept[b] = pick_valid[b] && (accept_count < room);
      accept_count = accept_count + queue_cnt_t'(accept[b]);
    end
  end

  // Shift out the popped entries and append the accepted picks
  always_comb begin
    for (int i = 0; i < PREPICK_DEPTH; i++) begin
      queue_d[i] = queue_q[i];
      for (int p = 0; p <= RENAME_WIDTH; p++) begin
        if ((int'(pop_i) == p) && (i + p < PREPICK_DEPTH)) begin
          queue_d[i] = queue_q[i+p];
        end
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (accept[b]) begin
        queue_d[base+accept_slot[b]] = pick_preg[b];
      end
    end
  end

  // Count the queue as min(depth, count - pops + picks), which equals base plus
  // the accepted picks but keeps the bank chain off the limit path
  localparam int unsigned FILL_W = QUEUE_CNT_W + 1;

  logic [FILL_W-1:0] pick_count;
  logic [FILL_W-1:0] fill;

  always_comb begin
    pick_count = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      pick_count = pick_count + FILL_W'(pick_valid[b]);
    end
  end

  assign fill = FILL_W'(count_q) + pick_count - FILL_W'(pop_i);
  assign count_d = (fill > FILL_W'(PREPICK_DEPTH)) ? queue_cnt_t'(PREPICK_DEPTH) : queue_cnt_t'(fill);

  // Update the bitmap
  always_comb begin
    bitmap_d = bitmap_q;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (accept[b]) begin
        bitmap_d = bitmap_d & ~decode(pick_preg[b]);
      end
    end
    for (int p = 0; p < NUM_PUSH; p++) begin
      if (push_valid_i[p]) begin
        bitmap_d = bitmap_d | decode(push_preg_i[p]);
      end
    end
    if (restore_valid_i) begin
      bitmap_d = bitmap_d | restore_vec_i;
    end
  end

  // Count free registers and occupancy
  always_comb begin
    push_count = '0;
    for (int p = 0; p < NUM_PUSH; p++) begin
      push_count = push_count + PUSH_CNT_W'(push_valid_i[p]);
    end
  end

  always_comb begin
    free_d = free_q - cnt_t'(pop_i) + cnt_t'(push_count);
    if (restore_valid_i) begin
      free_d = free_d + restore_count_i;
    end
  end

  // Count per thread first, so that each occupancy takes one adder and two
  // subtractors rather than a chain of increments
  logic [NUM_THREADS-1:0][ GRP_CNT_W-1:0] alloc_by_thread;
  logic [NUM_THREADS-1:0][PUSH_CNT_W-1:0] push_by_thread;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      alloc_by_thread[t] = '0;
      push_by_thread[t]  = '0;
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        alloc_by_thread[t] = alloc_by_thread[t] +
            GRP_CNT_W'(alloc_valid_i[k] && (alloc_tid_i[k] == tid_t'(t)));
      end
      for (int p = 0; p < NUM_PUSH; p++) begin
        push_by_thread[t] = push_by_thread[t] +
            PUSH_CNT_W'(push_valid_i[p] && (push_tid_i[p] == tid_t'(t)));
      end
      occ_d[t] = occ_q[t] + cnt_t'(alloc_by_thread[t]) - cnt_t'(push_by_thread[t]);
      if (restore_valid_i && (restore_tid_i == tid_t'(t))) begin
        occ_d[t] = occ_d[t] - restore_count_i;
      end
    end
  end

  // Compute next cycle's limits for every possible promise, then select by
  // the pick. The pick arrives late, so it only drives the last mux level.
  // Registers freed in this cycle are counted from the next cycle on, which
  // only lowers a limit, so that commit, walk and restore stay off this path.
  // The reserve still owed by each thread is taken from the flops, and the
  // pops of this cycle are applied to it afterwards: they lower the spare
  // count of their own thread in full, and of every other thread only by the
  // pops beyond the reserve their thread still needed.
  localparam int unsigned NEED_SUM_W = GRP_CNT_W + $clog2(NUM_THREADS);

  spare_t   [NUM_THREADS-1:0]                  spare_base;
  spare_t   [NUM_THREADS-1:0]                  spare;
  grp_cnt_t [NUM_THREADS-1:0]                  need;
  logic     [ NEED_SUM_W-1:0]                  need_sum;
  grp_cnt_t                                    excess;
  grp_cnt_t [ RENAME_WIDTH:0][NUM_THREADS-1:0] limit_by_promise;

  always_comb begin
    need_sum = '0;
    for (int u = 0; u < NUM_THREADS; u++) begin
      need[u] = '0;
      if (active_i[u] && (occ_q[u] < cnt_t'(RESERVE_REGS))) begin
        need[u] = grp_cnt_t'(cnt_t'(RESERVE_REGS) - occ_q[u]);
      end
      need_sum = need_sum + NEED_SUM_W'(need[u]);
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      spare_base[t] = spare_t'({2'b00, free_q}) - spare_t'(need_sum) + spare_t'(need[t]);
    end
  end

  assign excess = (pop_i > need[pop_tid_i]) ? (pop_i - need[pop_tid_i]) : '0;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (pop_tid_i == tid_t'(t)) begin
        spare[t] = spare_base[t] - spare_t'(pop_i);
      end else begin
        spare[t] = spare_base[t] - spare_t'(excess);
      end
      if (spare[t] > spare_t'({1'b0, count_d})) begin
        spare[t] = spare_t'({1'b0, count_d});
      end
      for (int p = 0; p <= RENAME_WIDTH; p++) begin
        if (spare[t] - spare_t'(p) >= spare_t'(RENAME_WIDTH)) begin
          limit_by_promise[p][t] = grp_cnt_t'(RENAME_WIDTH);
        end else if (spare[t] - spare_t'(p) <= spare_t'(0)) begin
          limit_by_promise[p][t] = '0;
        end else begin
          limit_by_promise[p][t] = grp_cnt_t'(spare[t] - spare_t'(p));
        end
      end
    end
  end

  always_comb begin
    limit_d = limit_by_promise[RENAME_WIDTH];
    for (int p = 0; p < RENAME_WIDTH; p++) begin
      if (int'(promise_i) == p) begin
        limit_d = limit_by_promise[p];
      end
    end
  end

  // Zero the limits for a cycle when the active set changes, because they
  // were computed with the old set
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      limit_o[t]            = (active_i == active_q) ? limit_q[t] : '0;
      limit_unpromised_o[t] = (active_i == active_q) ? limit_unpromised_q[t] : '0;
    end
  end

  // State
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NUM_REGS; i++) begin
        bitmap_q[i] <= (i >= int'(BITMAP_FIRST));
      end
      for (int i = 0; i < PREPICK_DEPTH; i++) begin
        queue_q[i] <= preg_t'(NUM_FIXED + i);
      end
      count_q            <= queue_cnt_t'(QUEUE_RESET);
      free_q             <= cnt_t'(POOL);
      occ_q              <= '0;
      limit_q            <= {NUM_THREADS{reset_limit()}};
      limit_unpromised_q <= {NUM_THREADS{reset_limit()}};
      active_q           <= '1;
      promise_q          <= '0;
    end else begin
      bitmap_q           <= bitmap_d;
      queue_q            <= queue_d;
      count_q            <= count_d;
      free_q             <= free_d;
      occ_q              <= occ_d;
      limit_q            <= limit_d;
      limit_unpromised_q <= limit_by_promise[0];
      active_q           <= active_i;
      promise_q          <= promise_i;
    end
  end

  assign head_o = queue_q[RENAME_WIDTH-1:0];
  assign free_o = free_q;
  assign occ_o  = occ_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (NUM_REGS % NUM_BANKS != 0) begin : g_bank_check
    $error("rks_free_list: register count must be a multiple of the bank count");
  end
  if (POOL < PREPICK_DEPTH) begin : g_pool_check
    $error("rks_free_list: shared pool smaller than the pre-pick queue");
  end

`ifndef SYNTHESIS
  logic        [NUM_REGS-1:0] free_vec;
  logic                       double_free;
  logic                       alloc_order_ok;
  int unsigned                alloc_count;
  int unsigned                occ_sum;
  logic                       occ_underflow;

  // Collect every free register and look for a push of one of them
  always_comb begin
    logic [NUM_REGS-1:0] pushed;
    free_vec = bitmap_q;
    for (int i = 0; i < PREPICK_DEPTH; i++) begin
      if (i < int'(count_q)) begin
        free_vec[queue_q[i]] = 1'b1;
      end
    end
    double_free = 1'b0;
    pushed = '0;
    for (int p = 0; p < NUM_PUSH; p++) begin
      if (push_valid_i[p]) begin
        if (int'(push_preg_i[p]) >= int'(NUM_REGS)) begin
          double_free = 1'b1;
        end else if (free_vec[push_preg_i[p]] || pushed[push_preg_i[p]]) begin
          double_free = 1'b1;
        end
        pushed[push_preg_i[p]] = 1'b1;
      end
    end
    if (restore_valid_i && (((free_vec | pushed) & restore_vec_i) != '0)) begin
      double_free = 1'b1;
    end
  end

  // Allocations take the queue heads in order
  always_comb begin
    alloc_count    = 0;
    alloc_order_ok = 1'b1;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (alloc_valid_i[k]) begin
        if (alloc_preg_i[k] != queue_q[alloc_count]) begin
          alloc_order_ok = 1'b0;
        end
        alloc_count++;
      end
    end
  end

  always_comb begin
    occ_sum = 0;
    occ_underflow = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int drop;
      occ_sum += int'(occ_q[t]);
      drop = 0;
      for (int p = 0; p < NUM_PUSH; p++) begin
        drop += int'(push_valid_i[p] && (push_tid_i[p] == tid_t'(t)));
      end
      if (restore_valid_i && (restore_tid_i == tid_t'(t))) begin
        drop += int'(restore_count_i);
      end
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        drop -= int'(alloc_valid_i[k] && (alloc_tid_i[k] == tid_t'(t)));
      end
      if (int'(drop) > int'(occ_q[t])) begin
        occ_underflow = 1'b1;
      end
    end
  end

  // Look for a pre-picked register that is also in the bitmap or twice in the queue
  logic queue_exclusive;

  always_comb begin
    queue_exclusive = 1'b1;
    for (int i = 0; i < PREPICK_DEPTH; i++) begin
      if (i < int'(count_q)) begin
        if ((int'(queue_q[i]) >= int'(NUM_REGS)) || bitmap_q[queue_q[i]]) begin
          queue_exclusive = 1'b0;
        end
        for (int j = 0; j < i; j++) begin
          if (queue_q[j] == queue_q[i]) begin
            queue_exclusive = 1'b0;
          end
        end
      end
    end
  end

  `RKS_ASSERT_INV(a_queue_exclusive, queue_exclusive)
  `RKS_ASSERT_INV(a_pop_present, int'(pop_i) <= int'(count_q))
  `RKS_ASSERT_INV(a_pop_promised, pop_i <= promise_q)
  `RKS_ASSERT_INV(a_promise_range, promise_i <= grp_cnt_t'(RENAME_WIDTH))
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_unpromised_chk
    `RKS_ASSERT_INV(a_unpromised_limit, limit_unpromised_q[t] >= limit_q[t])
    `RKS_ASSERT_INV(a_unpromised_room, int'(limit_unpromised_q[t]) <= int'(count_q))
  end
  `RKS_ASSERT_INV(a_alloc_count, alloc_count == int'(pop_i))
  `RKS_ASSERT_INV(a_alloc_order, alloc_order_ok)
  `RKS_ASSERT_INV(a_no_double_free, !double_free)
  `RKS_ASSERT_INV(a_restore_count, !restore_valid_i || ($countones(restore_vec_i)
                  == int'(restore_count_i)))
  `RKS_ASSERT_INV(a_conservation, int'(free_q) + occ_sum == int'(POOL))
  `RKS_ASSERT_INV(a_free_count, int'(free_q) == $countones(bitmap_q) + int'(count_q))
  `RKS_ASSERT_INV(a_occ_underflow, !occ_underflow)
  `RKS_ASSERT_INV(a_queue_bound, count_q <= queue_cnt_t'(PREPICK_DEPTH))
  `RKS_ASSERT_INV(a_queue_count, count_d == base + accept_count)
  `RKS_ASSERT(a_refill,
              (bitmap_q != '0) && (count_q < queue_cnt_t'(PREPICK_DEPTH)) |=> (count_q > $past
              (count_q) - queue_cnt_t'($past(pop_i))))
`endif

endmodule
