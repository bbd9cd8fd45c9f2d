// ROB commit and release checker

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_rob_check
  import rks_pkg::*;
  import rks_rob_pkg::*;
#(
    // Cycles a done, live head that is not a store or system uop may wait for
    // its commit or trap
    parameter int unsigned HEAD_BOUND = NUM_THREADS + 1
) (
    input  logic                         clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the fields that decide what an entry releases and waits for are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  rn_uop_t   [RENAME_WIDTH-1:0] ds_uop_i,
    input  complete_t [   NUM_PORTS-1:0] complete_i,
    input  squash_t                      squash_i,
    input  commit_t   [COMMIT_WIDTH-1:0] commit_i,
    input  walk_t     [  WALK_WIDTH-1:0] walk_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tmask_t                       active_i,
    output logic      [    ROB_SIZE-1:0] live_o,
    output logic      [    ROB_SIZE-1:0] done_o,
    output tid_t      [    ROB_SIZE-1:0] tid_o,
    output preg_t     [    ROB_SIZE-1:0] preg_o,
    output logic      [    ROB_SIZE-1:0] held_o,
    output robid_t    [ NUM_THREADS-1:0] head_o
);

  localparam int unsigned WAIT_W = $clog2(HEAD_BOUND + 2);

  // Shadow of every entry, built from the DS writes, completions and squashes
  // seen at the ports
  logic       [    ROB_SIZE-1:0]             busy_q;
  logic       [    ROB_SIZE-1:0]             done_q;
  logic       [    ROB_SIZE-1:0]             killed_q;
  logic       [    ROB_SIZE-1:0]             owed_q;
  logic       [    ROB_SIZE-1:0]             dst_q;
  reg_class_e [    ROB_SIZE-1:0]             rclass_q;
  logic       [    ROB_SIZE-1:0]             slow_q;
  tid_t       [    ROB_SIZE-1:0]             tid_q;
  preg_t      [    ROB_SIZE-1:0]             preg_q;
  preg_t      [    ROB_SIZE-1:0]             preg_old_q;
  robid_t     [ NUM_THREADS-1:0]             head_q;
  tmask_t                                    active_q;
  logic       [    ROB_SIZE-1:0]             busy_d;
  logic       [    ROB_SIZE-1:0]             done_d;
  logic       [    ROB_SIZE-1:0]             killed_d;
  logic       [    ROB_SIZE-1:0]             owed_d;
  logic       [    ROB_SIZE-1:0]             dst_d;
  reg_class_e [    ROB_SIZE-1:0]             rclass_d;
  logic       [    ROB_SIZE-1:0]             slow_d;
  tid_t       [    ROB_SIZE-1:0]             tid_d;
  preg_t      [    ROB_SIZE-1:0]             preg_d;
  preg_t      [    ROB_SIZE-1:0]             preg_old_d;
  robid_t     [ NUM_THREADS-1:0]             head_d;

  // State one cycle back, which is what the ROB retired from
  logic       [    ROB_SIZE-1:0]             busy_p;
  logic       [    ROB_SIZE-1:0]             done_p;
  logic       [    ROB_SIZE-1:0]             killed_p;
  part_t      [ NUM_THREADS-1:0]             part_p;

  logic       [COMMIT_WIDTH-1:0]             slot_in_order;
  logic       [COMMIT_WIDTH-1:0]             slot_ready;
  logic       [COMMIT_WIDTH-1:0]             slot_in_part;
  logic       [COMMIT_WIDTH-1:0]             slot_release;
  logic       [  WALK_WIDTH-1:0]             walk_owed;
  logic                                      walk_on_restore;
  logic       [RENAME_WIDTH-1:0]             ds_onto_held;
  logic       [ NUM_THREADS-1:0]             retired;
  logic       [ NUM_THREADS-1:0][WAIT_W-1:0] wait_q;
  logic       [ NUM_THREADS-1:0][WAIT_W-1:0] wait_d;

  always_comb begin
    busy_d          = busy_q;
    done_d          = done_q;
    killed_d        = killed_q;
    owed_d          = owed_q;
    dst_d           = dst_q;
    rclass_d        = rclass_q;
    slow_d          = slow_q;
    tid_d           = tid_q;
    preg_d          = preg_q;
    preg_old_d      = preg_old_q;
    head_d          = head_q;
    slot_in_order   = '1;
    slot_ready      = '1;
    slot_in_part    = '1;
    slot_release    = '1;
    walk_owed       = '1;
    walk_on_restore = 1'b0;
    ds_onto_held    = '0;
    retired         = '0;

    // Retire commit slots at the thread's shadow head, in slot order
    for (int unsigned s = 0; s < COMMIT_WIDTH; s++) begin
      tid_t   t;
      robid_t r;
      t = commit_i[s].tid;
      r = commit_i[s].robid;
      if (commit_i[s].valid) begin
        retired[t] = 1'b1;
        slot_in_order[s] = (r == head_d[t]);
        slot_in_part[s] = active_q[t] && ((r & ~part_p[t].mask) == part_p[t].base);
        if (commit_i[s].trap) begin
          slot_ready[s]   = busy_p[r] && (tid_q[r] == t) && !killed_p[r];
          slot_release[s] = !commit_i[s].dst_valid;
        end else begin
          slot_ready[s] = busy_p[r] && (tid_q[r] == t) && done_p[r] && !killed_p[r] && busy_d[r];
          slot_release[s] = (commit_i[s].dst_valid == dst_q[r]) &&
              (!dst_q[r] || ((commit_i[s].rclass == rclass_q[r]) && (commit_i[s].preg == preg_q[r]) &&
                             (commit_i[s].preg_old == preg_old_q[r])));
          busy_d[r] = 1'b0;
          head_d[t] = rob_step(head_d[t], robid_t'(1), part_p[t].mask);
        end
      end
    end

    // Match every walk free with one owed register of a killed entry
    for (int unsigned w = 0; w < WALK_WIDTH; w++) begin
      logic found;
      found = 1'b0;
      if (walk_i[w].valid) begin
        for (int unsigned i = 0; i < ROB_SIZE; i++) begin
          if (!found && owed_d[i] && (tid_q[i] == walk_i[w].tid) &&
              (preg_q[i] == walk_i[w].preg) && (walk_i[w].rclass == rclass_q[i])) begin
            found     = 1'b1;
            owed_d[i] = 1'b0;
          end
        end
        walk_owed[w] = found;
        if (squash_i.valid && (squash_i.kind == SQ_RESTORE) && (squash_i.tid == walk_i[w].tid)) begin
          walk_on_restore = 1'b1;
        end
      end
    end

    // Kill the squashed range. Entries newly killed by a walk or trap owe
    // their register to the walk, and a restore covers every register that
    // the walk has not yet freed.
    if (squash_i.valid) begin
      for (int unsigned i = 0; i < ROB_SIZE; i++) begin
        if (busy_d[i] && (tid_q[i] == squash_i.tid) && squash_hit(
                squash_i, squash_i.tid, robid_t'(i)
            )) begin
          if (squash_i.kind == SQ_RESTORE) begin
            owed_d[i] = 1'b0;
          end else if (!killed_q[i]) begin
            owed_d[i] = dst_q[i];
          end
          killed_d[i] = 1'b1;
        end
      end
    end

    // Record completions of live entries
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (complete_i[p].valid && !squash_hit(
              squash_i, complete_i[p].tid, complete_i[p].robid
          )) begin
        done_d[complete_i[p].robid] = 1'b1;
      end
    end

    // Write DS entries, killed when their thread is squashed in this cycle
    for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
      robid_t r;
      logic   kill;
      logic   dst;
      r    = ds_uop_i[s].robid;
      kill = squash_hit(squash_i, ds_uop_i[s].tid, r);
      dst  = ds_uop_i[s].pdst.valid;
      if (ds_uop_i[s].valid) begin
        ds_onto_held[s] = busy_d[r] && (!killed_d[r] || owed_d[r]);
        busy_d[r]       = 1'b1;
        done_d[r]       = ds_uop_i[s].exc_valid || (ds_uop_i[s].uclass == UC_NOP);
        killed_d[r]     = kill;
        owed_d[r]       = kill && dst && (squash_i.kind != SQ_RESTORE);
        dst_d[r]        = dst;
        rclass_d[r]     = ds_uop_i[s].pdst.rclass;
        slow_d[r]       = (ds_uop_i[s].uclass == UC_STORE) || (ds_uop_i[s].uclass == UC_SYSTEM);
        tid_d[r]        = ds_uop_i[s].tid;
        preg_d[r]       = ds_uop_i[s].pdst.preg;
        preg_old_d[r]   = ds_uop_i[s].pdst_old;
      end
    end

    // Restart every head at its new partition when the active set changes
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      if (active_i != active_q) begin
        head_d[t] = part_of(active_i, t).base;
      end
    end
  end

  // Count the cycles a done, live head waits. Stores and system uops wait for
  // the LSU or a drain, so they are left out.
  always_comb begin
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      robid_t h;
      h = head_q[t];
      wait_d[t] = '0;
      if (busy_q[h] && (tid_q[h] == tid_t'(t)) && done_q[h] && !killed_q[h] && !slow_q[h] &&
          !retired[t] && (wait_q[t] <= WAIT_W'(HEAD_BOUND))) begin
        wait_d[t] = wait_q[t] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      done_q     <= '0;
      killed_q   <= '0;
      owed_q     <= '0;
      dst_q      <= '0;
      rclass_q   <= {ROB_SIZE{RC_INT}};
      slow_q     <= '0;
      tid_q      <= '0;
      preg_q     <= '0;
      preg_old_q <= '0;
      busy_p     <= '0;
      done_p     <= '0;
      killed_p   <= '0;
      wait_q     <= '0;
      active_q   <= '1;
      for (int unsigned t = 0; t < NUM_THREADS; t++) begin
        head_q[t] <= part_of('1, t).base;
        part_p[t] <= part_of('1, t);
      end
    end else begin
      busy_q     <= busy_d;
      done_q     <= done_d;
      killed_q   <= killed_d;
      owed_q     <= owed_d;
      dst_q      <= dst_d;
      rclass_q   <= rclass_d;
      slow_q     <= slow_d;
      tid_q      <= tid_d;
      preg_q     <= preg_d;
      preg_old_q <= preg_old_d;
      busy_p     <= busy_q;
      done_p     <= done_q;
      killed_p   <= killed_q;
      wait_q     <= wait_d;
      active_q   <= active_i;
      head_q     <= head_d;
      for (int unsigned t = 0; t < NUM_THREADS; t++) begin
        part_p[t] <= part_of(active_i, t);
      end
    end
  end

  // Shadow state for a proof environment
  always_comb begin
    for (int unsigned i = 0; i < ROB_SIZE; i++) begin
      live_o[i] = busy_q[i] && !killed_q[i];
      held_o[i] = busy_q[i] && (!killed_q[i] || owed_q[i]);
    end
  end
  assign done_o = done_q;
  assign tid_o  = tid_q;
  assign preg_o = preg_q;
  assign head_o = head_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < COMMIT_WIDTH; s++) begin : g_slot
    `RKS_ASSERT_INV(a_commit_in_order, slot_in_order[s])
    `RKS_ASSERT_INV(a_commit_done, slot_ready[s])
    `RKS_ASSERT_INV(a_commit_in_part, slot_in_part[s])
    `RKS_ASSERT_INV(a_commit_release, slot_release[s])
  end

  for (genvar w = 0; w < WALK_WIDTH; w++) begin : g_walk
    `RKS_ASSERT_INV(a_walk_frees_owed, walk_owed[w])
  end

  for (genvar s = 0; s < RENAME_WIDTH; s++) begin : g_ds
    `RKS_ASSERT_INV(a_ds_entry_free, !ds_onto_held[s])
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    `RKS_ASSERT_INV(a_head_progress, wait_q[t] <= WAIT_W'(HEAD_BOUND))
  end

  `RKS_ASSERT_INV(a_walk_not_on_restore, !walk_on_restore)

endmodule
