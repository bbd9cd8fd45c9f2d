// Issue-queue counts, reserves and rooms

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_disp_queue
  import rks_pkg::*;
  import rks_disp_pkg::*;
(
    input  logic                                                    clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the queue caps of the configuration are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                                    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tmask_t                                                  active_i,
    input  logic                                                    drain_i,
    input  tmask_t                                                  susp_i,
    input  tmask_t                                                  walk_busy_i,
    input  tmask_t                                                  ser_block_i,
    input  tmask_t                                                  squash_thread_i,
    input  logic   [     NUM_IQ-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_release_i,
    input  logic                                                    rn1_return_i,
    input  tid_t                                                    rn1_tid_i,
    input  count_t [     NUM_IQ-1:0]                                rn1_iq_i,
    input  tmask_t                                                  pick_hot_i,
    input  count_t [     NUM_IQ-1:0]                                pick_iq_i,
    input  count_t [NUM_THREADS-1:0][     NUM_IQ-1:0]               grp_iq_i,
    input  logic   [NUM_THREADS-1:0][     NUM_IQ-1:0]               short_i,
    input  logic   [NUM_THREADS-1:0][NUM_THREADS-1:0]               ahead_i,
    output room_t  [NUM_THREADS-1:0][     NUM_IQ-1:0]               iq_room_o,
    output room_t  [NUM_THREADS-1:0][     NUM_IQ-1:0]               iq_room_unpicked_o,
    output logic   [     NUM_IQ-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_thread_o,
    output logic   [     NUM_IQ-1:0][   IQ_CNT_W-1:0]               iq_total_next_o
);

  localparam int unsigned HoldW = $clog2(SHORT_HOLD + 1);

  // Sum the counts of one queue over the threads as a balanced tree
  function automatic logic [IQ_CNT_W-1:0] thread_sum(logic [NUM_THREADS-1:0][IQ_CNT_W-1:0] count);
    logic [NUM_THREADS-1:0][IQ_CNT_W-1:0] level;
    level = count;
    for (int step = 1; step < NUM_THREADS; step = step * 2) begin
      for (int i = 0; i + step < NUM_THREADS; i = i + 2 * step) begin
        level[i] = level[i] + level[i+step];
      end
    end
    return level[0];
  endfunction

  logic  [     NUM_IQ-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_thread_q;
  logic  [     NUM_IQ-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_thread_d;
  logic  [     NUM_IQ-1:0][   IQ_CNT_W-1:0]               iq_total_q;
  logic  [     NUM_IQ-1:0][   IQ_CNT_W-1:0]               iq_total_d;
  room_t [NUM_THREADS-1:0][     NUM_IQ-1:0]               iq_room_q;
  room_t [NUM_THREADS-1:0][     NUM_IQ-1:0]               iq_room_d;
  room_t [NUM_THREADS-1:0][     NUM_IQ-1:0]               iq_room_unpicked_q;
  room_t [NUM_THREADS-1:0][     NUM_IQ-1:0]               iq_room_unpicked_d;
  logic  [NUM_THREADS-1:0][     NUM_IQ-1:0][   HoldW-1:0] short_q;
  logic  [NUM_THREADS-1:0][     NUM_IQ-1:0][   HoldW-1:0] short_d;
  logic                                                   capped;

  // Counts after the cycle's releases and the return of a squashed RN1
  // group, before this cycle's pick. Both counts are formed from flops and the
  // squash only selects one, because it arrives late from rks_rob.
  logic  [     NUM_IQ-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_base;
  logic  [     NUM_IQ-1:0][   IQ_CNT_W-1:0]               total_base;

  always_comb begin
    for (int q = 0; q < NUM_IQ; q++) begin
      logic [IQ_CNT_W-1:0] total_kept;
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic [IQ_CNT_W-1:0] kept;
        kept = iq_thread_q[q][t] - iq_release_i[q][t];
        iq_base[q][t] = kept;
        if (rn1_return_i && (rn1_tid_i == tid_t'(t))) begin
          iq_base[q][t] = kept - IQ_CNT_W'(rn1_iq_i[q]);
        end
        iq_thread_d[q][t] = iq_base[q][t] + (pick_hot_i[t] ? IQ_CNT_W'(grp_iq_i[t][q]) : '0);
      end
      total_kept    = iq_total_q[q] - thread_sum(iq_release_i[q]);
      total_base[q] = rn1_return_i ? total_kept - IQ_CNT_W'(rn1_iq_i[q]) : total_kept;
      iq_total_d[q] = total_base[q] + IQ_CNT_W'(pick_iq_i[q]);
    end
    capped = thread_count(active_i) >= TCNT_W'(2);
  end

  // Issue queues: the per-thread cap, and the entry reserve of the other
  // active threads. A group of thread t may take k entries of queue q only if
  // free - k >= sum over other active threads u of max(0, reserve[u] -
  // held[u]). With deficit[u] = max(0, reserve[u] - held[u]) and
  // spare = free - sum of every deficit, the room of t is spare + deficit[t].
  // A pick of p taking a entries lowers the room of p by a and that of every
  // other thread by max(0, a - deficit[p]).
  localparam int unsigned RaiseMax = QUEUE_RESERVE_SHORT - QUEUE_RESERVE;
  localparam int unsigned RaiseW = $clog2(RaiseMax + 2);

  typedef logic [$clog2(QUEUE_RESERVE_SHORT + 1)-1:0] deficit_t;
  typedef logic [RaiseW-1:0] raise_t;

  raise_t   [NUM_THREADS-1:0][NUM_IQ-1:0] raise_q;
  raise_t   [NUM_THREADS-1:0][NUM_IQ-1:0] raise_d;
  tmask_t                                 raise_keep;
  tmask_t                                 raise_renew;
  deficit_t [NUM_THREADS-1:0][NUM_IQ-1:0] reserve;
  deficit_t [NUM_THREADS-1:0][NUM_IQ-1:0] deficit;
  count_t   [NUM_THREADS-1:0][NUM_IQ-1:0] beyond;
  count_t   [     NUM_IQ-1:0]             pick_beyond;
  left_t    [     NUM_IQ-1:0]             spare;
  tmask_t   [     NUM_IQ-1:0]             raise_ask;
  raise_t   [NUM_THREADS-1:0][NUM_IQ-1:0] raise_need;
  tmask_t   [     NUM_IQ-1:0]             raise_cand;
  left_t    [     NUM_IQ-1:0]             raise_cost;

  // A thread whose head group was cut by its room in a queue asks for a
  // larger reserve of that queue for the next SHORT_HOLD cycles. While the
  // thread cannot rename (squash cycle, walk or serializing uop) a cut does
  // not renew the request and nothing is granted, so a raise runs out within
  // SHORT_HOLD cycles. It is kept that long, because a thread behind a short
  // block needs its entries when it resumes. Suspension and a drain end it.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      raise_keep[t]  = active_i[t] && !drain_i && !susp_i[t];
      raise_renew[t] = raise_keep[t] && !walk_busy_i[t] && !ser_block_i[t] && !squash_thread_i[t];
      for (int q = 0; q < NUM_IQ; q++) begin
        short_d[t][q] = '0;
        if (raise_renew[t] && short_i[t][q]) begin
          short_d[t][q] = HoldW'(SHORT_HOLD);
        end else if (raise_keep[t] && (short_q[t][q] != '0)) begin
          short_d[t][q] = short_q[t][q] - 1'b1;
        end
        reserve[t][q] = deficit_t'(QUEUE_RESERVE);
        if (!susp_i[t]) begin
          reserve[t][q] = deficit_t'(QUEUE_RESERVE) + deficit_t'(raise_q[t][q]);
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int q = 0; q < NUM_IQ; q++) begin
        deficit[t][q] = '0;
        if (active_i[t] && (iq_base[q][t] < IQ_CNT_W'(reserve[t][q]))) begin
          deficit[t][q] = deficit_t'(IQ_CNT_W'(reserve[t][q]) - iq_base[q][t]);
        end
        beyond[t][q] = '0;
        if (grp_iq_i[t][q] > count_t'(deficit[t][q])) begin
          beyond[t][q] = grp_iq_i[t][q] - count_t'(deficit[t][q]);
        end
      end
    end
    pick_beyond = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (pick_hot_i[t]) begin
        pick_beyond = pick_beyond | beyond[t];
      end
    end
  end

  // Grant raises like admissions. The steps of a raise that the thread's own
  // entries already cover cost nothing and are granted to every asking
  // thread. The other steps go to one asking thread per queue, the first in
  // pick order, as far as the free entries left after this cycle's pick
  // cover them beyond every deficit. Their cost is taken from the count
  // before the pick, which can only overstate it.
  always_comb begin
    for (int q = 0; q < NUM_IQ; q++) begin
      logic  [NUM_THREADS-1:0][IQ_CNT_W-1:0] owed;
      left_t                                 cand_need;
      for (int t = 0; t < NUM_THREADS; t++) begin
        owed[t] = IQ_CNT_W'(deficit[t][q]);
        raise_ask[q][t] = raise_renew[t] && (short_q[t][q] != '0) &&
                          (raise_q[t][q] != raise_t'(RaiseMax));
        raise_need[t][q] = '0;
        if (iq_base[q][t] < IQ_CNT_W'(reserve[t][q])) begin
          raise_need[t][q] = raise_t'(RaiseMax) - raise_q[t][q];
        end else if (iq_base[q][t] < IQ_CNT_W'(QUEUE_RESERVE_SHORT)) begin
          raise_need[t][q] = raise_t'(IQ_CNT_W'(QUEUE_RESERVE_SHORT) - iq_base[q][t]);
        end
      end
      spare[q]  = left_t'(IQ_SIZE) - left_t'(total_base[q]) - left_t'(thread_sum(owed));
      cand_need = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic beaten;
        beaten = 1'b0;
        for (int u = 0; u < NUM_THREADS; u++) begin
          beaten = beaten || ((u != t) && raise_ask[q][u] && (raise_need[u][q] != '0) &&
                              ahead_i[u][t]);
        end
        raise_cand[q][t] = raise_ask[q][t] && (raise_need[t][q] != '0) && !beaten;
        if (raise_cand[q][t]) begin
          cand_need = left_t'(raise_need[t][q]);
        end
      end

      // Form the cost for every count the pick can take beyond its deficit,
      // so that the late pick only selects one
      raise_cost[q] = '0;
      for (int b = 0; b <= RENAME_WIDTH; b++) begin
        left_t after;
        after = spare[q] - left_t'(b);
        if ((int'(pick_beyond[q]) == b) && (after > 0)) begin
          raise_cost[q] = (after < cand_need) ? after : cand_need;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int q = 0; q < NUM_IQ; q++) begin
        raise_d[t][q] = raise_q[t][q];
        if (short_d[t][q] == '0) begin
          raise_d[t][q] = '0;
        end else if (raise_ask[q][t]) begin
          raise_d[t][q] = raise_t'(RaiseMax) - raise_need[t][q];
          if (raise_cand[q][t]) begin
            raise_d[t][q] = raise_d[t][q] + raise_t'(raise_cost[q]);
          end
        end
      end
    end
  end

  // Form the rooms twice, with and without this cycle's pick. The second set
  // is used in the next cycle if the pick is discarded at RN1, because the
  // squashed group's entries return only at the end of that cycle.
  always_comb begin
    for (int q = 0; q < NUM_IQ; q++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        count_t sub;
        left_t  avail;
        room_t  shared_room;
        room_t  shared_unpicked;
        room_t  cap_room;
        avail_t cap_avail;
        sub = pick_hot_i[t] ? grp_iq_i[t][q] : pick_beyond[q];
        avail = spare[q] + left_t'(deficit[t][q]);

        // Take the cost of another thread's raise from this room, formed for
        // every cost and selected last
        shared_room = room_after(avail_of(avail), sub);
        shared_unpicked = room_after(avail_of(avail), '0);
        for (int c = 1; c <= RaiseMax; c++) begin
          if (!raise_cand[q][t] && (raise_cost[q] == left_t'(c))) begin
            shared_room = room_after(avail_of(avail - left_t'(c)), sub);
            shared_unpicked = room_after(avail_of(avail - left_t'(c)), '0);
          end
        end
        cap_avail = capped ? avail_of(left_t'(cfg_i.queue_cap[q]) - left_t'(iq_base[q][t])) :
            avail_t'(AVAIL_MAX);
        cap_room = room_after(cap_avail, pick_hot_i[t] ? grp_iq_i[t][q] : '0);
        iq_room_d[t][q] = shared_room & cap_room;
        iq_room_unpicked_d[t][q] = shared_unpicked & room_after(cap_avail, '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_thread_q        <= '0;
      iq_total_q         <= '0;
      iq_room_q          <= '0;
      iq_room_unpicked_q <= '0;
      short_q            <= '0;
      raise_q            <= '0;
    end else begin
      iq_thread_q        <= iq_thread_d;
      iq_total_q         <= iq_total_d;
      iq_room_q          <= iq_room_d;
      iq_room_unpicked_q <= iq_room_unpicked_d;
      short_q            <= short_d;
      raise_q            <= raise_d;
    end
  end

  assign iq_room_o          = iq_room_q;
  assign iq_room_unpicked_o = iq_room_unpicked_q;
  assign iq_thread_o        = iq_thread_q;
  assign iq_total_next_o    = iq_total_d;

`ifndef SYNTHESIS
  logic count_wrap;
  logic raise_ok;
  logic reserve_kept;

  // Flag counts that would wrap
  always_comb begin
    count_wrap = 1'b0;
    for (int q = 0; q < NUM_IQ; q++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        int signed thread_next;
        thread_next = int'(iq_thread_q[q][t]) - int'(iq_release_i[q][t]);
        if (rn1_return_i && (rn1_tid_i == tid_t'(t))) begin
          thread_next = thread_next - int'(rn1_iq_i[q]);
        end
        count_wrap = count_wrap || (thread_next < 0);
      end
      count_wrap = count_wrap || (iq_total_q[q] > IQ_CNT_W'(IQ_SIZE));
    end
  end

  // Keep a raise within the larger reserve and only while it is asked for
  always_comb begin
    raise_ok = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int q = 0; q < NUM_IQ; q++) begin
        raise_ok = raise_ok && (raise_q[t][q] <= raise_t'(RaiseMax)) &&
                   ((raise_q[t][q] == '0) || (short_q[t][q] != '0));
      end
    end
  end

  // Free entries cover the reserve deficits of every active thread, raised
  // reserves included
  always_comb begin
    reserve_kept = 1'b1;
    for (int q = 0; q < NUM_IQ; q++) begin
      int signed owed;
      owed = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        int signed kept;
        kept = QUEUE_RESERVE + (susp_i[t] ? 0 : int'(raise_q[t][q]));
        if (active_i[t] && (int'(iq_thread_q[q][t]) < kept)) begin
          owed = owed + kept - int'(iq_thread_q[q][t]);
        end
      end
      reserve_kept = reserve_kept && (owed <= int'(IQ_SIZE) - int'(iq_total_q[q]));
    end
  end

  `RKS_ASSERT_INV(a_counter_range, !count_wrap)
  `RKS_ASSERT_INV(a_raise_held, raise_ok)
  `RKS_ASSERT_INV(a_unpicked_room, (iq_room_unpicked_q & iq_room_q) == iq_room_q)
  `RKS_ASSERT(a_queue_reserve, ($stable(active_i) && $past($stable(active_i)) && $past
                               (reserve_kept)) |-> reserve_kept)

`ifndef RKS_SBY
  // Count cycles in which a raised queue reserve meets a full queue
  logic        reserve_full;
  int unsigned reserve_full_cycles_q;

  always_comb begin
    reserve_full = 1'b0;
    for (int q = 0; q < NUM_IQ; q++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        reserve_full = reserve_full || (active_i[t] && !susp_i[t] && (raise_q[t][q] != '0) &&
                                        (iq_total_q[q] == IQ_CNT_W'(IQ_SIZE)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_full_cycles_q <= 0;
    end else if (reserve_full) begin
      reserve_full_cycles_q <= reserve_full_cycles_q + 1;
    end
  end

  `RKS_COVER(c_queue_reserve_full, reserve_full)
`endif
`endif

endmodule
