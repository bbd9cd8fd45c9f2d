// Rakvere-SMT top-level test classes

// Run every thread's program to its end with every check on
class rks_tb_test;
  rks_tb_env env;
  string name;
  int watchdog;
  longint max_cycles;
  longint idle_cycles;
  bit finished;
  bit timed_out;
  bit failed;
  int free_every;
  int min_walks;

  // Plusargs that only some test classes read
  static
  string
  test_knobs[$] = '{
      "target_ipc",
      "thread_en",
      "thread_en_addr",
      "reset_at",
      "apb_after_reset",
      "park_at",
      "unpark_at",
      "park_mask",
      "target_recovery",
      "icount_off",
      "ctrl_addr",
      "ctrl_value",
      "ctrl",
      "window",
      "th_o",
      "th_ih",
      "susp_watch",
      "min_coincidences",
      "progress_check",
      "poll",
      "poll_every",
      "free_sample",
      "loss_check",
      "min_recoveries",
      "two_pending",
      "min_pending",
      "min_late_older",
      "aside_no_register",
      "fp_chain_extra",
      "fp_chain_extra_three",
      "min_pairs",
      "min_starved_mispredicts",
      "min_reserve_full",
      "wait_thread",
      "wait_bound",
      "min_four_lent",
      "load_wait_bound",
      "min_pending_waiting",
      "grow_rounds",
      "min_growths"
  };

  function new(rks_tb_env env);
    this.env = env;
  endfunction

  virtual function string kind();
    return "run";
  endfunction

  virtual function bit reads(string knob);
    return 1'b0;
  endfunction

  // Read the test's own plusargs and queue the transfers of the first cycles
  virtual function void configure();
  endfunction

  // Actions at the start of a cycle, before the models run it
  virtual function void at_cycle();
  endfunction

  // Targets judged after the report
  virtual function void judge();
  endfunction

  function int plusarg_int(string knob, int value);
    int read;
    if ($value$plusargs({knob, "=%d"}, read)) return read;
    return value;
  endfunction

  // Read FREE at a fixed interval for the share of samples at the reserve limit
  function void configure_free_sample();
    free_every = plusarg_int("free_sample", 0);
    env.cfg.free_sample = free_every > 0;
    env.apb.free_quiet = free_every > 0;
  endfunction

  function void sample_free();
    if (free_every > 0 && env.cycle > 0 && env.cycle % free_every == 0) env.apb.read(REG_FREE);
  endfunction

  function int plusarg_hex(string knob, int value);
    int read;
    if ($value$plusargs({knob, "=%h"}, read)) return read;
    return value;
  endfunction

  // Write the queue caps named by +queue_capQ, or drawn from 1 to +queue_cap_max
  // from the seed for the other queues. The draw has its own stream, so the
  // models see the same stimulus with and without it.
  function void configure_caps();
    rks_tb_rng draw;
    int        most;
    int        cap;
    bit        changed;
    string     text;
    draw = new();
    draw.start(env.cfg.seed);
    most = plusarg_int("queue_cap_max", 0);
    changed = 1'b0;
    text = "INFO: queue caps written:";
    for (int q = 0; q < NUM_IQ; q++) begin
      cap = plusarg_int($sformatf("queue_cap%0d", q), -1);
      if (cap < 0 && most > 0) cap = 1 + int'(draw.below(most));
      if (cap < 0) continue;
      env.apb.write(REG_QUEUE_CAP + 12'(4 * q), 32'(cap));
      text = {text, $sformatf(" QUEUE_CAP%0d %0d", q, cap)};
      changed = 1'b1;
    end
    if (!changed) return;
    $display("%s", text);

    // Stop a check that assumes the reset cap of every queue
    if (env.cfg.loss_check != 0) begin
      $display("ERROR: +loss_check judges rooms with the reset queue cap");
      failed = 1'b1;
    end
  endfunction

  // Fail on a plusarg that this test class would silently ignore
  function void check_knobs();
    foreach (test_knobs[i]) begin
      if (!reads(test_knobs[i]) && $test$plusargs({test_knobs[i], "="})) begin
        $display("ERROR: test class %s does not read +%s", kind(), test_knobs[i]);
        failed = 1'b1;
      end
    end
  endfunction

  task run();
    env.cfg.read_plusargs();
    if (!$value$plusargs("test=%s", name)) name = "unnamed";
    watchdog = plusarg_int("watchdog", 20000);
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    min_walks = plusarg_int("min_walks", 0);
    check_knobs();
    $display("INFO: test %s, %0d threads, %s build, %s test", name, NUM_THREADS, either(
             HAS_FP, "full", "management"), kind());

    // Reset from random state, then run until every program ended
    env.start();
    configure();
    configure_caps();
    forever begin
      // Skip a falling edge at time 0, which the random initial value of the
      // clock can make, so that the first reset cycle follows a rising edge
      @(env.sys.cb);
      if ($time == 0) continue;
      at_cycle();
      check_progress();
      if (finished) break;
      env.step();
    end

    // Report, then judge the targets that the test names
    if (finished && !timed_out && env.errors() <= MAX_ERRORS && !env.apb.final_free_done) begin
      env.log.error("the FREE read after the end of every program did not complete");
    end
    env.report();
    if (env.cap.finish()) failed = 1'b1;
    judge();
    if (min_walks > 0) begin
      $display("INFO: target: %0d walks, required at least %0d", env.stats.walks, min_walks);
      if (env.stats.walks < min_walks) begin
        $display("ERROR: too few mispredicts recovered by a walk");
        failed = 1'b1;
      end
    end
    if (env.stats.redirects_by_cause[RDR_REFETCH] == 0 && env.lsu.violations > 0) begin
      $display("ERROR: %0d memory-order violations raised and no refetch redirect seen",
               env.lsu.violations);
      failed = 1'b1;
    end
    if (env.errors() != 0 || timed_out || env.port_errors + env.apb.errors != 0 || failed) begin
      $display("FAIL: %s (%0d errors)", name, env.errors() + env.port_errors + env.apb.errors);
    end else begin
      $display("PASS: %s", name);
    end
    $finish;
  endtask

  // Watchdog on commits, the end of the run and the STATUS reads of the watch
  function void check_progress();
    if (env.watch.status_due()) env.apb.read(REG_STATUS);
    if (env.cycle > 0 && env.cycle % 20000 == 0) begin
      $display("INFO: cycle %0d, %0d cycles since the last commit", env.cycle, env.since_commit());
    end
    if (env.done()) begin
      idle_cycles++;
      if (idle_cycles == 100) begin
        env.apb.final_free = 1'b1;
        env.apb.read(REG_FREE);
      end
      if (idle_cycles > 200) finished = 1'b1;
    end
    if (env.reset_cycles == 0 && env.since_commit() > watchdog && !env.done()) begin
      $display("ERROR: cycle %0d: no commit for %0d cycles", env.cycle, watchdog);
      timed_out = 1'b1;
      finished  = 1'b1;
    end
    if (env.cycle >= max_cycles) begin
      $display("ERROR: cycle %0d: cycle limit reached", env.cycle);
      timed_out = 1'b1;
      finished  = 1'b1;
    end
    if (env.errors() > MAX_ERRORS) finished = 1'b1;
  endfunction
endclass

// Single-thread throughput against a target, with the other threads enabled
// or disabled from the first cycle
class rks_tb_test_throughput extends rks_tb_test;
  real target_ipc;

  function new(rks_tb_env env);
    super.new(env);
  endfunction

  virtual function string kind();
    return "throughput";
  endfunction

  virtual function bit reads(string knob);
    return knob inside {"target_ipc", "thread_en", "thread_en_addr"};
  endfunction

  // Hold the front end until the drain that THREAD_EN starts has ended
  virtual function void configure();
    int thread_en;
    if (!$value$plusargs("target_ipc=%f", target_ipc)) target_ipc = 0.0;
    thread_en = plusarg_hex("thread_en", -1);
    if (thread_en >= 0) begin
      env.cfg.fe_start = 8;
      env.apb.write(12'(plusarg_hex("thread_en_addr", REG_THREAD_EN)), 32'(thread_en));
    end
  endfunction

  virtual function void judge();
    real ipc;
    if (target_ipc <= 0.0) return;
    ipc = env.sb.ipc(0);
    $display("INFO: target: thread 0 at %.3f commits a cycle, target %.2f", ipc, target_ipc);
    if (ipc < target_ipc) begin
      $display("ERROR: throughput target missed");
      failed = 1'b1;
    end
  endfunction
endclass

// Reset in mid-traffic, with an APB read in the first cycle after each reset
class rks_tb_test_reset extends rks_tb_test;
  longint reset_at;
  int     apb_after_reset;

  function new(rks_tb_env env);
    super.new(env);
  endfunction

  virtual function string kind();
    return "reset";
  endfunction

  virtual function bit reads(string knob);
    return knob inside {"reset_at", "apb_after_reset"};
  endfunction

  virtual function void configure();
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    apb_after_reset = plusarg_hex("apb_after_reset", -1);
    if (apb_after_reset >= 0) env.apb.read(12'(apb_after_reset));
  endfunction

  virtual function void at_cycle();
    if (env.cycle == reset_at) begin
      $display("INFO: cycle %0d: reset in mid-traffic", env.cycle);
      env.reset_now();
      reset_at = -1;
      if (apb_after_reset >= 0) env.apb.read(12'(apb_after_reset));
    end
  endfunction
endclass

// Threads parked through THREAD_EN and enabled again
class rks_tb_test_park extends rks_tb_test;
  longint park_at;
  longint unpark_at;
  int     park_mask;
  int     park_addr;

  function new(rks_tb_env env);
    super.new(env);
  endfunction

  virtual function string kind();
    return "park";
  endfunction

  virtual function bit reads(string knob);
    return knob inside {"park_at", "unpark_at", "park_mask", "thread_en_addr"};
  endfunction

  // Park the even threads unless told otherwise
  virtual function void configure();
    int even = 0;
    if (!$value$plusargs("park_at=%d", park_at)) park_at = -1;
    if (!$value$plusargs("unpark_at=%d", unpark_at)) unpark_at = -1;
    for (int t = 0; t < NUM_THREADS; t += 2) even |= 1 << t;
    park_mask = plusarg_hex("park_mask", even);
    park_addr = plusarg_hex("thread_en_addr", REG_THREAD_EN);
  endfunction

  virtual function void at_cycle();
    if (park_at >= 0 && env.cycle == park_at) env.apb.write(12'(park_addr), 32'(park_mask));
    if (unpark_at >= 0 && env.cycle == unpark_at) begin
      env.apb.write(12'(park_addr), 32'((1 << NUM_THREADS) - 1));
    end
  endfunction
endclass

// The active set grown from thread 0 alone to every thread, and thread 0 parked
// back to alone, in rounds. Each growth is written once thread 0 has renamed
// alone after the last park and its rename buffer is full, a few cycles later
// each round, so that different uops of its loop wait at the head.
class rks_tb_test_grow extends rks_tb_test;
  localparam int GROWN_CYCLES = 150;
  localparam int SETTLE_STEP = 7;
  localparam int SETTLE_SPAN = 41;

  int     grow_rounds;
  int     min_growths;
  int     grown;
  bit     all_on;
  longint next_at;

  function new(rks_tb_env env);
    super.new(env);
  endfunction

  virtual function string kind();
    return "grow";
  endfunction

  virtual function bit reads(string knob);
    return knob inside {"grow_rounds", "min_growths"};
  endfunction

  // Run thread 0 alone from the start, with the front end held until the write
  // and the caps have taken effect
  virtual function void configure();
    grow_rounds = plusarg_int("grow_rounds", 4);
    min_growths = plusarg_int("min_growths", grow_rounds);
    env.cfg.fe_start = 24;
    env.apb.write(REG_THREAD_EN, 32'h1);
    next_at = -1;
  endfunction

  // The last THREAD_EN write has taken effect once thread 0 renamed after it
  function bit settled();
    longint a;
    a = env.cap.thread_en_access();
    return a >= 0 && env.cap.last_group[0] > a + 3;
  endfunction

  virtual function void at_cycle();
    longint now;
    if (env.reset_cycles > 0 || grown >= grow_rounds && all_on) return;
    now = env.log.cycle;
    if (env.apb.busy || env.apb.queue.size() > 0 || !settled()) return;

    // Wait a few cycles into each phase, then write the next mask
    if (next_at < 0) begin
      next_at = now + (all_on ? GROWN_CYCLES : (SETTLE_STEP * grown) % SETTLE_SPAN);
      return;
    end
    if (now < next_at || !all_on && env.fe.credits[0] != 0) return;
    all_on = !all_on;
    grown += int'(all_on);
    next_at = -1;
    $display("INFO: cycle %0d: round %0d: THREAD_EN 0x%0h written", now, grown,
             all_on ? (1 << NUM_THREADS) - 1 : 1);
    env.apb.write(REG_THREAD_EN, all_on ? 32'((1 << NUM_THREADS) - 1) : 32'h1);
  endfunction

  virtual function void judge();
    $display(
        "INFO: target: %0d first groups after a growth judged within or over the cap, required at least %0d",
        env.cap.growths_exact + env.cap.growths_over, min_growths);
    if (env.cap.growths_exact + env.cap.growths_over < min_growths) begin
      $display(
          "ERROR: too few growths of the active set judged, so the test did not reach its state");
      failed = 1'b1;
    end
  endfunction
endclass

// Mispredict recovery: latency to the first correct-path rename and the
// rename cycles other threads lose meanwhile
class rks_tb_test_recovery extends rks_tb_test;
  int target_recovery;
  int min_starved_mispredicts;

  function new(rks_tb_env env);
    super.new(env);
  endfunction

  virtual function string kind();
    return "recovery";
  endfunction

  virtual function bit reads(string knob);
    return knob inside {"target_recovery", "icount_off", "ctrl_addr", "ctrl_value", "loss_check",
                        "min_recoveries", "free_sample", "two_pending", "min_pending",
                        "min_late_older", "aside_no_register", "min_starved_mispredicts"};
  endfunction

  // Write 0 to CTRL in the first cycle to switch ICOUNT off when asked
  virtual function void configure();
    target_recovery = plusarg_int("target_recovery", -1);
    min_starved_mispredicts = plusarg_int("min_starved_mispredicts", -1);
    configure_free_sample();
    if (plusarg_int("icount_off", 0) != 0) begin
      env.apb.write(12'(plusarg_hex("ctrl_addr", REG_CTRL)), 32'(plusarg_hex("ctrl_value", 0)));
    end
  endfunction

  virtual function void at_cycle();
    sample_free();
  endfunction

  virtual function void judge();
    int over;
    if (target_recovery >= 0) begin
      over = env.stats.recoveries_over(target_recovery);
      if (over > 0) begin
        $display("ERROR: %0d mispredict recoveries took more than %0d cycles", over,
                 target_recovery);
        failed = 1'b1;
      end
    end
    if (env.flow.failed()) begin
      $display("ERROR: rename cycles lost or undecided during recoveries");
      failed = 1'b1;
    end

    if (env.cfg.loss_check != 0) begin
      $display("INFO: %0d squash cycles in which the squashed thread's RN1 group held registers",
               unit_squash_rn1_regs);
    end

    // Check that the state under test was reached, from rks_alloc's count
    if (min_starved_mispredicts >= 0) begin
      $display(
          "INFO: target: %0d mispredicts resolved by a starved thread in the cycle of its demotion, required at least %0d",
          unit_starved_mispredicts, min_starved_mispredicts);
      if (unit_starved_mispredicts < min_starved_mispredicts) begin
        $display(
            "ERROR: too few mispredicts of a starved thread, so the test did not reach its state");
        failed = 1'b1;
      end
    end
  endfunction
endclass

// Policy registers written in the first window, suspensions followed through
// STATUS, per-thread commits in a measurement interval and FREE samples
class rks_tb_test_policy extends rks_tb_test;
  int min_coincidences;
  int min_reserve_full;
  int poll_addr;
  int poll_every;

  function new(rks_tb_env env);
    super.new(env);
  endfunction

  virtual function string kind();
    return "policy";
  endfunction

  virtual function bit reads(string knob);
    return knob inside {"ctrl", "window", "th_o", "th_ih", "susp_watch", "min_coincidences",
                        "progress_check", "poll", "poll_every", "free_sample",
                        "min_reserve_full"};
  endfunction

  virtual function void configure();
    int window;
    int th_o;
    int th_ih;
    int ctrl;
    window = plusarg_int("window", -1);
    th_o = plusarg_int("th_o", -1);
    th_ih = plusarg_int("th_ih", -1);
    ctrl = plusarg_int("ctrl", -1);
    min_coincidences = plusarg_int("min_coincidences", -1);
    min_reserve_full = plusarg_int("min_reserve_full", -1);
    poll_addr = plusarg_hex("poll", -1);
    poll_every = plusarg_int("poll_every", 1024);
    configure_free_sample();
    env.cfg.window = window > 0 ? window : WINDOW_RESET;
    env.cfg.susp_watch = plusarg_int("susp_watch", 0);
    env.cfg.progress_bound = plusarg_int("progress_check", 0) != 0 ? WINDOW_MAX + PROGRESS_BOUND :
        0;
    env.apb.status_quiet = env.cfg.susp_watch != 0;

    // Calibrate the window count, then set the policy registers in the first window
    if (env.cfg.susp_watch != 0) env.apb.read(REG_CYCLE_LO);
    if (window > 0) env.apb.write(REG_WINDOW, 32'(window));
    if (th_o >= 0) env.apb.write(REG_TH_O, 32'(th_o));
    if (th_ih >= 0) env.apb.write(REG_TH_IH, 32'(th_ih));
    if (ctrl >= 0) env.apb.write(REG_CTRL, 32'(ctrl));
  endfunction

  virtual function void at_cycle();
    if (poll_addr >= 0 && env.cycle > 0 && env.cycle % poll_every == 0)
      env.apb.read(12'(poll_addr));
    sample_free();
  endfunction

  virtual function void judge();
    int last_before;
    int decision;
    int first;

    // Check that the state under test was reached, from rks_disp's count
    if (min_reserve_full >= 0) begin
      $display(
          "INFO: target: %0d cycles with a raised queue reserve and its queue full, required at least %0d",
          unit_reserve_full_cycles, min_reserve_full);
      if (unit_reserve_full_cycles < min_reserve_full) begin
        $display(
            "ERROR: too few cycles with a raised reserve meeting a full queue, so the test did not reach its state");
        failed = 1'b1;
      end
    end
    if (min_coincidences < 0) return;
    last_before = env.watch.coincidences(-1);
    decision = env.watch.coincidences(4);
    first = env.watch.coincidences(5);
    $display(
        "INFO: target: %0d suspensions, mispredicts of the suspended thread resolved at the window boundary that suspends it:",
        env.watch.suspension_count());
    $display(
        "INFO: target: %0d in the last cycle before, %0d in the decision cycle, %0d in the first suspended cycle, required at least %0d",
        last_before, decision, first, min_coincidences);
    if (last_before < min_coincidences || decision < min_coincidences || first < min_coincidences) begin
      $display("ERROR: too few coincidences of mispredict, window boundary and suspension");
      failed = 1'b1;
    end
  endfunction
endclass

`ifdef RKS_FP
// Cycles from an FP request to the request of the uop that depends on it, by
// the producer's kind and the consumer's FP source count, against the select
// distance the test is given
class rks_tb_test_fp_chain extends rks_tb_test;
  int extra[rks_tb_fp::CHAIN_CONSUMERS];
  int min_pairs;

  function new(rks_tb_env env);
    super.new(env);
  endfunction

  virtual function string kind();
    return "fp_chain";
  endfunction

  virtual function bit reads(string knob);
    return knob inside {"fp_chain_extra", "fp_chain_extra_three", "min_pairs"};
  endfunction

  virtual function void configure();
    extra[rks_tb_fp::CHAIN_TWO_SOURCES] = plusarg_int("fp_chain_extra", -1);
    extra[rks_tb_fp::CHAIN_THREE_SOURCES] = plusarg_int("fp_chain_extra_three", -1);
    min_pairs = plusarg_int("min_pairs", 1);
    if (extra[rks_tb_fp::CHAIN_TWO_SOURCES] < 0 || extra[rks_tb_fp::CHAIN_THREE_SOURCES] < 0) begin
      $display("ERROR: no +fp_chain_extra or +fp_chain_extra_three given");
      failed = 1'b1;
    end
  endfunction

  static function string producer_name(int producer);
    case (producer)
      rks_tb_fp::CHAIN_FP0: return "FP0";
      rks_tb_fp::CHAIN_FP1: return "FP1 two-cycle";
      default: return "FP1 divide";
    endcase
  endfunction

  // Pairs on one port must reach the minimum: FP0 and FP1 consumers with two FP
  // sources, fused multiply-adds after FP0 and divides after divides
  static function bit required(int producer, int consumer);
    return consumer == rks_tb_fp::CHAIN_TWO_SOURCES || producer == rks_tb_fp::CHAIN_FP0;
  endfunction

  // Both requests follow their selects by the same three cycles, so the request
  // distance of a dependent pair is its select distance
  virtual function void judge();
    int     latency;
    int     expected;
    longint pairs;
    longint on_figure;
    string  text;
    for (int p = 0; p < rks_tb_fp::CHAIN_PRODUCERS; p++) begin
      for (int c = 0; c < rks_tb_fp::CHAIN_CONSUMERS; c++) begin
        latency = rks_tb_fp::producer_latency(p);
        expected = latency + extra[c];
        pairs = 0;
        on_figure = 0;
        text = $sformatf(
            "INFO: measure: %s producers (latency %0d), consumers with %s FP sources: request-to-request distance:",
            producer_name(
                p
            ),
            latency,
            either(
                c == rks_tb_fp::CHAIN_THREE_SOURCES, "three", "at most two"
            )
        );
        for (int d = 0; d < rks_tb_fp::FP_DISTANCE; d++) begin
          if (env.fp.chain_distance[p][c][d] == 0) continue;
          pairs += env.fp.chain_distance[p][c][d];
          if (d == expected) on_figure += env.fp.chain_distance[p][c][d];
          text = {
            text,
            $sformatf(
                " %0d%s x%0d",
                d,
                either(
                    d == rks_tb_fp::FP_DISTANCE - 1, "+", ""
                ),
                env.fp.chain_distance[p][c][d]
            )
          };
        end
        if (pairs == 0 && !required(p, c)) continue;
        $display("%s", text);
        $display(
            "INFO: target: %s producers, %s FP sources: %0d of %0d dependent pairs at %0d cycles (latency %0d plus %0d), required all%s",
            producer_name(p), either(c == rks_tb_fp::CHAIN_THREE_SOURCES, "three", "at most two"),
            on_figure, pairs, expected, latency, extra[c], required(p, c) ? $sformatf
            (" and at least %0d", min_pairs) : "");
        if (required(p, c) && pairs < min_pairs) begin
          $display("ERROR: %s producers: %0d dependent pairs measured, fewer than %0d",
                   producer_name(p), pairs, min_pairs);
          failed = 1'b1;
        end else if (on_figure != pairs) begin
          $display("ERROR: %s producers: %0d dependent pairs not at %0d cycles", producer_name(p),
                   pairs - on_figure, expected);
          failed = 1'b1;
        end
      end
    end
  endfunction
endclass
`endif

`ifdef RKS_FP
// Cycles in which the load, store and FP1 ports issue together with four integer
// sources among them, each source confirmed at its uop's commit from the program
class rks_tb_test_loans extends rks_tb_test;
  localparam int PORTS = 3;
  localparam int ROLES = 4;
  localparam int ROLE_LOAD = 0;
  localparam int ROLE_ADDRESS = 1;
  localparam int ROLE_DATA = 2;
  localparam int ROLE_FP = 3;

  int     min_four_lent;
  longint together;
  longint four_lent;
  longint unconfirmed;
  int     source_count  [          $];
  int     confirmed     [          $];
  int     waiting       [NUM_THREADS] [ROB_SIZE][$];

  function new(rks_tb_env env);
    super.new(env);
  endfunction

  virtual function string kind();
    return "loans";
  endfunction

  virtual function bit reads(string knob);
    return knob == "min_four_lent";
  endfunction

  virtual function void configure();
    min_four_lent = plusarg_int("min_four_lent", -1);
    if (min_four_lent < 0) begin
      $display("ERROR: the loans test needs +min_four_lent");
      failed = 1'b1;
    end
  endfunction

  // A source that needs an integer read port, from the decoder's packed register
  static function int int_read(int packed_reg);
    return int'(packed_reg[6] && reg_class_e'(packed_reg[5]) == RC_INT && packed_reg[4:0] != 0);
  endfunction

  // Integer sources of a uop that one role of a port reads
  static function int sources(bit [63:0] pc, int role);
    int rvc, insn, uclass, op, word, size, usign, rm;
    int src1, src2, src3, dst, imm_valid, imm, exc_valid, exc_cause, serialize, ckpt_req;
    if (tb_dpi_fetch(
            pc,
            rvc,
            insn,
            uclass,
            op,
            word,
            size,
            usign,
            rm,
            src1,
            src2,
            src3,
            dst,
            imm_valid,
            imm,
            exc_valid,
            exc_cause,
            serialize,
            ckpt_req
        ) == 0) begin
      return 0;
    end
    case (role)
      ROLE_LOAD: return int_read(src1) + int_read(src2);
      ROLE_ADDRESS: return int_read(src1);
      ROLE_DATA: return int_read(src2);
      default: return int_read(src1);
    endcase
  endfunction

  function void wait_for(int id, int t, int robid, int role);
    waiting[t][robid%ROB_SIZE].push_back(id * ROLES + role);
  endfunction

  // Read the ports of the cycle that the models are about to sample
  virtual function void at_cycle();
    logic                             ld_valid;
    load_req_t                        ld_req;
    logic                             st_valid;
    store_req_t                       st_req;
    logic          [             1:0] fp_valid;
    fp_req_t       [             1:0] fp_req;
    logic          [COMMIT_WIDTH-1:0] cmt_valid;
    commit_trace_t [COMMIT_WIDTH-1:0] cmt;
    redirect_t     [ NUM_THREADS-1:0] redirect;
    int                               id;
    int                               t;
    int                               robid;
    int                               entry;

    if (env.reset_cycles > 0) return;
    ld_valid = env.lsu_vif.cb.ld_valid;
    ld_req   = env.lsu_vif.cb.ld_req;
    st_valid = env.lsu_vif.cb.st_valid;
    st_req   = env.lsu_vif.cb.st_req;
    fp_valid = env.fp_vif.cb.fp_valid;
    fp_req   = env.fp_vif.cb.fp_req;

    // Note an AMO, a store part and an FP1 uop with an integer source issued together
    if (ld_valid && ld_req.amo && ld_req.amo_op != AMO_LR && st_valid && fp_valid[1] &&
        fp_req[1].op inside {FP_MV_F_X, FP_CVT_F_X}) begin
      together++;
      id = source_count.size();
      source_count.push_back(0);
      confirmed.push_back(0);
      wait_for(id, int'(ld_req.tid), int'(ld_req.robid), ROLE_LOAD);
      wait_for(id, int'(st_req.tid), int'(st_req.robid),
               st_req.data_part ? ROLE_DATA : ROLE_ADDRESS);
      wait_for(id, int'(fp_req[1].tid), int'(fp_req[1].robid), ROLE_FP);
    end

    // Count the sources of each noted uop at its commit
    cmt_valid = env.trace_vif.cb.cmt_valid;
    cmt = env.trace_vif.cb.cmt;
    for (int s = 0; s < COMMIT_WIDTH; s++) begin
      if (!cmt_valid[s]) continue;
      t = int'(cmt[s].tid);
      robid = int'(cmt[s].robid) % ROB_SIZE;
      while (waiting[t][robid].size() > 0) begin
        entry = waiting[t][robid].pop_front();
        id = entry / ROLES;
        source_count[id] += sources(cmt[s].pc, entry % ROLES);
        confirmed[id]++;
        if (confirmed[id] == PORTS && source_count[id] == 4) four_lent++;
      end
    end

    // Drop the notes of a redirected thread, whose uops may never commit
    redirect = env.fe_vif.cb.redirect;
    for (int u = 0; u < NUM_THREADS; u++) begin
      if (!redirect[u].valid) continue;
      for (int r = 0; r < ROB_SIZE; r++) begin
        unconfirmed += waiting[u][r].size();
        waiting[u][r].delete();
      end
    end
  endfunction

  virtual function void judge();
    for (int u = 0; u < NUM_THREADS; u++) begin
      for (int r = 0; r < ROB_SIZE; r++) unconfirmed += waiting[u][r].size();
    end
    $display(
        "INFO: measure: %0d cycles issued an AMO, a store part and an FP1 uop with an integer source together, %0d uops of them not confirmed at commit",
        together, unconfirmed);
    $display(
        "INFO: target: %0d cycles with four integer sources on the load, store and FP1 ports, required at least %0d",
        four_lent, min_four_lent);
    if (four_lent < min_four_lent) begin
      $display(
          "ERROR: too few cycles with four integer read ports lent, so the test did not reach its state");
      failed = 1'b1;
    end
  endfunction
endclass
`endif

// Commit gaps of one thread beside the policy checks: the longest run of
// cycles between two of its commits, from its first commit to its tohost store
class rks_tb_test_wait extends rks_tb_test_policy;
  int     wait_thread;
  int     wait_bound;
  bit     started;
  longint last_commit;
  longint longest_gap;
  longint gap_from;
  longint alu2_writes;
  longint alu2_at_commit;
  longint gap_alu2;

  function new(rks_tb_env env);
    super.new(env);
  endfunction

  virtual function string kind();
    return "wait";
  endfunction

  virtual function bit reads(string knob);
    return knob inside {"wait_thread", "wait_bound"} || super.reads(knob);
  endfunction

  virtual function void configure();
    super.configure();
    wait_thread = plusarg_int("wait_thread", -1);
    wait_bound  = plusarg_int("wait_bound", -1);
    if (wait_thread < 0 || wait_thread >= NUM_THREADS || wait_bound <= 0) begin
      $display("ERROR: the wait test needs +wait_thread and +wait_bound");
      failed = 1'b1;
    end
  endfunction

  // Read the traces of the cycle that the models are about to sample
  virtual function void at_cycle();
    logic          [COMMIT_WIDTH-1:0] cmt_valid;
    commit_trace_t [COMMIT_WIDTH-1:0] cmt;
    wb_t           [NUM_WB_TRACE-1:0] wb;
    bit                               committed;
    longint                           now;

    super.at_cycle();
    if (env.reset_cycles > 0 || wait_thread < 0 || wait_thread >= NUM_THREADS) return;
    now = env.log.cycle;

    // Count the cycles in which ALU2 writes an integer register
    wb  = env.trace_vif.cb.wb_trace;
    if (wb[2].valid) alu2_writes++;

    // Time each commit of the thread against its previous one
    cmt_valid = env.trace_vif.cb.cmt_valid;
    cmt = env.trace_vif.cb.cmt;
    committed = 1'b0;
    for (int s = 0; s < COMMIT_WIDTH; s++) begin
      if (cmt_valid[s] && int'(cmt[s].tid) == wait_thread) committed = 1'b1;
    end
    if (!committed || env.sb.done[wait_thread]) return;
    if (started && now - last_commit > longest_gap) begin
      longest_gap = now - last_commit;
      gap_from = last_commit;
      gap_alu2 = alu2_writes - alu2_at_commit;
    end
    started = 1'b1;
    last_commit = now;
    alu2_at_commit = alu2_writes;
  endfunction

  virtual function void judge();
    string text;
    super.judge();
    if (wait_thread < 0 || wait_thread >= NUM_THREADS) return;
    if (!started) begin
      $display("ERROR: thread %0d committed nothing", wait_thread);
      failed = 1'b1;
      return;
    end
    text = "";
    for (int t = 0; t < env.cfg.threads; t++) begin
      if (t != wait_thread && env.sb.done[t])
        text = {text, $sformatf(" %0d", env.sb.done_cycle[t])};
    end
    $display(
        "INFO: measure: thread %0d: longest commit gap %0d cycles, from cycle %0d to %0d, ALU2 wrote in %0d of them; thread %0d ended at cycle %0d, the other threads at%s",
        wait_thread, longest_gap, gap_from, gap_from + longest_gap, gap_alu2, wait_thread,
        env.sb.done_cycle[wait_thread], text);
    $display("INFO: target: thread %0d longest commit gap %0d cycles, bound %0d", wait_thread,
             longest_gap, wait_bound);
    if (longest_gap > wait_bound) begin
      $display("ERROR: thread %0d committed nothing for %0d cycles, more than the bound of %0d",
               wait_thread, longest_gap, wait_bound);
      failed = 1'b1;
    end
  endfunction
endclass

// Loads passed over at the load port while the LSU model holds fills in one phase of
// the loan period. The LSU squash and the issue port name every LQ entry, so each load
// is followed from its rename to its issue. A load traced in r is written at DS in r,
// its base is ready then, and it can be selected from r + 1, which its issue shows in
// r + 4. The wait counts the cycles with fill pending low and pauses in the others,
// because the ports do not show whether the load fitted its loan there.
class rks_tb_test_fill_hold extends rks_tb_test;
  localparam int HISTORY = 16;

  int     load_wait_bound;
  int     min_pending_waiting;
  longint traced_cycle        [NUM_THREADS] [LQ_PER_THREAD];
  bit     waiting             [NUM_THREADS] [LQ_PER_THREAD];
  int     lq_tail             [NUM_THREADS];
  longint run;
  longint run_low;
  longint counted;
  longint longest;
  longint longest_at;
  longint longest_low;
  longint longest_counted;
  longint longest_counted_at;
  longint pending_waiting;
  longint waiting_cycles;
  longint over_bound;
  longint loads_issued;
  longint earliest;

  function new(rks_tb_env env);
    super.new(env);
  endfunction

  virtual function string kind();
    return "fill_hold";
  endfunction

  virtual function bit reads(string knob);
    return knob inside {"load_wait_bound", "min_pending_waiting"};
  endfunction

  virtual function void configure();
    load_wait_bound = plusarg_int("load_wait_bound", -1);
    min_pending_waiting = plusarg_int("min_pending_waiting", 1);
    if (load_wait_bound < 0 || env.cfg.fill_hold_period <= 0) begin
      $display("ERROR: the fill_hold test needs +load_wait_bound and +fill_hold_period");
      failed = 1'b1;
    end
    earliest = -1;
  endfunction

  // A load was waiting in select cycle s when it was traced by s - 1 and not yet issued
  function bit load_waiting(longint s);
    for (int t = 0; t < env.cfg.threads; t++) begin
      for (int i = 0; i < LQ_PER_THREAD; i++) begin
        if (waiting[t][i] && traced_cycle[t][i] <= s - 1) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Read the ports of the cycle c that the models are about to sample
  virtual function void at_cycle();
    rn1_sum_t    rename;
    lsu_squash_t squash;
    logic        ld_valid;
    load_req_t   ld_req;
    longint      c;
    longint      s;
    bit          pending;
    int          t;
    int          idx;

    if (env.reset_cycles > 0) begin
      for (int u = 0; u < NUM_THREADS; u++) begin
        lq_tail[u] = 0;
        for (int i = 0; i < LQ_PER_THREAD; i++) waiting[u][i] = 1'b0;
      end
      return;
    end
    c = env.log.cycle;
    s = c - 3;

    // Judge the select cycle that this cycle's load issue shows
    ld_valid = env.lsu_vif.cb.ld_valid;
    ld_req = env.lsu_vif.cb.ld_req;
    pending = env.lsu.pending_at[int'(s%RSP_PIPE)];
    if (s > 0 && load_waiting(s)) begin
      waiting_cycles++;
      pending_waiting += longint'(pending);
      if (ld_valid) begin
        run = 0;
        run_low = 0;
        counted = 0;
      end else begin
        run++;
        run_low = pending ? 0 : run_low + 1;
        counted += longint'(!pending);
      end
    end else begin
      run = 0;
      run_low = 0;
      counted = 0;
    end
    if (run > longest) begin
      longest = run;
      longest_at = s;
    end
    if (run_low > longest_low) longest_low = run_low;
    if (counted > longest_counted) begin
      longest_counted = counted;
      longest_counted_at = s;
    end
    if (counted == longint'(load_wait_bound) + 1 && !pending) begin
      over_bound++;
      if (over_bound <= 5) begin
        $display(
            "INFO: cycle %0d: a load has waited for its select in more than %0d cycles with ld_fill_pending_i low",
            s, load_wait_bound);
      end
    end

    // Follow each load from its LQ entry
    if (ld_valid) begin
      t   = int'(ld_req.tid);
      idx = int'(ld_req.lq_idx);
      if (waiting[t][idx] && !ld_req.amo) begin
        if (earliest < 0 || s - traced_cycle[t][idx] < earliest)
          earliest = s - traced_cycle[t][idx];
        loads_issued++;
      end
      waiting[t][idx] = 1'b0;
    end
    squash = env.lsu_vif.cb.lsu_squash;
    if (squash.valid && !squash.lq_none) begin
      t   = int'(squash.tid);
      idx = int'(squash.lq_tail);
      while (idx != lq_tail[t]) begin
        waiting[t][idx] = 1'b0;
        idx = (idx + 1) % LQ_PER_THREAD;
      end
      lq_tail[t] = int'(squash.lq_tail);
    end
    rename = env.trace_vif.cb.rename_trace;
    if (rename.valid) begin
      t = int'(rename.tid);
      for (int k = 0; k < int'(rename.loads); k++) begin
        traced_cycle[t][lq_tail[t]] = c;
        waiting[t][lq_tail[t]] = 1'b1;
        lq_tail[t] = (lq_tail[t] + 1) % LQ_PER_THREAD;
      end
    end
  endfunction

  virtual function void judge();
    $display(
        "INFO: measure: fill hold: period %0d, phase %0d after the last load select, %0d hold cycles, %0d fills arrived in them",
        env.cfg.fill_hold_period, env.cfg.fill_hold_phase, env.lsu.hold_cycles,
        env.lsu.hold_arrivals);
    $display(
        "INFO: measure: %0d loads followed, earliest select %0d cycles after the rename trace, %0d select cycles with a load waiting",
        loads_issued, earliest, waiting_cycles);
    $display(
        "INFO: measure: longest run of select cycles with a load waiting and none selected: %0d in all (ending at cycle %0d), %0d with ld_fill_pending_i low since its last high cycle",
        longest, longest_at, longest_low);
    $display(
        "INFO: target: %0d select cycles with ld_fill_pending_i high while a load waited, required at least %0d",
        pending_waiting, min_pending_waiting);
    $display(
        "INFO: target: longest load wait %0d cycles with ld_fill_pending_i low (ending at cycle %0d), bound %0d; %0d waits over the bound",
        longest_counted, longest_counted_at, load_wait_bound, over_bound);
    if (pending_waiting < min_pending_waiting) begin
      $display(
          "ERROR: too few cycles with fill pending while a load waited, so the test did not reach its state");
      failed = 1'b1;
    end
    if (longest_counted > load_wait_bound) begin
      $display(
          "ERROR: a load waited in %0d cycles with ld_fill_pending_i low for its select, more than the bound of %0d",
          longest_counted, load_wait_bound);
      failed = 1'b1;
    end
  endfunction
endclass

// Test class by name
function automatic rks_tb_test rks_tb_create_test(string kind, rks_tb_env env);
  rks_tb_test_throughput throughput;
  rks_tb_test_reset      reset;
  rks_tb_test_park       park;
  rks_tb_test_grow       grow;
  rks_tb_test_recovery   recovery;
  rks_tb_test_policy     policy;
  rks_tb_test_wait       wait_test;
  rks_tb_test_fill_hold  fill_hold;
`ifdef RKS_FP
  rks_tb_test_fp_chain fp_chain;
  rks_tb_test_loans    loans;
`endif
  rks_tb_test run;
  case (kind)
    "throughput": begin
      throughput = new(env);
      return throughput;
    end
    "reset": begin
      reset = new(env);
      return reset;
    end
    "park": begin
      park = new(env);
      return park;
    end
    "grow": begin
      grow = new(env);
      return grow;
    end
    "recovery": begin
      recovery = new(env);
      return recovery;
    end
    "policy": begin
      policy = new(env);
      return policy;
    end
    "wait": begin
      wait_test = new(env);
      return wait_test;
    end
    "fill_hold": begin
      fill_hold = new(env);
      return fill_hold;
    end
`ifdef RKS_FP
"fp_chain": begin
      fp_chain = new(env);
      return fp_chain;
    end
    "loans": begin
      loans = new(env);
      return loans;
    end
`endif
    "run": begin
      run = new(env);
      return run;
    end
    default: return null;
  endcase
endfunction
