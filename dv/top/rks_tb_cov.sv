// Rakvere-SMT cover points at the ports

`include "rks_defines.svh"

module rks_tb_cov
  import rks_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic          [RENAME_WIDTH-1:0]      dec_valid_i,
    input dec_uop_t      [RENAME_WIDTH-1:0]      dec_uop_i,
    input redirect_t     [ NUM_THREADS-1:0]      redirect_i,
    input lsu_squash_t                           lsu_squash_i,
    input logic                                  ld_valid_i,
    input load_req_t                             ld_req_i,
    input logic                                  ld_rsp_valid_i,
    input load_rsp_t                             ld_rsp_i,
    input logic                                  ld_fill_pending_i,
    input logic                                  ld_viol_valid_i,
    input logic                                  st_rsp_valid_i,
    input store_rsp_t                            st_rsp_i,
    input logic          [ NUM_THREADS-1:0][2:0] st_release_i,
    input logic          [ NUM_THREADS-1:0]      st_release_ready_i,
    input logic          [            11:0]      paddr_i,
    input logic                                  psel_i,
    input logic                                  penable_i,
    input logic                                  pwrite_i,
    input logic          [            31:0]      pwdata_i,
    input logic          [            31:0]      prdata_i,
    input logic                                  pready_i,
    input logic                                  pslverr_i,
    input logic          [COMMIT_WIDTH-1:0]      cmt_valid_i,
    input commit_trace_t [COMMIT_WIDTH-1:0]      cmt_i,
    input rn1_sum_t                              rename_trace_i
);

  // Register offsets and fields read at the APB port
  localparam logic [11:0] RegThreadEn = 12'h008;
  localparam logic [11:0] RegWindow = 12'h00C;
  localparam logic [11:0] RegStatus = 12'h018;
  localparam logic [11:0] RegCycleLow = 12'h030;

  // Cycles from a redirect before a group of the correct path can reach the rename trace
  localparam int unsigned RedirectShadow = 3;

  // Window cycles of the suspension decision and of the first blocked pick
  localparam int unsigned DecisionCycle = 4;
  localparam int unsigned FirstSuspendedCycle = 5;

  // ---------------------------------------------------------------------------
  // Cover groups
  // ---------------------------------------------------------------------------
  covergroup cg_rename_group with function sample (int unsigned thread, int unsigned size);
    cp_thread: coverpoint thread {bins thread[] = {[0 : NUM_THREADS - 1]};}
    cp_size: coverpoint size {bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};}
    x_thread_size: cross cp_thread, cp_size;
  endgroup

  // Width and thread count are coded as 10 x width + count, so that only shapes that can
  // occur get a bin
  covergroup cg_commit with function sample (
      int unsigned shape, int unsigned width, int unsigned enabled
  );
    cp_shape: coverpoint shape {
      bins w1_t1 = {11};
      bins w2_t1 = {21};
      bins w2_t2 = {22};
      bins w3_t1 = {31};
      bins w3_t2 = {32};
      bins w3_t3 = {33};
      bins w4_t1 = {41};
      bins w4_t2 = {42};
      bins w4_t3 = {43};
      bins w4_t4 = {44};
    }
    cp_width: coverpoint width {bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};}
    cp_enabled: coverpoint enabled {
      bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};
    }
    x_width_enabled: cross cp_width, cp_enabled;
  endgroup

  // Checkpoint requests in flight, inferred from the decode slots and the rename and commit
  // traces. They bound the checkpoints held from above, because a branch that resolves
  // correctly frees its checkpoint before it commits.
  covergroup cg_checkpoint with function sample (
      int unsigned thread, int unsigned requests, int unsigned total
  );
    cp_thread: coverpoint thread {bins thread[] = {[0 : NUM_THREADS - 1]};}
    cp_requests: coverpoint requests {
      bins free = {[1 : CKPT_PER_THREAD - 1]};
      bins thread_limit = {CKPT_PER_THREAD};
      bins beyond_limit = {[CKPT_PER_THREAD + 1 : $]};
    }
    cp_total: coverpoint total {
      bins free = {[1 : NUM_CKPT - 1]}; bins pool_empty = {[NUM_CKPT : $]};
    }
    x_thread_requests: cross cp_thread, cp_requests;
  endgroup

  // Mispredict redirect to the first rename-trace group of the thread
  covergroup cg_recovery with function sample (int unsigned latency);
    cp_latency: coverpoint latency {
      bins restore = {RedirectShadow + 1};
      bins short_wait = {[RedirectShadow + 2 : 8]};
      bins medium_wait = {[9 : 32]};
      bins long_wait = {[33 : $]};
    }
  endgroup

  covergroup cg_load with function sample (
      int unsigned thread, int unsigned kind, int unsigned older_store, int unsigned exception
  );
    cp_thread: coverpoint thread {bins thread[] = {[0 : NUM_THREADS - 1]};}
    cp_kind: coverpoint kind {bins hit = {LD_HIT}; bins miss = {LD_MISS}; bins fill = {LD_FILL};}
    cp_older_store: coverpoint older_store {bins none = {0}; bins in_queue = {1};}
    cp_exception: coverpoint exception {
      bins misaligned = {EXC_LOAD_MISALIGNED}; bins access_fault = {EXC_LOAD_ACCESS};
    }
    x_thread_kind: cross cp_thread, cp_kind;
    x_kind_store: cross cp_kind, cp_older_store;
  endgroup

  // Trap causes as in the commit trace, bit 5 set for an interrupt. Instruction
  // misalignment has no bin, because the C extension makes every 16-bit target legal.
  covergroup cg_trap with function sample (int unsigned cause);
    cp_cause: coverpoint cause {
      bins insn_access = {EXC_INSN_ACCESS};
      bins illegal_insn = {EXC_ILLEGAL_INSN};
      bins breakpoint = {EXC_BREAKPOINT};
      bins load_misaligned = {EXC_LOAD_MISALIGNED};
      bins load_access = {EXC_LOAD_ACCESS};
      bins store_misaligned = {EXC_STORE_MISALIGNED};
      bins store_access = {EXC_STORE_ACCESS};
      bins ecall = {EXC_ECALL_M};
      bins irq_software = {32 + IRQ_SOFTWARE_M};
      bins irq_timer = {32 + IRQ_TIMER_M};
      bins irq_external = {32 + IRQ_EXTERNAL_M};
    }
  endgroup

  covergroup cg_interrupt with function sample (int unsigned thread);
    cp_thread: coverpoint thread {bins thread[] = {[0 : NUM_THREADS - 1]};}
  endgroup

  covergroup cg_redirect with function sample (int unsigned thread, int unsigned cause);
    cp_thread: coverpoint thread {bins thread[] = {[0 : NUM_THREADS - 1]};}
    cp_cause: coverpoint cause {
      bins mispredict = {RDR_MISPREDICT};
      bins trap = {RDR_TRAP};
      bins trap_return = {RDR_TRAP_RET};
      bins fence_i = {RDR_FENCE_I};
      bins refetch = {RDR_REFETCH};
    }
  endgroup

  // Other threads keep renaming while a thread recovers from a mispredict
  covergroup cg_recovery_others with function sample (int unsigned thread, int unsigned span);
    cp_thread: coverpoint thread {bins thread[] = {[0 : NUM_THREADS - 1]};}
    cp_span: coverpoint span {bins next_cycle = {1}; bins four_cycles = {4};}
    x_thread_span: cross cp_thread, cp_span;
  endgroup

  typedef enum int unsigned {
    EV_RELEASE_TWO,
    EV_RELEASE_BLOCKED,
    EV_FILL_AFTER_PENDING,
    EV_SQUASH_LQ,
    EV_SQUASH_SQ,
    EV_VIOLATION,
    EV_LOAD_EXCEPTION,
    EV_STORE_EXCEPTION
  } lsu_event_e;

  covergroup cg_lsu with function sample (lsu_event_e event_id);
    cp_event: coverpoint event_id {
      bins release_two = {EV_RELEASE_TWO};
      bins release_blocked = {EV_RELEASE_BLOCKED};
      bins fill_after_pending = {EV_FILL_AFTER_PENDING};
      bins squash_lq = {EV_SQUASH_LQ};
      bins squash_sq = {EV_SQUASH_SQ};
      bins violation = {EV_VIOLATION};
      bins load_exception = {EV_LOAD_EXCEPTION};
      bins store_exception = {EV_STORE_EXCEPTION};
    }
  endgroup

  covergroup cg_status with function sample (int unsigned thread);
    cp_suspended: coverpoint thread {bins thread[] = {[0 : NUM_THREADS - 1]};}
  endgroup

  // Corner: a mispredict of the suspended thread resolved at the window boundary, inferred
  // from STATUS reads, WINDOW writes, the cycle count and the redirect port
  covergroup cg_corner_suspend with function sample (int unsigned offset);
    cp_offset: coverpoint offset {
      bins last_cycle = {0};
      bins decision_cycle = {DecisionCycle};
      bins first_suspended = {FirstSuspendedCycle};
    }
  endgroup

  // Corner: a surviving miss whose thread mispredicted after the load issued, inferred from
  // the load ports and the redirect port
  covergroup cg_corner_miss with function sample (int unsigned order);
    cp_order: coverpoint order {bins before_miss = {1}; bins before_fill = {2};}
  endgroup

  // Corner: a four-destination group near the reserve limit, with occupancy inferred from
  // the decode slots and the rename and commit traces
  covergroup cg_corner_reserve with function sample (int unsigned margin);
    cp_margin: coverpoint margin {
      bins at_limit = {0};
      bins near_limit = {[1 : RESERVE_REGS]};
      bins above = {[RESERVE_REGS + 1 : $]};
    }
  endgroup

  // Corner: an exception at the ROB head with every checkpoint of the thread or pool asked
  // for, from the commit trace and the inferred checkpoint requests
  covergroup cg_corner_exception with function sample (int unsigned state);
    cp_state: coverpoint state {
      bins available = {0}; bins thread_limit = {1}; bins pool_empty = {2};
    }
  endgroup

  // Corner: a thread-enable write that changes the ROB partition, from APB writes and the
  // inferred uops of the parked thread
  covergroup cg_corner_park with function sample (int unsigned kind);
    cp_kind: coverpoint kind {bins park_mid_run = {0}; bins park_idle = {1}; bins unpark = {2};}
  endgroup

  cg_rename_group     u_cg_rename_group = new();
  cg_commit           u_cg_commit = new();
  cg_checkpoint       u_cg_checkpoint = new();
  cg_recovery         u_cg_recovery = new();
  cg_load             u_cg_load = new();
  cg_trap             u_cg_trap = new();
  cg_interrupt        u_cg_interrupt = new();
  cg_redirect         u_cg_redirect = new();
  cg_recovery_others  u_cg_recovery_others = new();
  cg_lsu              u_cg_lsu = new();
  cg_status           u_cg_status = new();
  cg_corner_suspend   u_cg_corner_suspend = new();
  cg_corner_miss      u_cg_corner_miss = new();
  cg_corner_reserve   u_cg_corner_reserve = new();
  cg_corner_exception u_cg_corner_exception = new();
  cg_corner_park      u_cg_corner_park = new();

  // ---------------------------------------------------------------------------
  // State inferred from the ports
  // ---------------------------------------------------------------------------
  // Uops of each thread come from the decode slots, move to in-flight with the rename trace
  // and retire with the commit trace. A mispredict marks the in-flight uops stale, because
  // the ports do not show where its squash starts. The thread's next commits then drop the
  // stale uops that did not survive by comparing PCs.
  typedef struct {
    logic [XLEN-1:0] pc;
    bit              ckpt;
    bit              int_dst;
    int unsigned     epoch;
  } uop_record_t;

  typedef struct {
    bit issued;
    bit missed;
    bit older_store;
    bit mispredict_before_miss;
    bit mispredict_before_fill;
  } load_record_t;

  uop_record_t        buffered              [NUM_THREADS] [            $];
  uop_record_t        inflight              [NUM_THREADS] [            $];
  int unsigned        epoch                 [NUM_THREADS];
  int unsigned        stale                 [NUM_THREADS];
  int unsigned        inflight_ckpt         [NUM_THREADS];
  int unsigned        inflight_int          [NUM_THREADS];
  longint             shadow_end            [NUM_THREADS];
  int unsigned        trap_state            [NUM_THREADS];
  bit                 trap_state_valid      [NUM_THREADS];
  longint             trap_slot_at          [NUM_THREADS];
  load_record_t       loads                 [NUM_THREADS] [LQ_PER_THREAD];

  // Recovery latency and other-thread renames after a mispredict redirect
  longint             mispredict_at         [NUM_THREADS];
  bit                 recovery_open         [NUM_THREADS];
  bit                 presented_next        [NUM_THREADS];
  bit           [3:0] others_renamed        [NUM_THREADS];

  // Window count and mispredicts at window boundaries, by the window whose decision they meet
  longint             cycle;
  longint             window_index;
  int unsigned        window_cycle;
  int unsigned        window_length;
  int unsigned        window_register;
  bit                 previous_last;
  longint             previous_window_index;
  int unsigned        previous_window_cycle;
  longint             boundary_mispredict   [NUM_THREADS] [            3];
  longint             boundary_sampled      [NUM_THREADS] [            3];

  tmask_t             enabled;
  longint             fill_pending_at;
  int unsigned        resyncs;
  int unsigned        below_limit;
  int unsigned        cycle_reads;
  int unsigned        cycle_mismatches;

  function automatic int unsigned partition_of(tmask_t mask);
    int unsigned count = $countones(mask);
    return count == 1 ? ROB_SIZE : (count == 2 ? ROB_SIZE / 2 : ROB_SIZE / NUM_THREADS);
  endfunction

  function automatic bit is_write(logic [11:0] address);
    return psel_i && penable_i && pready_i && pwrite_i && !pslverr_i &&
        (paddr_i[11:2] == address[11:2]);
  endfunction

  task automatic clear_all();
    for (int t = 0; t < NUM_THREADS; t++) begin
      buffered[t].delete();
      inflight[t].delete();
      epoch[t] = 0;
      stale[t] = 0;
      inflight_ckpt[t] = 0;
      inflight_int[t] = 0;
      shadow_end[t] = -1;
      trap_state_valid[t] = 1'b0;
      trap_slot_at[t] = -1;
      recovery_open[t] = 1'b0;
      others_renamed[t] = '0;
      for (int k = 0; k < 3; k++) begin
        boundary_mispredict[t][k] = -1;
        boundary_sampled[t][k] = -1;
      end
      for (int i = 0; i < LQ_PER_THREAD; i++) loads[t][i] = '{default: 0};
    end
    cycle = 0;
    window_index = 0;
    window_cycle = 0;
    window_length = WINDOW_RESET;
    window_register = WINDOW_RESET;
    for (int t = 0; t < NUM_THREADS; t++) mispredict_at[t] = -100;
    previous_last = 1'b0;
    previous_window_index = 0;
    previous_window_cycle = 0;
    enabled = '1;
    fill_pending_at = -100;
  endtask

  task automatic retire_front(int unsigned t);
    uop_record_t front = inflight[t].pop_front();
    if (front.epoch != epoch[t]) stale[t]--;
    inflight_ckpt[t] -= int'(front.ckpt);
    inflight_int[t] -= int'(front.int_dst);
  endtask

  task automatic drop_inflight(int unsigned t);
    inflight[t].delete();
    stale[t] = 0;
    inflight_ckpt[t] = 0;
    inflight_int[t] = 0;
  endtask

  function automatic int unsigned total_ckpt();
    int unsigned total = 0;
    for (int t = 0; t < NUM_THREADS; t++) total += inflight_ckpt[t];
    return total;
  endfunction

  // Checkpoint requests of the trapping uop and every younger uop
  function automatic int unsigned exception_state(int unsigned t);
    if (total_ckpt() >= NUM_CKPT) return 2;
    if (inflight_ckpt[t] >= CKPT_PER_THREAD) return 1;
    return 0;
  endfunction

  // Commit slots, traps and interrupts
  task automatic observe_commits();
    int unsigned width = 0;
    tmask_t      threads = '0;
    for (int s = 0; s < COMMIT_WIDTH; s++) begin
      int unsigned t;
      if (!cmt_valid_i[s]) continue;
      t = int'(cmt_i[s].tid);
      width++;
      threads[t] = 1'b1;
      if (cmt_i[s].trap) begin
        u_cg_trap.sample(int'(cmt_i[s].cause));
        if (cmt_i[s].cause[5]) begin
          u_cg_interrupt.sample(t);
        end else begin
          // Take the counts from the trap redirect when it came first, because it emptied
          // the in-flight list
          u_cg_corner_exception.sample(trap_state_valid[t] ? trap_state[t] : exception_state(t));
        end
        trap_state_valid[t] = 1'b0;
        trap_slot_at[t] = cycle;
        drop_inflight(t);
        continue;
      end

      // Survivors of a mispredict lead the uops renamed before its redirect, so the first
      // one of them that does not commit starts the squashed path, whatever PCs follow it.
      // Mispredicts resolve out of order, so the next epoch can be squashed whole as well.
      while (inflight[t].size() > 0 && inflight[t][0].epoch != epoch[t] &&
             inflight[t][0].pc != cmt_i[s].pc) begin
        int unsigned dead = inflight[t][0].epoch;
        while (inflight[t].size() > 0 && inflight[t][0].epoch == dead) retire_front(t);
      end
      if (inflight[t].size() > 0 && inflight[t][0].pc == cmt_i[s].pc) begin
        retire_front(t);
        continue;
      end

      // Realign on the committing uop, or leave the list alone when it is not there
      resyncs++;
      for (int i = 1; i < inflight[t].size(); i++) begin
        if (inflight[t][i].pc == cmt_i[s].pc) begin
          repeat (i + 1) retire_front(t);
          break;
        end
      end
    end
    if (width > 0) begin
      u_cg_commit.sample(10 * width + $countones(threads), width, $countones(enabled));
    end
  endtask

  // Rename groups, checkpoint requests and four-destination groups
  task automatic observe_rename();
    int unsigned t;
    int unsigned size;
    int unsigned destinations = 0;
    int          free_regs;
    int          reserves = 0;
    bit          exact = 1'b1;
    if (!rename_trace_i.valid) return;
    t = int'(rename_trace_i.tid);
    size = int'(rename_trace_i.count);
    u_cg_rename_group.sample(t, size);
    if (recovery_open[t] && cycle > shadow_end[t]) begin
      if (presented_next[t]) u_cg_recovery.sample(int'(cycle - mispredict_at[t]));
      recovery_open[t] = 1'b0;
    end

    // Groups picked before a redirect of the thread belong to the squashed path
    if (cycle <= shadow_end[t]) return;

    // Free registers beyond the other threads' reserves, before this group
    free_regs = int'(POOL_INT);
    for (int u = 0; u < NUM_THREADS; u++) begin
      free_regs -= int'(inflight_int[u]);
      exact &= stale[u] == 0;
      if (u != t && enabled[u] && inflight_int[u] < RESERVE_REGS) begin
        reserves += int'(RESERVE_REGS - inflight_int[u]);
      end
    end

    for (int k = 0; k < size; k++) begin
      uop_record_t record;
      if (buffered[t].size() == 0) begin
        resyncs++;
        break;
      end
      record = buffered[t].pop_front();
      record.epoch = epoch[t];
      inflight[t].push_back(record);
      inflight_int[t] += int'(record.int_dst);
      destinations += int'(record.int_dst);
      if (record.ckpt) begin
        inflight_ckpt[t]++;
        u_cg_checkpoint.sample(t, inflight_ckpt[t], total_ckpt());
      end
    end

    // Occupancy is exact only while no thread holds stale uops
    if (destinations == RENAME_WIDTH && exact) begin
      if (free_regs - int'(RENAME_WIDTH) - reserves < 0) begin
        below_limit++;
      end else begin
        u_cg_corner_reserve.sample(free_regs - int'(RENAME_WIDTH) - reserves);
      end
    end
  endtask

  // Redirects, recovery timing and mispredicts at window boundaries
  task automatic observe_redirects();
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!redirect_i[t].valid) continue;
      u_cg_redirect.sample(t, int'(redirect_i[t].cause));
      epoch[t]++;
      stale[t] = inflight[t].size();
      buffered[t].delete();
      shadow_end[t] = cycle + longint'(RedirectShadow);

      // A trap or refetch starts at the ROB head, and that uop never retires, so nothing
      // in flight survives. An mret or fence.i retires, and its commit slot can come after
      // the redirect, so its uops stay stale like those of a mispredict.
      if (redirect_i[t].cause inside {RDR_TRAP, RDR_REFETCH}) begin
        if (redirect_i[t].cause == RDR_TRAP && trap_slot_at[t] != cycle) begin
          trap_state[t] = exception_state(t);
          trap_state_valid[t] = 1'b1;
        end
        drop_inflight(t);
        continue;
      end
      if (redirect_i[t].cause != RDR_MISPREDICT) continue;

      mispredict_at[t]  = cycle;
      recovery_open[t]  = 1'b1;
      presented_next[t] = 1'b0;
      others_renamed[t] = '0;
      for (int i = 0; i < LQ_PER_THREAD; i++) begin
        if (loads[t][i].issued && !loads[t][i].missed) loads[t][i].mispredict_before_miss = 1'b1;
        if (loads[t][i].missed) loads[t][i].mispredict_before_fill = 1'b1;
      end

      // The mispredict resolved in the previous cycle
      if (previous_last) begin
        boundary_mispredict[t][0] = previous_window_index + 1;
      end else if (previous_window_cycle == DecisionCycle) begin
        boundary_mispredict[t][1] = previous_window_index;
      end else if (previous_window_cycle == FirstSuspendedCycle) begin
        boundary_mispredict[t][2] = previous_window_index;
      end
    end
  endtask

  // Other threads renaming in the cycles after a mispredict redirect
  task automatic observe_recovery_others();
    bit [NUM_THREADS-1:0] other;
    for (int t = 0; t < NUM_THREADS; t++) begin
      other[t] = rename_trace_i.valid && int'(rename_trace_i.tid) != t;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      longint age = cycle - mispredict_at[t];
      if (age < 0 || age > 3) continue;
      others_renamed[t][2'(age)] = other[t];
      if (age == 1 && other[t]) u_cg_recovery_others.sample(t, 1);
      if (age == 3 && others_renamed[t] == 4'hF) u_cg_recovery_others.sample(t, 4);
    end
  endtask

  // Decode slots, dropped in a redirect cycle of their thread
  task automatic observe_decode();
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      uop_record_t record;
      int unsigned t;
      if (!dec_valid_i[s]) continue;
      t = int'(dec_uop_i[s].tid);
      if (redirect_i[t].valid) continue;
      if (recovery_open[t] && cycle == mispredict_at[t] + 1) presented_next[t] = 1'b1;
      record.pc = dec_uop_i[s].pc;
      record.ckpt = dec_uop_i[s].ckpt_req;
      record.int_dst = dec_uop_i[s].dst.valid && dec_uop_i[s].dst.rclass == RC_INT &&
          dec_uop_i[s].dst.idx != '0;
      record.epoch = 0;
      buffered[t].push_back(record);
    end
  endtask

  // Load results, surviving misses after a mispredict, and the other LSU events
  task automatic observe_lsu();
    int unsigned release_max = 0;
    bit          released = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (int'(st_release_i[t]) > release_max) release_max = int'(st_release_i[t]);
    end
    released = release_max > 0;
    if (release_max >= 2) u_cg_lsu.sample(EV_RELEASE_TWO);
    if (released && st_release_ready_i != '1) u_cg_lsu.sample(EV_RELEASE_BLOCKED);
    if (ld_fill_pending_i) fill_pending_at = cycle;
    if (lsu_squash_i.valid && !lsu_squash_i.lq_none) u_cg_lsu.sample(EV_SQUASH_LQ);
    if (lsu_squash_i.valid && !lsu_squash_i.sq_none) u_cg_lsu.sample(EV_SQUASH_SQ);
    if (ld_viol_valid_i) u_cg_lsu.sample(EV_VIOLATION);
    if (st_rsp_valid_i && st_rsp_i.exc_valid) u_cg_lsu.sample(EV_STORE_EXCEPTION);

    if (ld_rsp_valid_i) begin
      int unsigned t = int'(ld_rsp_i.tid);
      int unsigned i = int'(ld_rsp_i.lq_idx);
      u_cg_load.sample(t, int'(ld_rsp_i.kind), int'(loads[t][i].older_store),
                       ld_rsp_i.exc_valid ? int'(ld_rsp_i.exc_cause) : 0);
      if (ld_rsp_i.exc_valid) u_cg_lsu.sample(EV_LOAD_EXCEPTION);
      case (ld_rsp_i.kind)
        LD_MISS: loads[t][i].missed = 1'b1;
        LD_FILL: begin
          if (cycle - fill_pending_at <= 8) u_cg_lsu.sample(EV_FILL_AFTER_PENDING);
          if (loads[t][i].mispredict_before_miss) u_cg_corner_miss.sample(1);
          else if (loads[t][i].mispredict_before_fill) u_cg_corner_miss.sample(2);
          loads[t][i] = '{default: 0};
        end
        default: loads[t][i] = '{default: 0};
      endcase
    end

    if (ld_valid_i) begin
      int unsigned t = int'(ld_req_i.tid);
      int unsigned i = int'(ld_req_i.lq_idx);
      loads[t][i] = '{default: 0};
      loads[t][i].issued = 1'b1;
      loads[t][i].older_store = ld_req_i.sq_any;
    end
  endtask

  function automatic bit is_read(logic [11:0] address);
    return psel_i && penable_i && pready_i && !pwrite_i && !pslverr_i &&
        (paddr_i[11:2] == address[11:2]);
  endfunction

  // APB reads of CYCLE_LO and STATUS, and writes of WINDOW and THREAD_EN
  task automatic observe_apb();
    // Check the window count against the block's cycle counter, read in the setup cycle
    if (is_read(RegCycleLow)) begin
      cycle_reads++;
      if (prdata_i != 32'(cycle - 1)) cycle_mismatches++;
    end

    if (is_read(RegStatus) && prdata_i[0]) begin
      int unsigned t = int'(prdata_i[5:4]);
      longint decision = previous_window_cycle >= FirstSuspendedCycle ? previous_window_index :
          previous_window_index - 1;
      u_cg_status.sample(t);
      for (int k = 0; k < 3; k++) begin
        if (t < NUM_THREADS && boundary_mispredict[t][k] == decision &&
            boundary_sampled[t][k] != decision) begin
          u_cg_corner_suspend.sample(k == 0 ? 0 : (k == 1 ? DecisionCycle : FirstSuspendedCycle));
          boundary_sampled[t][k] = decision;
        end
      end
    end

    if (is_write(RegThreadEn)) begin
      tmask_t next = tmask_t'(pwdata_i);
      if (next != enabled && partition_of(next) != partition_of(enabled)) begin
        bit busy = 1'b0;
        bit parked = 1'b0;
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (enabled[t] && !next[t]) begin
            parked = 1'b1;
            busy |= inflight[t].size() > 0 || buffered[t].size() > 0;
          end
        end
        u_cg_corner_park.sample(!parked ? 2 : (busy ? 0 : 1));
      end
      enabled = next;
    end
  endtask

  // Advance the window count as the specification of thread suspension numbers it
  task automatic advance_window();
    int unsigned written = window_register;
    previous_window_index = window_index;
    previous_window_cycle = window_cycle;
    previous_last = window_cycle == window_length - 1;
    if (previous_last) begin
      window_index++;
      window_cycle  = 0;
      window_length = written;
    end else begin
      window_cycle++;
    end
    if (is_write(RegWindow)) window_register = int'(pwdata_i[WINDOW_W-1:0]);
  endtask

  initial clear_all();

  // Sample at the clock edge that ends each cycle, with the inputs as the block took them
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_all();
    end else begin
      observe_commits();
      observe_rename();
      observe_redirects();
      observe_recovery_others();
      observe_decode();
      observe_lsu();
      observe_apb();
      advance_window();
      cycle++;
    end
  end

  // Report how far the inferred state can be trusted
  final begin
    $display("INFO: cover: %0d uop stream resynchronizations, %0d four-destination groups %s",
             resyncs, below_limit, "inferred below the reserve limit");
    $display("INFO: cover: %0d of %0d CYCLE_LO reads differ from the inferred cycle count",
             cycle_mismatches, cycle_reads);
  end

endmodule

// Attach to every rks_top of the coverage build
bind rks_top rks_tb_cov u_tb_cov (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .dec_valid_i       (dec_valid_i),
    .dec_uop_i         (dec_uop_i),
    .redirect_i        (redirect_o),
    .lsu_squash_i      (lsu_squash_o),
    .ld_valid_i        (ld_valid_o),
    .ld_req_i          (ld_req_o),
    .ld_rsp_valid_i    (ld_rsp_valid_i),
    .ld_rsp_i          (ld_rsp_i),
    .ld_fill_pending_i (ld_fill_pending_i),
    .ld_viol_valid_i   (ld_viol_valid_i),
    .st_rsp_valid_i    (st_rsp_valid_i),
    .st_rsp_i          (st_rsp_i),
    .st_release_i      (st_release_o),
    .st_release_ready_i(st_release_ready_i),
    .paddr_i           (paddr_i),
    .psel_i            (psel_i),
    .penable_i         (penable_i),
    .pwrite_i          (pwrite_i),
    .pwdata_i          (pwdata_i),
    .prdata_i          (prdata_o),
    .pready_i          (pready_o),
    .pslverr_i         (pslverr_o),
    .cmt_valid_i       (cmt_valid_o),
    .cmt_i             (cmt_o),
    .rename_trace_i    (rename_trace_o)
);
