// Admission, pick and resource counter reference model

package tb_rks_disp_model;
  import rks_pkg::*;

  localparam int NT = NUM_THREADS;
  localparam int NQ = NUM_IQ;
  localparam int GW = RENAME_WIDTH;
  localparam int LQ_WRAP = 2 * LQ_PER_THREAD;
  localparam int SQ_WRAP = 2 * SQ_PER_THREAD;
  localparam int RAISE_MAX = QUEUE_RESERVE_SHORT - QUEUE_RESERVE;

  // Inputs of one cycle, as the testbench drives them
  typedef struct {
    cfg_t                                cfg;
    tmask_t                              active;
    logic                                drain;
    rb_need_t [NT-1:0][GW-1:0]           need;
    logic [NT-1:0][GRP_CNT_W-1:0]        int_limit;
    logic [NT-1:0][GRP_CNT_W-1:0]        fp_limit;
    logic [NT-1:0][GRP_CNT_W-1:0]        int_limit_unpromised;
    logic [NT-1:0][GRP_CNT_W-1:0]        fp_limit_unpromised;
    tid_t [NT-1:0]                       prio;
    tmask_t                              resolving;
    tmask_t                              susp;
    logic [NQ-1:0][NT-1:0][IQ_CNT_W-1:0] iq_release;
    logic [NT-1:0][ROB_CNT_W-1:0]        rob_release;
    tmask_t                              walk_busy;
    commit_t [COMMIT_WIDTH-1:0]          commit;
    logic [NT-1:0][2:0]                  st_release;
    logic [NT-1:0]                       st_drain;
    squash_t                             squash;
    restore_t                            restore;
    br_res_t                             br_res;
    rn1_sum_t                            rn1_sum;
  } disp_in_t;

  class disp_model;
    // Counters, and LQ and SQ pointers counted modulo twice the queue size
    int rob_used[NT];
    int iq_thread[NQ][NT];
    int lq_head[NT];
    int lq_tail[NT];
    int sq_head[NT];
    int sq_rel[NT];
    int sq_tail[NT];
    bit ser_block[NT];
    bit restore_wait[NT];

    // Group at RN1, and whether this cycle's squash discards it
    bit rn1_discard;
    bit rn1_valid;
    int rn1_tid;
    int rn1_count;
    int rn1_iq[NQ];
    int rn1_loads;
    int rn1_stores;

    // Active set and caps of the previous cycle, which the rooms of this
    // cycle were formed for. Both reset to zero. While the active set differs
    // from this cycle's, no thread is picked and no cut renews a raise
    // request. A cap change holds nothing, so the rooms of the old caps admit
    // for one more cycle.
    tmask_t last_active;
    int prev_cap[NQ];
    bit new_set;

    // Reserves of the previous cycle, which the rooms use
    bit prev_valid;
    int prev_reserve[NT][NQ];

    // Room taken from every thread but one by a raise granted in the
    // previous cycle, per queue
    int raise_lower[NQ];
    int raise_owner[NQ];

    // Cycles left of the request for a larger reserve, and the entries
    // granted above QUEUE_RESERVE, of each thread and queue
    int short_left[NT][NQ];
    int raise[NT][NQ];

    // LSU squash expected in this cycle
    lsu_squash_t lsu_squash;

    // Results of evaluate()
    int    count[NT];
    int    int_regs[NT];
    int    fp_regs[NT];
    int    loads[NT];
    int    stores[NT];
    int    iq_need[NT][NQ];
    bit    serialize[NT];
    bit    cut_short[NT][NQ];
    port_e port[NT][GW];
    bit    elig[NT];
    bit    pick_valid;
    int    pick_tid;
    bit    pick_by_restore;
    bit    admitted;

    // Coverage
    int unsigned restore_overrides;
    int unsigned restore_resolving;
    int unsigned picks;
    int unsigned partial_groups;
    int unsigned squash_returns;
    int unsigned reserve_cuts;
    int unsigned short_cycles;
    int unsigned raise_grants;
    int unsigned raise_waits;
    int unsigned lq_full_cycles;
    int unsigned branch_held;
    int unsigned full_drops;
    int unsigned new_set_holds;

    function new();
      reset();
    endfunction

    function void reset();
      for (int t = 0; t < NT; t++) begin
        rob_used[t]     = 0;
        lq_head[t]      = 0;
        lq_tail[t]      = 0;
        sq_head[t]      = 0;
        sq_rel[t]       = 0;
        sq_tail[t]      = 0;
        ser_block[t]    = 0;
        restore_wait[t] = 0;
        for (int q = 0; q < NQ; q++) begin
          short_left[t][q] = 0;
          raise[t][q]      = 0;
        end
        for (int q = 0; q < NQ; q++) begin
          iq_thread[q][t] = 0;
        end
      end
      for (int q = 0; q < NQ; q++) begin
        raise_lower[q] = 0;
        raise_owner[q] = -1;
        prev_cap[q]    = 0;
      end
      rn1_valid   = 0;
      prev_valid  = 0;
      last_active = '0;
      new_set     = 0;
      lsu_squash  = '0;
    endfunction

    // Entries between head and tail
    function int lq_in_use(int t);
      return (lq_tail[t] - lq_head[t] + LQ_WRAP) % LQ_WRAP;
    endfunction

    function int sq_in_use(int t);
      return (sq_tail[t] - sq_head[t] + SQ_WRAP) % SQ_WRAP;
    endfunction

    // Entries held, including those of the group now at RN1
    function int lq_used(int t);
      int used;
      used = lq_in_use(t);
      if (rn1_valid && (rn1_tid == t)) begin
        used += rn1_loads;
      end
      return used;
    endfunction

    function int sq_used(int t);
      int used;
      used = sq_in_use(t);
      if (rn1_valid && (rn1_tid == t)) begin
        used += rn1_stores;
      end
      return used;
    endfunction

    function int icount(int t);
      int sum;
      sum = 0;
      for (int q = 0; q < NQ; q++) begin
        sum += iq_thread[q][t];
      end
      return sum;
    endfunction

    function int iq_total(int q);
      int sum;
      sum = 0;
      for (int t = 0; t < NT; t++) begin
        sum += iq_thread[q][t];
      end
      return sum;
    endfunction

    // Entries held for admission, without a group that this cycle's squash
    // discards at RN1
    function int iq_held(int q, int t);
      if (rn1_discard && (rn1_tid == t)) begin
        return iq_thread[q][t] - rn1_iq[q];
      end
      return iq_thread[q][t];
    endfunction

    function int iq_held_total(int q);
      int sum;
      sum = 0;
      for (int t = 0; t < NT; t++) begin
        sum += iq_held(q, t);
      end
      return sum;
    endfunction

    static function int min2(int a, int b);
      return (a < b) ? a : b;
    endfunction

    // Partition size: the ROB split by the active count rounded up to a power of two
    static function int partition(tmask_t active);
      int n;
      int p;
      n = $countones(active);
      p = 1;
      while (p < n) begin
        p = p * 2;
      end
      return ROB_SIZE / p;
    endfunction

    // Room of one thread for one queue at the start of this cycle: the free
    // entries less the reserve still owed to the other active threads, and
    // the last cycle's cap while two or more threads were active then
    function int queue_room(int q, int t);
      int room;
      int owed;
      if (!prev_valid) begin
        return 0;
      end
      owed = 0;
      for (int u = 0; u < NT; u++) begin
        if ((u != t) && last_active[u] && (iq_held(q, u) < prev_reserve[u][q])) begin
          owed += prev_reserve[u][q] - iq_held(q, u);
        end
      end
      room = IQ_SIZE - iq_held_total(q) - owed;
      if (raise_owner[q] != t) begin
        room -= raise_lower[q];
      end
      if ((room < min2(GW, IQ_SIZE - iq_held_total(q))) && (room < GW)) begin
        reserve_cuts++;
      end
      if ($countones(last_active) >= 2) begin
        room = min2(room, prev_cap[q] - iq_held(q, t));
      end
      return (room < 0) ? 0 : room;
    endfunction

    function int lq_room(int t);
      return prev_valid ? min2(GW, LQ_PER_THREAD - lq_used(t)) : 0;
    endfunction

    function int sq_room(int t);
      return prev_valid ? min2(GW, SQ_PER_THREAD - sq_used(t)) : 0;
    endfunction

    function int rob_room(int t, int part);
      return prev_valid ? min2(GW, part - 1 - rob_used[t]) : 0;
    endfunction

    // Admission of every thread's head group and the pick
    function void evaluate(disp_in_t in);
      bit int1_first;
      int part;
      int first_order;
      int first_restore;
      new_set     = in.active != last_active;
      part        = partition(last_active);
      rn1_discard = rn1_valid && in.squash.valid && (int'(in.squash.tid) == rn1_tid);
      for (int t = 0; t < NT; t++) begin
        int any_count;
        int int_limit;
        int fp_limit;
        int room0;
        int room1;
        bit ckpt_seen;
        int need_rob;
        int need_int;
        int need_fp;
        int need_ld;
        int need_st;
        int need_q[NQ];
        bit stop;

        // Plain ALU order: by all threads' occupancy while the thread has room
        // for a group in both integer queues, else INT1 first when it has more
        // room there
        room0 = min2(queue_room(IQ_INT0, t), GW);
        room1 = min2(queue_room(IQ_INT1, t), GW);
        if ((room0 == GW) && (room1 == GW)) begin
          int1_first = 2 * iq_total(IQ_INT1) < iq_total(IQ_INT0);
        end else begin
          int1_first = room1 > room0;
        end

        count[t]     = 0;
        int_regs[t]  = 0;
        fp_regs[t]   = 0;
        loads[t]     = 0;
        stores[t]    = 0;
        serialize[t] = 0;
        for (int q = 0; q < NQ; q++) begin
          cut_short[t][q] = 0;
          iq_need[t][q]   = 0;
          need_q[q]       = 0;
        end
        any_count = 0;
        ckpt_seen = 0;
        stop      = 0;
        need_rob  = 0;
        need_int  = 0;
        need_fp   = 0;
        need_ld   = 0;
        need_st   = 0;
        for (int k = 0; k < GW; k++) begin
          rb_need_t n;
          port_e    p;
          int       q;
          bit       fits;
          n = in.need[t][k];

          // Port of the uop
          q = -1;
          unique case (n.steer)
            STEER_ALU0: begin
              p = PORT_ALU0;
              q = IQ_INT0;
            end
            STEER_ALU2: begin
              p = PORT_ALU2;
              q = IQ_INT1;
            end
            STEER_ANY: begin
              int slot;
              slot = any_count % 3;
              // No room in one integer queue sends every plain uop to the other
              if (room0 == 0) begin
                p = PORT_ALU2;
              end else if (room1 == 0) begin
                p = (slot == 1) ? PORT_ALU0 : PORT_ALU1;
              end else if (int1_first) begin
                p = (slot == 0) ? PORT_ALU2 : ((slot == 1) ? PORT_ALU1 : PORT_ALU0);
              end else begin
                p = (slot == 0) ? PORT_ALU1 : ((slot == 1) ? PORT_ALU0 : PORT_ALU2);
              end
              q = (p == PORT_ALU2) ? IQ_INT1 : IQ_INT0;
              any_count++;
            end
            STEER_MEM: begin
              p = (n.store && !n.load) ? PORT_STORE : PORT_LOAD;
              q = IQ_MEM;
            end
            STEER_FP0: begin
              p = PORT_FP0;
              q = HAS_FP ? 3 : -1;
            end
            STEER_FP1: begin
              p = PORT_FP1;
              q = HAS_FP ? 3 : -1;
            end
            default: begin
              p = PORT_ALU0;
            end
          endcase
          port[t][k] = p;

          if (stop) begin
            continue;
          end
          need_rob += 1;
          need_int += n.int_dst;
          need_fp += HAS_FP ? n.fp_dst : 0;
          need_ld += n.load;
          need_st += n.store;
          if (q >= 0) begin
            need_q[q] += 1;
          end
          int_limit = rn1_discard ? in.int_limit_unpromised[t] : in.int_limit[t];
          fp_limit = rn1_discard ? in.fp_limit_unpromised[t] : in.fp_limit[t];
          fits = n.valid && (need_rob <= rob_room(t, part)) && (need_int <= int_limit) &&
              (need_fp <= fp_limit) && (need_ld <= lq_room(t)) && (need_st <= sq_room(t));
          // A branch or jump needs a free LQ and SQ entry behind the older slots
          if (n.steer == STEER_ALU0) begin
            if (n.valid && ((need_ld >= lq_room(t)) || (need_st >= sq_room(t)))) begin
              branch_held++;
            end
            fits = fits && (need_ld < lq_room(t)) && (need_st < sq_room(t));
          end
          for (int qq = 0; qq < NQ; qq++) begin
            fits = fits && (need_q[qq] <= queue_room(qq, t));
          end
          if (k > 0) begin
            fits = fits && !in.need[t][k-1].serialize && !(n.ckpt && ckpt_seen);
          end
          ckpt_seen = ckpt_seen || n.ckpt;
          if (!fits) begin
            // Note a cut by the room of the slot's own queue
            if (n.valid && (q >= 0) && (need_q[q] > queue_room(q, t))) begin
              cut_short[t][q] = 1;
            end
            stop = 1;
            continue;
          end
          count[t]++;
          int_regs[t] += n.int_dst;
          fp_regs[t] += HAS_FP ? n.fp_dst : 0;
          loads[t] += n.load;
          stores[t] += n.store;
          serialize[t] = serialize[t] || n.serialize;
          if (q >= 0) begin
            iq_need[t][q]++;
          end
        end
        elig[t] = in.active[t] && !new_set && !in.drain && !in.walk_busy[t] && !in.susp[t] &&
                  !ser_block[t] && (count[t] > 0) &&
                  !(in.squash.valid && (int'(in.squash.tid) == t));
      end

      // First eligible in priority order, restored threads ahead unless an
      // older branch of theirs resolves in this cycle
      first_order   = -1;
      first_restore = -1;
      for (int i = 0; i < NT; i++) begin
        int t;
        t = in.prio[i];
        if (elig[t] && (first_order < 0)) begin
          first_order = t;
        end
        if (elig[t] && restore_wait[t] && !in.resolving[t] && (first_restore < 0)) begin
          first_restore = t;
        end
      end
      // Count the held cycles that hold back a group
      if (new_set && !in.drain) begin
        for (int t = 0; t < NT; t++) begin
          if (in.active[t] && (count[t] > 0)) begin
            new_set_holds++;
            break;
          end
        end
      end

      pick_valid      = first_order >= 0;
      pick_by_restore = first_restore >= 0;
      pick_tid        = pick_by_restore ? first_restore : first_order;
      admitted        = pick_valid;
    endfunction

    // Apply the cycle's admission, releases and squash
    function void update(disp_in_t in);
      int new_lq_tail[NT];
      int new_sq_tail[NT];
      lsu_squash_t next_squash;
      bit rn1_killed;
      bit ser_block_start[NT];
      bit restore_wait_start[NT];
      int held_base[NQ][NT];

      ser_block_start    = ser_block;
      restore_wait_start = restore_wait;

      if (pick_valid) begin
        picks++;
        if (pick_by_restore && (pick_tid != first_eligible_in_order(in))) begin
          restore_overrides++;
        end
        for (int t = 0; t < NT; t++) begin
          if (elig[t] && restore_wait[t] && in.resolving[t] && (pick_tid != t)) begin
            restore_resolving++;
          end
        end
        if ((count[pick_tid] < GW) && in.need[pick_tid][count[pick_tid]].valid) begin
          partial_groups++;
        end
      end

      // Releases
      for (int t = 0; t < NT; t++) begin
        rob_used[t] -= in.rob_release[t];
        for (int q = 0; q < NQ; q++) begin
          iq_thread[q][t] -= in.iq_release[q][t];
        end
      end

      // Group at RN1 returns its reservations when its thread is squashed
      rn1_killed = rn1_valid && in.squash.valid && (in.squash.tid == tid_t'(rn1_tid));
      if (rn1_killed) begin
        squash_returns++;
        rob_used[rn1_tid] -= rn1_count;
        for (int q = 0; q < NQ; q++) begin
          iq_thread[q][rn1_tid] -= rn1_iq[q];
        end
      end

      // Admission
      held_base = iq_thread;
      if (admitted) begin
        rob_used[pick_tid] += count[pick_tid];
        for (int q = 0; q < NQ; q++) begin
          iq_thread[q][pick_tid] += iq_need[pick_tid][q];
        end
      end

      // LQ and SQ. A mispredict names the new tails by index only: the drop
      // is the index distance back from the tail, and a distance of zero on a
      // full queue drops every entry.
      for (int t = 0; t < NT; t++) begin
        if (lq_in_use(t) == LQ_PER_THREAD) begin
          lq_full_cycles++;
        end
      end
      for (int t = 0; t < NT; t++) begin
        int lq_full;
        int sq_full;
        lq_full = lq_in_use(t) == LQ_PER_THREAD;
        sq_full = sq_in_use(t) == SQ_PER_THREAD;
        new_lq_tail[t] = lq_tail[t];
        new_sq_tail[t] = sq_tail[t];
        if (in.squash.valid && (in.squash.tid == tid_t'(t)) && (in.squash.kind != SQ_TRAP)) begin
          int lq_mark;
          int sq_mark;
          int lq_drop;
          int sq_drop;
          lq_mark = (in.squash.kind == SQ_RESTORE) ? in.restore.lq_tail : in.br_res.lq_tail;
          sq_mark = (in.squash.kind == SQ_RESTORE) ? in.restore.sq_tail : in.br_res.sq_tail;
          lq_drop = (lq_tail[t] - lq_mark + LQ_WRAP) % LQ_PER_THREAD;
          sq_drop = (sq_tail[t] - sq_mark + SQ_WRAP) % SQ_PER_THREAD;
          if ((lq_drop == 0) && lq_full) begin
            lq_drop = LQ_PER_THREAD;
            full_drops++;
          end
          if ((sq_drop == 0) && sq_full) begin
            sq_drop = SQ_PER_THREAD;
            full_drops++;
          end
          new_lq_tail[t] = (lq_tail[t] - lq_drop + LQ_WRAP) % LQ_WRAP;
          new_sq_tail[t] = (sq_tail[t] - sq_drop + SQ_WRAP) % SQ_WRAP;
        end
      end
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        if (in.commit[k].valid && in.commit[k].load && !in.commit[k].trap) begin
          lq_head[in.commit[k].tid] = (lq_head[in.commit[k].tid] + 1) % LQ_WRAP;
        end
      end
      for (int t = 0; t < NT; t++) begin
        sq_rel[t]  = (sq_rel[t] + in.st_release[t]) % SQ_WRAP;
        sq_head[t] = (sq_head[t] + in.st_drain[t]) % SQ_WRAP;
        if (in.squash.valid && (in.squash.tid == tid_t'(t))) begin
          if (in.squash.kind == SQ_TRAP) begin
            new_lq_tail[t] = lq_head[t];
            new_sq_tail[t] = sq_rel[t];
          end
        end else if (in.rn1_sum.valid && (in.rn1_sum.tid == tid_t'(t))) begin
          new_lq_tail[t] = (lq_tail[t] + in.rn1_sum.loads) % LQ_WRAP;
          new_sq_tail[t] = (sq_tail[t] + in.rn1_sum.stores) % SQ_WRAP;
        end
      end

      next_squash = '0;
      if (in.squash.valid) begin
        int t;
        t                   = in.squash.tid;
        next_squash.valid   = 1'b1;
        next_squash.tid     = in.squash.tid;
        next_squash.lq_tail = lq_idx_t'(new_lq_tail[t] % LQ_PER_THREAD);
        next_squash.lq_none = new_lq_tail[t] == lq_tail[t];
        next_squash.sq_tail = sq_idx_t'(new_sq_tail[t] % SQ_PER_THREAD);
        next_squash.sq_none = new_sq_tail[t] == sq_tail[t];
      end
      lsu_squash = next_squash;
      for (int t = 0; t < NT; t++) begin
        lq_tail[t] = new_lq_tail[t];
        sq_tail[t] = new_sq_tail[t];
      end

      // Serializing uops and restore priority
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        if (in.commit[k].valid && in.commit[k].serialize && !in.commit[k].trap) begin
          ser_block[in.commit[k].tid] = 0;
        end
      end
      for (int t = 0; t < NT; t++) begin
        if (!in.active[t]) begin
          restore_wait[t] = 0;
        end
      end
      if (in.squash.valid) begin
        ser_block[in.squash.tid]    = 0;
        restore_wait[in.squash.tid] = 0;
      end
      if (admitted) begin
        restore_wait[pick_tid] = 0;
        if (serialize[pick_tid]) begin
          ser_block[pick_tid] = 1;
        end
      end
      if (in.restore.valid) begin
        restore_wait[in.restore.tid] = 1;
      end

      // Group moving to RN1
      rn1_valid = admitted;
      if (admitted) begin
        rn1_tid    = pick_tid;
        rn1_count  = count[pick_tid];
        rn1_loads  = loads[pick_tid];
        rn1_stores = stores[pick_tid];
        for (int q = 0; q < NQ; q++) begin
          rn1_iq[q] = iq_need[pick_tid][q];
        end
      end

      // Reserves of this cycle, which the next rooms use, and the raises.
      // Steps that the thread's own entries before the pick cover are free.
      // The others go to the first asking thread in pick order, as far as
      // the free entries after the pick exceed every deficit.
      for (int q = 0; q < NQ; q++) begin
        int owed;
        int spare;
        int owner;
        int cost;
        int need  [NT];
        bit keep  [NT];
        bit renew [NT];
        bit asking[NT];
        owed = 0;
        for (int t = 0; t < NT; t++) begin
          prev_reserve[t][q] = in.susp[t] ? QUEUE_RESERVE : QUEUE_RESERVE + raise[t][q];
          if (in.active[t] && (prev_reserve[t][q] > QUEUE_RESERVE)) begin
            short_cycles++;
          end
          if (in.active[t] && (iq_thread[q][t] < prev_reserve[t][q])) begin
            owed += prev_reserve[t][q] - iq_thread[q][t];
          end
          keep[t] = in.active[t] && !in.drain && !in.susp[t];
          renew[t] = keep[t] && !in.walk_busy[t] && !ser_block_start[t] &&
              !(in.squash.valid && (int'(in.squash.tid) == t));
          asking[t] = renew[t] && (short_left[t][q] > 0) && (raise[t][q] < RAISE_MAX);
          need[t] = QUEUE_RESERVE_SHORT - ((held_base[q][t] > prev_reserve[t][q]) ?
              held_base[q][t] : prev_reserve[t][q]);
          if (need[t] < 0) begin
            need[t] = 0;
          end
        end
        spare = IQ_SIZE - iq_total(q) - owed;
        owner = -1;
        for (int pass = 0; pass < 2; pass++) begin
          for (int i = 0; i < NT; i++) begin
            int t;
            t = in.prio[i];
            if ((owner < 0) && ((restore_wait_start[t] && !in.resolving[t]) == (pass == 0)) &&
                asking[t] &&
                (need[t] > 0)) begin
              owner = t;
            end
          end
        end
        cost = 0;
        raise_owner[q] = owner;
        if (owner >= 0) begin
          cost = (spare < need[owner]) ? spare : need[owner];
          if (cost < 0) begin
            cost = 0;
          end
          if (cost > 0) begin
            raise_grants++;
          end
          if (cost < need[owner]) begin
            raise_waits++;
          end
        end
        raise_lower[q] = cost;

        // Requests from the cuts of this cycle, renewed only while the thread
        // can rename and the rooms are current
        for (int t = 0; t < NT; t++) begin
          if (!keep[t]) begin
            short_left[t][q] = 0;
          end else if (renew[t] && !new_set && cut_short[t][q]) begin
            short_left[t][q] = SHORT_HOLD;
          end else if (short_left[t][q] > 0) begin
            short_left[t][q]--;
          end
          if (short_left[t][q] == 0) begin
            raise[t][q] = 0;
          end else if (asking[t]) begin
            raise[t][q] = RAISE_MAX - need[t] + ((owner == t) ? cost : 0);
          end
        end
      end

      prev_valid  = 1;
      last_active = in.active;
      for (int q = 0; q < NQ; q++) begin
        prev_cap[q] = in.cfg.queue_cap[q];
      end
    endfunction

    function int first_eligible_in_order(disp_in_t in);
      for (int i = 0; i < NT; i++) begin
        if (elig[in.prio[i]]) begin
          return in.prio[i];
        end
      end
      return -1;
    endfunction
  endclass

endpackage
