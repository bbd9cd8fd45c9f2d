// Rakvere-SMT suspension watch and rename progress check

class rks_tb_watch;
  localparam int RENAME_RING = 2048;
  localparam int MISPREDICT_RING = 32;
  localparam int COINCIDE_FIRST = -2;
  localparam int COINCIDE_LAST = 8;
  localparam int COINCIDE_SPAN = COINCIDE_LAST - COINCIDE_FIRST + 1;

  // The suspension shows from window cycle 5, the pick reads the priority order
  // registered a cycle earlier, and the trace shows a pick two cycles later
  localparam int SUSP_FIRST = 5;
  localparam int PRIO_DELAY = 1;
  localparam int PICK_TO_TRACE = 2;

  rks_tb_cfg        cfg;
  rks_tb_log        log;
  rks_tb_fe         fe;
  rks_tb_scoreboard sb;

  // Rename progress of threads with buffered uops
  longint           progress_gap    [NUM_THREADS];
  longint           progress_max    [NUM_THREADS];

  // Suspensions, in the block's cycle count
  bit               calibrated;
  longint           offset;
  longint           renames         [NUM_THREADS] [    RENAME_RING];
  int               rename_head     [NUM_THREADS];
  longint           mispredicts     [NUM_THREADS] [MISPREDICT_RING];
  int               mispredict_head [NUM_THREADS];
  longint           last_window;
  int               last_tid;
  longint           block_from      [NUM_THREADS];
  longint           block_to        [NUM_THREADS];
  longint           resume_after    [NUM_THREADS];
  longint           suspensions     [NUM_THREADS];
  longint           windows_read;
  longint           windows_missed;
  longint           coincide        [NUM_THREADS] [  COINCIDE_SPAN];
  longint           last_before_max;
  longint           first_after_min;
  longint           first_after_max;
  longint           resumes;

  // FREE samples in the measurement interval
  longint           free_samples;
  longint           free_at_limit;
  longint           free_sum;

  function new(rks_tb_cfg cfg, rks_tb_log log);
    this.cfg = cfg;
    this.log = log;
  endfunction

  function void reset();
    calibrated = 1'b0;
    offset = 0;
    last_window = -1;
    last_tid = -1;
    windows_read = 0;
    windows_missed = 0;
    last_before_max = 64'sh8000_0000_0000_0000;
    first_after_min = 64'sh7fff_ffff_ffff_ffff;
    first_after_max = 64'sh8000_0000_0000_0000;
    resumes = 0;
    free_samples = 0;
    free_at_limit = 0;
    free_sum = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      progress_gap[t] = 0;
      for (int i = 0; i < RENAME_RING; i++) renames[t][i] = 0;
      rename_head[t] = 0;
      for (int i = 0; i < MISPREDICT_RING; i++) mispredicts[t][i] = 0;
      mispredict_head[t] = 0;
      block_from[t] = -1;
      block_to[t] = -2;
      resume_after[t] = -1;
      suspensions[t] = 0;
      for (int k = 0; k < COINCIDE_SPAN; k++) coincide[t][k] = 0;
    end
  endfunction

  // Window 0 is the first after reset, then one per programmed length, which
  // takes effect at the first window boundary
  function longint window_of(longint block);
    if (block < cfg.window_reset) return 0;
    return 1 + (block - cfg.window_reset) / cfg.window;
  endfunction

  function longint window_start(longint window);
    return window == 0 ? 0 : cfg.window_reset + (window - 1) * longint'(cfg.window);
  endfunction

  // Read STATUS once a window, halfway through it
  function bit status_due();
    longint block;
    if (cfg.susp_watch == 0 || !calibrated) return 1'b0;
    block = log.cycle + offset;
    return block >= cfg.window_reset && (block - cfg.window_reset) % cfg.window == cfg.window / 2;
  endfunction

  function void status(longint block, bit [31:0] data);
    longint window;
    longint start;
    bit     valid;
    int     t;
    longint redirect;
    longint distance;
    longint from;
    longint to;
    longint r;

    window = window_of(block);
    if (window < 1) return;
    start = window_start(window);
    valid = data[0];
    t = int'(data[5:4]);
    windows_read++;
    if (last_window >= 0 && window != last_window + 1) begin
      windows_missed += window - last_window - 1;
    end
    if (valid && t < cfg.threads) begin
      if (last_window == window - 1 && last_tid == t) begin
        log.error($sformatf(
                  "thread %0d suspended in two windows in a row (windows starting at block cycles %0d and %0d)",
                  t,
                  window_start(
                      window - 1
                  ),
                  start
                  ));
      end
      suspensions[t]++;

      // Mispredicts of the thread resolved around the boundary that suspends it
      for (int i = 0; i < MISPREDICT_RING; i++) begin
        redirect = mispredicts[t][i];
        if (redirect <= 0) continue;
        distance = redirect - 1 + offset - start;
        if (distance >= COINCIDE_FIRST && distance <= COINCIDE_LAST) begin
          coincide[t][distance-COINCIDE_FIRST]++;
        end
      end

      // Renames of the thread already seen inside its suspension, and the last one before it
      from = start + SUSP_FIRST + PRIO_DELAY + PICK_TO_TRACE;
      to   = start + cfg.window + SUSP_FIRST - 1 + PRIO_DELAY + PICK_TO_TRACE;
      for (int i = 0; i < RENAME_RING; i++) begin
        r = renames[t][i];
        if (r >= from && r <= block) begin
          log.error($sformatf(
                    "thread %0d renamed at block cycle %0d, inside its suspension in the window starting at %0d",
                    t,
                    r,
                    start
                    ));
        end else if (r >= start - 16 && r < from && r - start > last_before_max) begin
          last_before_max = r - start;
        end
      end
      block_from[t] = from;
      block_to[t] = to;
      resume_after[t] = block;
    end
    last_window = window;
    last_tid = valid ? t : -1;
  endfunction

  // A sample is at the reserve limit when no more than every thread's reserve
  // is free, so a thread past its own reserve can take almost nothing
  function void free_sample(longint setup, bit [31:0] count);
    longint stop;
    stop = longint'(cfg.measure_from) + cfg.measure_cycles;
    if (setup < cfg.measure_from || setup >= stop) return;
    free_samples++;
    free_sum += count;
    free_at_limit += longint'(count <= 4 * cfg.threads);
  endfunction

  // Completed APB reads: the cycle counter calibrates the window count, and
  // STATUS shows the suspended thread of the setup cycle
  function void apb_read(bit [11:0] addr, bit [31:0] data, longint setup);
    if (addr == REG_FREE && cfg.free_sample != 0) begin
      free_sample(setup, data & 32'hffff);
      return;
    end
    if (cfg.susp_watch == 0) return;
    if (addr == REG_CYCLE_LO && !calibrated) begin
      offset = longint'(data) - setup;
      calibrated = 1'b1;
      $display("INFO: suspension watch: block cycle = model cycle %s%0d", either(offset >= 0, "+",
                                                                                 ""), offset);
    end else if (addr == REG_STATUS) begin
      if (!calibrated) begin
        log.error("STATUS read before the cycle counter was read");
        return;
      end
      status(setup + offset, data);
    end
  endfunction

  function void rename(bit valid, int tid, int count);
    bit     renamed;
    int     buffered;
    longint block;
    longint distance;

    // Rename gap of every thread with uops in the rename buffer
    renamed = valid && count > 0;
    for (int t = 0; t < cfg.threads; t++) begin
      buffered = cfg.rb_depth - fe.credits[t];
      if (renamed && tid == t) begin
        progress_gap[t] = 0;
      end else if (fe.used[t] && buffered > 0) begin
        progress_gap[t]++;
      end else begin
        progress_gap[t] = 0;
      end
      if (progress_gap[t] > progress_max[t]) progress_max[t] = progress_gap[t];
      if (cfg.progress_bound > 0 && progress_gap[t] == cfg.progress_bound + 1) begin
        log.error(
            $sformatf(
            "thread %0d had uops buffered for %0d cycles without a rename", t, cfg.progress_bound));
      end
    end
    if (!renamed || cfg.susp_watch == 0 || !calibrated || tid >= cfg.threads) return;

    // No rename inside a suspension; measure the first one after it
    block = log.cycle + offset;
    renames[tid][rename_head[tid]] = block;
    rename_head[tid] = (rename_head[tid] + 1) % RENAME_RING;
    if (block >= block_from[tid] && block <= block_to[tid]) begin
      log.error($sformatf(
                "thread %0d renamed at block cycle %0d, inside its suspension %0d to %0d",
                tid,
                block,
                block_from[tid],
                block_to[tid]
                ));
    end
    if (resume_after[tid] >= 0 && block > block_to[tid]) begin
      distance = block - (block_to[tid] - (SUSP_FIRST - 1 + PRIO_DELAY + PICK_TO_TRACE));
      first_after_min = distance < first_after_min ? distance : first_after_min;
      first_after_max = distance > first_after_max ? distance : first_after_max;
      resumes++;
      resume_after[tid] = -1;
    end
  endfunction

  function void redirect(int t, redirect_cause_e cause);
    progress_gap[t] = 0;
    if (cause == RDR_MISPREDICT) begin
      mispredicts[t][mispredict_head[t]] = log.cycle;
      mispredict_head[t] = (mispredict_head[t] + 1) % MISPREDICT_RING;
    end
  endfunction

  function int coincidences(int distance);
    int n = 0;
    if (distance < COINCIDE_FIRST || distance > COINCIDE_LAST) return 0;
    for (int t = 0; t < cfg.threads; t++) n += int'(coincide[t][distance-COINCIDE_FIRST]);
    return n;
  endfunction

  function int suspension_count();
    longint n = 0;
    for (int t = 0; t < cfg.threads; t++) n += suspensions[t];
    return int'(n);
  endfunction

  function void report();
    longint stop;
    string  text;
    longint n;
    if (cfg.measure_cycles > 0) begin
      stop = longint'(cfg.measure_from) + cfg.measure_cycles;
      for (int t = 0; t < cfg.threads; t++) begin
        if (!sb.used[t]) continue;
        $display("INFO: measure: thread %0d: %0d commits in %0d cycles from cycle %0d", t,
                 sb.measure_commits[t], cfg.measure_cycles, cfg.measure_from);
        if (sb.done[t] && sb.done_cycle[t] < stop) begin
          log.error($sformatf(
                    "thread %0d ended at cycle %0d, before the measurement ended at %0d",
                    t,
                    sb.done_cycle[t],
                    stop
                    ));
        end
      end
      if (log.cycle < stop) begin
        log.error($sformatf("the run ended at cycle %0d, before the measurement ended", log.cycle));
      end
    end
    if (cfg.free_sample != 0) begin
      if (free_samples == 0) begin
        log.error("no FREE read completed in the measurement interval");
      end else begin
        $display(
            "INFO: measure: free list at the reserve limit (at most %0d free) in %0d of %0d samples, %.1f%%, mean %.1f free",
            4 * cfg.threads, free_at_limit, free_samples,
            100.0 * real'(free_at_limit) / real'(free_samples),
            real'(free_sum) / real'(free_samples));
      end
    end
    if (cfg.progress_bound > 0) begin
      text = "INFO: progress: longest run of cycles with uops buffered and no rename:";
      for (int t = 0; t < cfg.threads; t++) begin
        if (sb.used[t]) text = {text, $sformatf(" thread %0d %0d", t, progress_max[t])};
      end
      $display("%s, bound %0d", text, cfg.progress_bound);
    end
    if (cfg.susp_watch == 0) return;
    if (!calibrated || windows_read == 0) begin
      log.error("suspension watch: no cycle counter or STATUS read completed");
      return;
    end
    text = $sformatf(
        "INFO: suspension: %0d windows read, %0d missed, suspensions per thread",
        windows_read,
        windows_missed
    );
    for (int t = 0; t < cfg.threads; t++) text = {text, $sformatf(" %0d", suspensions[t])};
    $display("%s", text);
    if (last_before_max != 64'sh8000_0000_0000_0000) begin
      $display("INFO: suspension: last rename before a suspension at window cycle %0d",
               last_before_max);
    end
    if (resumes != 0) begin
      $display(
          "INFO: suspension: first rename after a suspension at window cycle %0d to %0d of the next window (%0d resumes)",
          first_after_min, first_after_max, resumes);
    end
    text = "INFO: coincidence: mispredicts of the suspended thread resolved in window cycle N of the window that suspends it:";
    for (int k = 0; k < COINCIDE_SPAN; k++) begin
      n = 0;
      for (int t = 0; t < cfg.threads; t++) n += coincide[t][k];
      text = {text, $sformatf(" %0d:%0d", k + COINCIDE_FIRST, n)};
    end
    $display("%s", text);
  endfunction
endclass
