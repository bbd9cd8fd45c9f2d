// Free list reference model

package tb_rks_free_model;
  import rks_pkg::*;

  localparam int NUM_BANKS = 4;

  // One register class: bitmap, pre-pick queue, occupancy and the promise of
  // the previous pick. State is the state at the start of a cycle.
  class free_class_model;
    string name;
    int    num_regs;
    int    num_fixed;
    int    pool;
    bit    in_bitmap[];
    int    queue[$];
    int    occ[NUM_THREADS];
    int    promise;
    int    errors;
    // Frees of the previous cycle, which the limits count one cycle late
    int    freed_last;
    int    occ_freed_last[NUM_THREADS];

    function new(string name, int num_regs, int num_fixed);
      this.name      = name;
      this.num_regs  = num_regs;
      this.num_fixed = num_fixed;
      this.pool      = num_regs - num_fixed;
      reset();
    endfunction

    // Committed registers first, the next free registers in the queue
    function void reset();
      in_bitmap = new[num_regs];
      queue = {};
      for (int i = 0; i < num_regs; i++) begin
        in_bitmap[i] = (i >= num_fixed);
      end
      for (int i = 0; i < PREPICK_DEPTH && i < pool; i++) begin
        queue.push_back(num_fixed + i);
        in_bitmap[num_fixed+i] = 1'b0;
      end
      foreach (occ[t]) occ[t] = 0;
      promise = 0;
      freed_last = 0;
      foreach (occ_freed_last[t]) occ_freed_last[t] = 0;
    endfunction

    function void fail(string msg);
      errors++;
      $display("FAIL %s list: %s", name, msg);
    endfunction

    function bit is_free(int preg);
      if (preg < 0 || preg >= num_regs) return 1'b0;
      if (in_bitmap[preg]) return 1'b1;
      foreach (queue[i]) if (queue[i] == preg) return 1'b1;
      return 1'b0;
    endfunction

    function int free_count();
      int n = queue.size();
      foreach (in_bitmap[i]) n += int'(in_bitmap[i]);
      return n;
    endfunction

    // Registers a group of thread t may take this cycle. The frees of the
    // previous cycle are not counted yet.
    function int limit(int t, bit active[NUM_THREADS]);
      int unpromised = queue.size() - promise;
      int spare = free_count() - freed_last - promise;
      int k;
      for (int u = 0; u < NUM_THREADS; u++) begin
        int held = occ[u] + occ_freed_last[u];
        if (u != t && active[u] && held < int'(RESERVE_REGS)) spare -= int'(RESERVE_REGS) - held;
      end
      k = spare;
      if (k > unpromised) k = unpromised;
      if (k > int'(RENAME_WIDTH)) k = int'(RENAME_WIDTH);
      if (k < 0) k = 0;
      return k;
    endfunction

    // The same without the promise of the last pick, for a cycle in which its
    // group is squashed at RN1
    function int limit_unpromised(int t, bit active[NUM_THREADS]);
      int saved = promise;
      int k;
      promise = 0;
      k = limit(t, active);
      promise = saved;
      return k;
    endfunction

    // Sum of the reserves still owed to active threads
    function int reserve_owed(bit active[NUM_THREADS]);
      int n = 0;
      for (int u = 0; u < NUM_THREADS; u++) begin
        if (active[u] && occ[u] < int'(RESERVE_REGS)) n += int'(RESERVE_REGS) - occ[u];
      end
      return n;
    endfunction

    // Advance one cycle
    function void step(int pop, int alloc_tid[$], int alloc_preg[$], int free_tid[$],
                       int free_preg[$], bit restore_valid, int restore_tid, int restore_preg[$],
                       int new_promise);
      bit start_free[] = new[num_regs];
      bit freed[] = new[num_regs];
      int room;

      foreach (start_free[i]) start_free[i] = in_bitmap[i];
      freed_last = free_preg.size();
      foreach (occ_freed_last[t]) occ_freed_last[t] = 0;
      foreach (free_tid[j]) occ_freed_last[free_tid[j]]++;
      if (restore_valid) begin
        freed_last += restore_preg.size();
        occ_freed_last[restore_tid] += restore_preg.size();
      end
      foreach (queue[i]) start_free[queue[i]] = 1'b1;

      // Pop the promised heads
      if (pop > queue.size()) fail($sformatf("pop of %0d with %0d queued", pop, queue.size()));
      if (pop > promise) fail($sformatf("pop of %0d with %0d promised", pop, promise));
      if (alloc_preg.size() != pop) fail("allocation count differs from the pop");
      foreach (alloc_preg[j]) begin
        if (j < queue.size() && alloc_preg[j] != queue[j]) begin
          fail($sformatf("allocation %0d took p%0d, head is p%0d", j, alloc_preg[j], queue[j]));
        end
      end
      for (int j = 0; j < pop && queue.size() > 0; j++) void'(queue.pop_front());

      // Refill from the start-of-cycle bitmap, lowest free register per bank
      room = PREPICK_DEPTH - queue.size();
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (room > 0) begin
          for (int i = b; i < num_regs; i += NUM_BANKS) begin
            if (in_bitmap[i]) begin
              queue.push_back(i);
              in_bitmap[i] = 1'b0;
              room--;
              break;
            end
          end
        end
      end

      // Frees
      foreach (free_preg[j]) begin
        int p = free_preg[j];
        if (p < 0 || p >= num_regs) begin
          fail($sformatf("free of p%0d out of range", p));
          continue;
        end
        if (start_free[p] || freed[p]) fail($sformatf("double free of p%0d", p));
        freed[p] = 1'b1;
        in_bitmap[p] = 1'b1;
        occ[free_tid[j]]--;
      end
      if (restore_valid) begin
        foreach (restore_preg[j]) begin
          int p = restore_preg[j];
          if (start_free[p] || freed[p]) fail($sformatf("restore frees free p%0d", p));
          freed[p] = 1'b1;
          in_bitmap[p] = 1'b1;
        end
        occ[restore_tid] -= restore_preg.size();
      end
      foreach (alloc_tid[j]) occ[alloc_tid[j]]++;
      foreach (occ[t]) if (occ[t] < 0) fail($sformatf("thread %0d occupancy below zero", t));
      promise = new_promise;
    endfunction
  endclass

endpackage
