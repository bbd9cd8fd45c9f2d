// Rakvere-SMT recovery statistics

class rks_tb_stats;
  rks_tb_cfg         cfg;
  rks_tb_log         log;
  rks_tb_fe          fe;
  rks_tb_flow        flow;

  // Recovery under way, per thread
  longint            redirect_cycle     [NUM_THREADS];
  bit                redirect_pending   [NUM_THREADS];
  bit                presented_on_time  [NUM_THREADS];
  bit         [63:0] redirect_pc        [NUM_THREADS];
  int                buffered_prev      [NUM_THREADS];
  int                credit_now         [NUM_THREADS];
  longint            flushed_at         [NUM_THREADS];
  bit         [63:0] walk_targets       [NUM_THREADS] [$];

  // Figures over the whole run, kept across a reset
  longint            mispredicts;
  longint            latency_hist       [         16];
  int                latency_hist_over;
  longint            recoveries_fe_late;
  longint            waiting_cycles     [          2];
  longint            idle_cycles        [          2];
  longint            idle_by_offset     [          8];
  longint            redirects_by_cause [          8];
  longint            walks;

  function new(rks_tb_cfg cfg, rks_tb_log log);
    this.cfg = cfg;
    this.log = log;
  endfunction

  function void reset();
    for (int t = 0; t < NUM_THREADS; t++) begin
      redirect_cycle[t] = t < cfg.threads ? -1 : 0;
      redirect_pending[t] = 1'b0;
      presented_on_time[t] = 1'b0;
      redirect_pc[t] = '0;
      buffered_prev[t] = 0;
      credit_now[t] = 0;
      flushed_at[t] = -1;
      walk_targets[t].delete();
    end
  endfunction

  // A mispredicted uop presented without ckpt_req (a JAL) can only recover by a
  // ROB walk. Its target is kept until the thread's next redirect, which flushes
  // it unless the redirect is its own.
  function void present(int t, dec_uop_t u, bit injected, bit [63:0] target);
    if (injected && !u.ckpt_req) walk_targets[t].push_back(target);
  endfunction

  function void credit(int t, int returned);
    credit_now[t] = returned;
  endfunction

  function void redirect(int t, bit [63:0] pc, redirect_cause_e cause);
    redirects_by_cause[int'(cause)]++;
    flushed_at[t] = log.cycle;
    if (cause == RDR_MISPREDICT) begin
      foreach (walk_targets[t][i]) begin
        if (walk_targets[t][i] == pc) begin
          walks++;
          break;
        end
      end
    end
    walk_targets[t].delete();
    if (cause == RDR_MISPREDICT) begin
      mispredicts++;
      redirect_cycle[t] = log.cycle;
      redirect_pending[t] = 1'b1;
      presented_on_time[t] = 1'b0;
      redirect_pc[t] = pc;
    end
  endfunction

  // A group shown on the rename trace in cycle c was renamed in c - 1, and the
  // redirect of a mispredict resolved in R is seen in R + 1, so the latency
  // from resolution to the rename is c minus the redirect cycle
  function void rename_latency(bit valid, int tid, int count);
    int latency;
    for (int t = 0; t < cfg.threads; t++) begin
      if (redirect_pending[t] && log.cycle > redirect_cycle[t] && valid && tid == t &&
          count > 0) begin
        latency = int'(log.cycle - redirect_cycle[t]);
        if (cfg.loss_check != 0) begin
          flow.close(t, flow.judge[t] && flow.exact[t] && presented_on_time[t]);
        end
        if (presented_on_time[t]) begin
          if (latency > 4 && latency_hist_over++ < 5) begin
            $display(
                "INFO: cycle %0d: thread %0d renamed its correct path %0d cycles after the mispredict resolved (redirect to 0x%0h)",
                log.cycle, t, latency, redirect_pc[t]);
          end
          if (latency <= 4 || !flow.defer_register_check(t, latency)) count_latency(latency);
        end else begin
          recoveries_fe_late++;
        end
        redirect_pending[t] = 1'b0;
      end
    end
  endfunction

  // Count RN0 cycles without a pick while a thread other than the recovering
  // one had uops in its rename buffer, in the RN0 cycles R + 1 to R + 3 of a
  // mispredict resolved in R and outside them. The credits of this cycle show
  // the pick of the previous cycle, except for a thread flushed in that cycle.
  // Admissibility is not modelled here, so a count is not yet a lost cycle.
  function void rename_idle();
    longint rn0;
    bit     picked;
    int     rec_tid;
    int     rec_offset;
    bit     waiting;
    int     window;
    rn0 = log.cycle - 1;
    picked = 1'b0;
    rec_tid = -1;
    rec_offset = 0;
    waiting = 1'b0;
    for (int t = 0; t < cfg.threads; t++) begin
      if (credit_now[t] > 0 && flushed_at[t] != rn0) picked = 1'b1;
      if (redirect_cycle[t] >= 0 && rn0 >= redirect_cycle[t] && rn0 < redirect_cycle[t] + 3) begin
        rec_tid = t;
        rec_offset = int'(rn0 - redirect_cycle[t] + 1);
      end
    end
    for (int t = 0; t < cfg.threads; t++) begin
      if (t != rec_tid && fe.used[t] && buffered_prev[t] > 0) waiting = 1'b1;
    end
    if (waiting && rn0 >= 0) begin
      window = rec_tid >= 0 ? 1 : 0;
      waiting_cycles[window]++;
      idle_cycles[window] += longint'(!picked);
      if (window != 0 && !picked) idle_by_offset[rec_offset]++;
    end
    for (int t = 0; t < cfg.threads; t++) buffered_prev[t] = cfg.rb_depth - fe.credits[t];
  endfunction

  function void count_latency(int latency);
    latency_hist[latency<15?latency : 15]++;
  endfunction

  function int recoveries_over(int limit);
    int over = 0;
    for (int i = limit + 1; i < 16; i++) over += int'(latency_hist[i]);
    return over;
  endfunction

  function void report();
    $display("INFO: redirects: mispredict %0d, trap %0d, return %0d, fence.i %0d, refetch %0d",
             redirects_by_cause[RDR_MISPREDICT], redirects_by_cause[RDR_TRAP],
             redirects_by_cause[RDR_TRAP_RET], redirects_by_cause[RDR_FENCE_I],
             redirects_by_cause[RDR_REFETCH]);
    $display("INFO: walks: %0d mispredicts of uops presented without a checkpoint request", walks);
  endfunction

  function void report_recovery();
    string  text;
    longint on_target;
    longint measured;
    if (mispredicts == 0) return;
    flow.flush_register_checks();
    on_target = 0;
    measured = 0;
    text = "INFO: mispredict recovery, resolution to first correct-path rename:";
    for (int i = 0; i < 16; i++) begin
      if (latency_hist[i] != 0) begin
        text = {
          text, $sformatf(" %0d%s cycles x%0d", i, either(i == 15, "+", ""), latency_hist[i])
        };
      end
      measured += latency_hist[i];
      on_target += i <= 4 ? latency_hist[i] : 0;
    end
    $display("%s", text);
    $display(
        "INFO: %0d of %0d recoveries within 4 cycles, %0d not measured because the front end had no uop or credit in the cycle after the redirect",
        on_target, measured, recoveries_fe_late);
    $display(
        "INFO: RN0 cycles without a pick while another thread had uops buffered: %.1f%% of %0d in the cycles R + 1 to R + 3, %.1f%% of %0d otherwise",
        waiting_cycles[1] != 0 ? 100.0 * real'(idle_cycles[1]) / real'(waiting_cycles[1]) : 0.0,
        waiting_cycles[1],
        waiting_cycles[0] != 0 ? 100.0 * real'(idle_cycles[0]) / real'(waiting_cycles[0]) : 0.0,
        waiting_cycles[0]);
    text = "INFO: of those without a pick in the cycles R + 1 to R + 3, by RN0 cycle after the resolution R:";
    for (int i = 1; i < 8; i++) begin
      if (idle_by_offset[i] != 0) text = {text, $sformatf(" R + %0d x%0d", i, idle_by_offset[i])};
    end
    $display("%s", text);
  endfunction
endclass
