// Suspension policy and thread order testbench

`include "rks_defines.svh"

module tb_rks_alloc;
  import rks_pkg::*;
  import tb_rks_alloc_model::*;

  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int unsigned SEED = 32'h5eed_a110;

  // Occupancy patterns
  typedef enum int {
    OCC_RANDOM,
    OCC_DOMINANT,
    OCC_FIXED
  } occ_mode_e;

  logic                                      clk;
  logic                                      rst_n;
  cfg_t                                      cfg;
  tmask_t                                    active;
  logic    [NUM_THREADS-1:0][PREG_CNT_W-1:0] int_occ;
  logic    [NUM_THREADS-1:0][  ICOUNT_W-1:0] icount;
  tmask_t                                    elig;
  pick_t                                     pick;
  issue_t                                    alu0_rr;
  br_res_t                                   br_res;
  tid_t    [NUM_THREADS-1:0]                 prio;
  tmask_t                                    resolving;
  tmask_t                                    susp;
  logic    [NUM_THREADS-1:0][     ACC_W-1:0] acc_last;
  logic    [NUM_THREADS-1:0][          31:0] susp_count;
  logic                                      susp_valid;
  tid_t                                      susp_tid;

  rks_alloc u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .active_i    (active),
      .int_occ_i   (int_occ),
      .icount_i    (icount),
      .elig_i      (elig),
      .pick_i      (pick),
      .alu0_rr_i   (alu0_rr),
      .br_res_i    (br_res),
      .prio_o      (prio),
      .resolving_o (resolving),
      .susp_o      (susp),
      .acc_last_o  (acc_last),
      .susp_count_o(susp_count),
      .susp_valid_o(susp_valid),
      .susp_tid_o  (susp_tid)
  );

  alloc_model  model;
  int unsigned errors;
  longint      cycles;
  occ_mode_e   occ_mode;
  int unsigned dominant;
  int unsigned fixed_occ        [NUM_THREADS];
  int unsigned icount_range;
  int unsigned starve_victim;
  bit          starve_test;
  bit          starve_resolving;
  int unsigned starve_wins;
  int unsigned starve_cycles;
  int unsigned resolving_tid;
  int unsigned resolving_seen;
  int unsigned order_checks;
  bit          toggling;
  int unsigned parked_before;
  int unsigned refused_before;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung run
  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $display("ERROR: watchdog expired after %0d cycles", cycles);
        $finish;
      end
    end
  end

  function automatic void fail(string what);
    errors++;
    if (errors < 20) begin
      $display("FAIL: cycle %0d: %s", cycles, what);
    end
  endfunction

  // Draw occupancy for one cycle, never above the shared pool in total
  function automatic void draw_occupancy();
    int unsigned left;
    left = POOL_INT;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int unsigned value;
      unique case (occ_mode)
        OCC_FIXED: value = fixed_occ[t];
        OCC_DOMINANT: begin
          if (t == dominant) begin
            value = POOL_INT / 2 + $urandom_range(POOL_INT / 2);
          end else begin
            value = $urandom_range(POOL_INT / 8);
          end
        end
        default:   value = $urandom_range(POOL_INT);
      endcase
      if (!active[t] && (occ_mode != OCC_FIXED)) begin
        value = 0;
      end
      if (value > left) begin
        value = left;
      end
      left -= value;
      int_occ[t] = PREG_CNT_W'(value);
    end
  endfunction

  // Draw ICOUNT, eligibility and a pick among the eligible threads
  function automatic void draw_select();
    int unsigned candidates[$];
    int unsigned kind;
    for (int t = 0; t < NUM_THREADS; t++) begin
      icount[t] = ICOUNT_W'($urandom_range(icount_range));
      elig[t]   = active[t] && ($urandom_range(99) < 70);
      if (elig[t]) begin
        candidates.push_back(t);
      end
    end
    pick          = '0;

    // Draw a uop in ALU0's register read, a branch or jump in most cycles
    alu0_rr       = '0;
    alu0_rr.valid = $urandom_range(99) < 60;
    alu0_rr.tid   = tid_t'($urandom_range(NUM_THREADS - 1));
    kind          = $urandom_range(3);
    unique case (kind)
      0: alu0_rr.uclass = UC_BRANCH;
      1: alu0_rr.uclass = UC_JAL;
      2: alu0_rr.uclass = UC_JALR;
      default: alu0_rr.uclass = UC_ALU;
    endcase
    if (starve_test && starve_resolving) begin
      alu0_rr.valid  = 1'b1;
      alu0_rr.tid    = tid_t'(starve_victim);
      alu0_rr.uclass = UC_BRANCH;
    end

    // Resolve a mispredict of the thread in ALU0's register read a cycle ago
    br_res            = '0;
    br_res.valid      = $urandom_range(99) < 30;
    br_res.tid        = tid_t'($urandom_range(NUM_THREADS - 1));
    br_res.mispredict = $urandom_range(1);

    resolving_tid     = NUM_THREADS;
    if (alu0_rr.valid && (alu0_rr.uclass != UC_ALU)) begin
      resolving_tid = alu0_rr.tid;
      resolving_seen++;
    end

    if (starve_test) begin
      // Pick the victim only when it leads the order
      if (elig[starve_victim] && (prio[0] == tid_t'(starve_victim))) begin
        pick.valid = 1'b1;
        pick.tid   = tid_t'(starve_victim);
        starve_wins++;
        return;
      end
      foreach (candidates[i]) begin
        if (candidates[i] == starve_victim) begin
          candidates.delete(i);
          break;
        end
      end
    end
    if (candidates.size() != 0) begin
      pick.valid = 1'b1;
      pick.tid   = tid_t'(candidates[$urandom_range(candidates.size()-1)]);
    end
  endfunction

  // Compare every registered output with the model
  function automatic void compare();
    for (int i = 0; i < NUM_THREADS; i++) begin
      if (prio[i] != tid_t'(model.prio[i])) begin
        fail($sformatf("prio[%0d] is %0d, model %0d", i, prio[i], model.prio[i]));
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (resolving[t] != model.resolving[t]) begin
        fail($sformatf("resolving_o[%0d] is %0b, model %0b", t, resolving[t], model.resolving[t]));
      end
    end
    order_checks++;
    if ((susp_valid !== model.susp_valid) ||
        (model.susp_valid && (susp_tid !== tid_t'(model.susp_tid)))) begin
      fail($sformatf(
           "suspension %0b/%0d, model %0b/%0d",
           susp_valid,
           susp_tid,
           model.susp_valid,
           model.susp_tid
           ));
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (susp[t] !== (model.susp_valid && (model.susp_tid == t))) begin
        fail($sformatf("susp_o[%0d] wrong", t));
      end
      if (longint'(acc_last[t]) != model.last_acc[t]) begin
        fail($sformatf("acc_last[%0d] is %0d, model %0d", t, acc_last[t], model.last_acc[t]));
      end
      if (longint'(susp_count[t]) != model.susp_count[t]) begin
        fail($sformatf("susp_count[%0d] is %0d, model %0d", t, susp_count[t], model.susp_count[t]));
      end
    end
  endfunction

  // One clock: inputs after the falling edge, model and check after the rising edge
  task automatic run_cycle();
    int unsigned occ[NUM_THREADS];
    int unsigned ic [NUM_THREADS];
    @(negedge clk);
    draw_occupancy();
    draw_select();
    if (starve_test && elig[starve_victim]) begin
      starve_cycles++;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      occ[t] = int_occ[t];
      ic[t]  = icount[t];
    end
    @(posedge clk);
    model.step(cfg, active, occ, ic, elig, pick.valid, pick.tid, resolving_tid);
    #1;
    compare();
  endtask

  task automatic run_cycles(int unsigned n);
    repeat (n) run_cycle();
  endtask

  // Run until the model has just started a new window
  task automatic to_window_start();
    run_cycle();
    while (model.cycle != 0) begin
      run_cycle();
    end
  endtask

  // Run until the next inputs are those of a window cycle
  task automatic run_to(int unsigned window_cycle);
    while (model.cycle != window_cycle) begin
      run_cycle();
    end
  endtask

  // Hold every thread's occupancy at a fixed value
  function automatic void hold_occupancy(int unsigned occ0, int unsigned occ1,
                                         int unsigned occ2 = 0, int unsigned occ3 = 0);
    int unsigned value[4];
    value    = '{occ0, occ1, occ2, occ3};
    occ_mode = OCC_FIXED;
    for (int t = 0; t < NUM_THREADS; t++) begin
      fixed_occ[t] = value[t];
    end
  endfunction

  // Toggle SUSP_EN and one active thread, mostly around the decision cycle.
  // Elsewhere a clear or a park is short, so that most decisions still see
  // SUSP_EN set and the thread that was parked.
  function automatic void toggle_inputs();
    bit          near;
    int unsigned thread;
    tmask_t      flipped;
    if (!toggling) begin
      return;
    end
    near = (model.cycle >= VISIBLE_CYCLE - 3) && (model.cycle <= VISIBLE_CYCLE);
    if ($urandom_range(999) < (near ? 250 : (cfg.susp_en ? 4 : 15))) begin
      cfg.susp_en = !cfg.susp_en;
    end
    thread = $urandom_range(NUM_THREADS - 1);
    if ($urandom_range(999) < (near ? 250 : (active[thread] ? 4 : 15))) begin
      flipped = active ^ tmask_t'(1 << thread);
      if (flipped != '0) begin
        active = flipped;
      end
    end
  endfunction

  // Both suspension rules have changed a decision of the random windows. With
  // two threads a decision with a parked thread suspends nobody.
  function automatic bit random_rules_seen();
    return (model.refused_after_clear != refused_before) &&
        ((NUM_THREADS == 2) || (model.parked_highest != parked_before));
  endfunction

  task automatic do_reset();
    rst_n = 1'b0;
    #3;
    model.reset();
    repeat (2) @(posedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  // Expected decision of the directed window that ended last
  bit          pending;
  string       pending_name;
  bit          pending_total;
  bit          pending_single;
  bit          pending_susp;
  int unsigned pending_tid;

  // Check the decision of this window against the expected one
  function automatic void check_decision(string name, bit expect_total, bit expect_single,
                                         bit expect_susp, int unsigned expect_tid);
    if ((model.last_over_total != expect_total) || (model.last_over_single != expect_single)) begin
      fail($sformatf(
           "%s: model tests %0b/%0b (%0d>%0d, %0d>%0d), expected %0b/%0b",
           name,
           model.last_over_total,
           model.last_over_single,
           model.last_lhs_total,
           model.last_rhs_total,
           model.last_lhs_single,
           model.last_rhs_single,
           expect_total,
           expect_single
           ));
    end
    if ((model.decided_valid != expect_susp) ||
        (expect_susp && (model.decided_tid != expect_tid))) begin
      fail($sformatf(
           "%s: model suspends %0b/%0d, expected %0b/%0d",
           name,
           model.decided_valid,
           model.decided_tid,
           expect_susp,
           expect_tid
           ));
    end
    $display("INFO: %s: totals %0d vs %0d, single %0d vs %0d, suspended %0b/%0d", name,
             model.last_lhs_total, model.last_rhs_total, model.last_lhs_single,
             model.last_rhs_single, susp_valid, susp_tid);

    // Name the case even when the per-cycle mismatches are no longer printed
    if ((susp_valid !== expect_susp) || (expect_susp && (susp_tid !== tid_t'(expect_tid)))) begin
      errors++;
      $display("FAIL: cycle %0d: %s: suspension %0b/%0d, expected %0b/%0d", cycles, name,
               susp_valid, susp_tid, expect_susp, expect_tid);
    end
  endfunction

  // Check the decision of the last directed window once it is visible
  task automatic check_pending();
    run_cycles(VISIBLE_CYCLE);
    if (!pending) begin
      return;
    end
    pending = 0;
    check_decision(pending_name, pending_total, pending_single, pending_susp, pending_tid);
  endtask

  // Run one window of fixed occupancy, starting at a window start
  task automatic directed_window(string name, int unsigned occ0, int unsigned occ1,
                                 int unsigned occ2, bit expect_total, bit expect_single,
                                 bit expect_susp, int unsigned expect_tid);
    int unsigned window;
    window       = model.win_len;
    occ_mode     = OCC_FIXED;
    fixed_occ[0] = occ0;
    fixed_occ[1] = occ1;
    for (int t = 2; t < NUM_THREADS; t++) begin
      fixed_occ[t] = (t == 2) ? occ2 : 0;
    end
    check_pending();
    run_cycles(window - VISIBLE_CYCLE);
    if (model.cycle != 0) begin
      fail($sformatf("%s: window not aligned", name));
    end
    pending        = 1;
    pending_name   = name;
    pending_total  = expect_total;
    pending_single = expect_single;
    pending_susp   = expect_susp;
    pending_tid    = expect_tid;
  endtask

  // Program a window and thresholds and wait until they apply
  task automatic configure(int unsigned window, int unsigned th_o, int unsigned th_ih);
    cfg.window = WINDOW_W'(window);
    cfg.th_o   = 8'(th_o);
    cfg.th_ih  = 8'(th_ih);
    check_pending();
    to_window_start();
  endtask

  initial begin
    int unsigned seed_value;
    int unsigned high;
    int unsigned mid;
    int unsigned low;
    int unsigned clear_at;
    int unsigned set_at;
    seed_value = SEED;
    void'($value$plusargs("seed=%d", seed_value));
    $display("INFO: seed %0d", seed_value);
    void'($urandom(seed_value));
    toggling         = 0;
    errors           = 0;
    order_checks     = 0;
    starve_wins      = 0;
    starve_cycles    = 0;
    starve_test      = 0;
    starve_resolving = 0;
    resolving_seen   = 0;
    pending          = 0;
    model            = new();
    rst_n            = 1'b0;
    cfg              = '0;
    cfg.susp_en      = 1'b1;
    cfg.icount_en    = 1'b1;
    cfg.thread_en    = '1;
    cfg.window       = WINDOW_W'(WINDOW_RESET);
    cfg.th_o         = 8'(TH_O_RESET);
    cfg.th_ih        = 8'(TH_IH_RESET);
    active           = '1;
    int_occ          = '0;
    icount           = '0;
    elig             = '0;
    pick             = '0;
    alu0_rr          = '0;
    occ_mode         = OCC_RANDOM;
    dominant         = 0;
    icount_range     = 3;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;

    // First window at the reset length
    $display("INFO: reset window of %0d cycles", WINDOW_RESET);
    occ_mode = OCC_DOMINANT;
    dominant = 1;
    to_window_start();

    // Threshold edges on the shortest window
    if (NUM_THREADS == 4) begin
      $display("INFO: directed threshold edges");
      configure(256, 64, 128);
      // 256 x 17 x 256 equals 64 x 256 x 68: not above the overall threshold
      directed_window("total exactly at threshold", 10, 7, 0, 0, 1, 0, 0);
      directed_window("total one step above", 10, 8, 0, 1, 1, 1, 0);
      directed_window("same thread highest again", 10, 8, 0, 1, 1, 0, 0);
      directed_window("same thread after a gap", 10, 8, 0, 1, 1, 1, 0);
      configure(256, 10, 128);
      // 256 x 16 equals 128 x 32: not above the individual threshold
      directed_window("single exactly at threshold", 16, 16, 0, 1, 0, 0, 0);
      directed_window("single one step above", 17, 15, 0, 1, 1, 1, 0);
      configure(256, 10, 100);
      directed_window("tie goes to the lower thread", 4, 14, 14, 1, 1, 1, 1);
      directed_window("tie with the lower thread suspended", 4, 14, 14, 1, 1, 0, 1);
      directed_window("tie again after a gap", 4, 14, 14, 1, 1, 1, 1);
      configure(256, 255, 0);
      directed_window("overall threshold at its maximum", 17, 17, 17, 0, 1, 0, 0);
      configure(256, 0, 255);
      directed_window("individual threshold at its maximum", 17, 17, 17, 1, 0, 0, 0);
    end else begin
      $display("INFO: directed threshold edges");
      configure(WINDOW_MIN, 128, 128);
      directed_window("idle window", 0, 0, 0, 0, 0, 0, 0);
      directed_window("two threads, both tests pass", POOL_INT - 1, 0, 0, 1, 1, 1, 0);
      directed_window("two threads, same thread again", POOL_INT - 1, 0, 0, 1, 1, 0, 0);
    end

    // Suspension needs two active threads
    active = '0;
    active[0] = 1'b1;
    configure(WINDOW_MIN, 0, 0);
    directed_window("one active thread is never suspended", 20, 0, 0, 1, 1, 0, 0);
    check_pending();
    active = '1;

    // SUSP_EN cleared and set again inside a suspended window
    $display("INFO: directed clears of SUSP_EN");
    high     = POOL_INT / 2;
    mid      = POOL_INT / 4;
    low      = POOL_INT / 8;
    clear_at = VISIBLE_CYCLE + 1 + (WINDOW_MIN - VISIBLE_CYCLE - 2) / 4;
    set_at   = clear_at + 1 + (WINDOW_MIN - clear_at - 2) / 2;
    configure(WINDOW_MIN, 10, 64);

    // Suspend thread 0 after an idle window
    hold_occupancy(0, 0);
    to_window_start();
    hold_occupancy(high, low);
    run_to(VISIBLE_CYCLE);
    check_decision("idle window before the clears", 0, 0, 0, 0);
    to_window_start();
    run_to(VISIBLE_CYCLE);
    check_decision("thread 0 suspended", 1, 1, 1, 0);

    // Clear and set SUSP_EN before the next decision
    run_to(clear_at);
    cfg.susp_en = 1'b0;
    run_cycle();
    if (model.susp_valid) begin
      fail("clearing SUSP_EN did not end the suspension in the model");
    end
    run_to(set_at);
    cfg.susp_en = 1'b1;
    to_window_start();
    run_to(VISIBLE_CYCLE);
    check_decision("same thread after SUSP_EN was cleared and set", 1, 1, 0, 0);
    to_window_start();
    run_to(VISIBLE_CYCLE);
    check_decision("same thread after a gap", 1, 1, 1, 0);

    // Keep SUSP_EN clear over the next decision, which then suspends nobody
    // and leaves the thread free to be suspended in the window after
    run_to(clear_at);
    cfg.susp_en = 1'b0;
    to_window_start();
    run_to(VISIBLE_CYCLE);
    check_decision("decision while SUSP_EN is clear", 1, 1, 0, 0);
    run_to(set_at);
    cfg.susp_en = 1'b1;
    to_window_start();
    run_to(VISIBLE_CYCLE);
    check_decision("same thread after a clear over the decision", 1, 1, 1, 0);

    // Clear SUSP_EN in the decision cycle alone, with thread 1 highest
    hold_occupancy(low, high);
    run_to(VISIBLE_CYCLE - 1);
    cfg.susp_en = 1'b0;
    run_cycle();
    check_decision("SUSP_EN clear in the decision cycle only", 1, 1, 0, 0);
    cfg.susp_en = 1'b1;

    // Set SUSP_EN in the decision cycle alone. The suspension ends a cycle
    // later, and its record still refuses the thread in the next window.
    run_to(clear_at);
    cfg.susp_en = 1'b0;
    run_to(VISIBLE_CYCLE - 1);
    cfg.susp_en = 1'b1;
    run_cycle();
    check_decision("SUSP_EN set in the decision cycle only", 1, 1, 1, 1);
    cfg.susp_en = 1'b0;
    run_cycle();
    if (model.susp_valid) begin
      fail("a suspension outlived SUSP_EN in the model");
    end
    run_to(set_at);
    cfg.susp_en = 1'b1;
    run_to(VISIBLE_CYCLE);
    check_decision("same thread after a one-cycle suspension", 1, 1, 0, 0);

    // A drained thread is no candidate, whatever its accumulator
    if (NUM_THREADS > 2) begin
      $display("INFO: directed parked threads");
      hold_occupancy(high, 0, 0, 0);
      to_window_start();
      run_to(VISIBLE_CYCLE);
      check_decision("thread 0 suspended before its drain", 1, 1, 1, 0);
      to_window_start();
      run_to(VISIBLE_CYCLE);
      check_decision("thread 0 refused after its suspension", 1, 1, 0, 0);

      // Park thread 0 halfway through the window
      run_to(WINDOW_MIN / 2);
      active[0] = 1'b0;
      hold_occupancy(0, 0, 0, 0);
      to_window_start();
      run_to(VISIBLE_CYCLE);
      check_decision("parked thread highest, no active thread above the thresholds", 1, 0, 0, 0);

      // Park it again with thread 1 above the thresholds
      active[0] = 1'b1;
      hold_occupancy(high + low, mid, 2, 0);
      run_to(WINDOW_MIN / 2);
      active[0] = 1'b0;
      hold_occupancy(0, mid, 2, 0);
      to_window_start();
      run_to(VISIBLE_CYCLE);
      check_decision("parked thread highest, an active thread above the thresholds", 1, 1, 1, 1);

      // Change the active set exactly at the decision cycle
      active[0] = 1'b1;
      hold_occupancy(high, 2, mid, 0);
      run_to(VISIBLE_CYCLE - 1);
      active[0] = 1'b0;
      run_cycle();
      check_decision("highest thread inactive in the decision cycle only", 1, 1, 1, 2);
      active[0] = 1'b1;
      to_window_start();
      active[0] = 1'b0;
      run_to(VISIBLE_CYCLE - 1);
      active[0] = 1'b1;
      run_cycle();
      check_decision("highest thread active from the decision cycle", 1, 1, 1, 0);
    end
    active = '1;

    // Random traffic over many short windows with mid-window writes, and
    // SUSP_EN and the active set toggled around the decision cycles
    $display("INFO: random windows with mid-window register writes and toggles");
    parked_before  = model.parked_highest;
    refused_before = model.refused_after_clear;
    // Go on past 100 phases until both rules have changed a decision, which
    // takes more phases with the short windows of the formal build
    for (int phase = 0; phase < 1000; phase++) begin
      if ((phase >= 100) && random_rules_seen()) begin
        break;
      end
      occ_mode     = occ_mode_e'($urandom_range(1));
      dominant     = $urandom_range(NUM_THREADS - 1);
      icount_range = ($urandom_range(1) == 0) ? 3 : 60;
      if ($urandom_range(3) == 0) begin
        active = tmask_t'($urandom_range((1 << NUM_THREADS) - 1));
      end else begin
        active = '1;
      end
      cfg.icount_en = $urandom_range(3) != 0;
      cfg.susp_en = $urandom_range(7) != 0;
      cfg.window = WINDOW_W'($urandom_range(WINDOW_MIN, (WINDOW_MIN + 64 < WINDOW_MAX) ?
                                            WINDOW_MIN + 64 : WINDOW_MAX));
      cfg.th_o = 8'($urandom_range(255));
      cfg.th_ih = 8'($urandom_range(255));
      if ($urandom_range(1) == 0) begin
        cfg.th_o  = 8'($urandom_range(40, 160));
        cfg.th_ih = 8'($urandom_range(40, 160));
      end
      toggling = $urandom_range(3) != 0;
      repeat ($urandom_range(
          WINDOW_MIN, 3 * WINDOW_MIN
      )) begin
        toggle_inputs();
        run_cycle();
      end
    end
    toggling    = 0;
    cfg.susp_en = 1'b1;
    $display("INFO: %0d decisions, %0d suspensions so far", model.decisions, model.suspensions);
    $display("INFO: %0d decisions with a parked thread highest, %0d refused after a SUSP_EN clear",
             model.parked_highest - parked_before, model.refused_after_clear - refused_before);
    if (model.suspensions == 0) begin
      fail("random traffic never suspended a thread");
    end
    if ((NUM_THREADS > 2) && (model.parked_highest == parked_before)) begin
      fail("random traffic never parked the highest thread at a decision");
    end
    if (model.refused_after_clear == refused_before) begin
      fail("random traffic never refused a thread after a clear of SUSP_EN");
    end

    // Window at its largest, then back to the shortest
    cfg.window = WINDOW_W'(WINDOW_MAX);
    cfg.th_o   = 8'(100);
    cfg.th_ih  = 8'(100);
    occ_mode   = OCC_DOMINANT;
    to_window_start();
    cfg.window = WINDOW_W'(WINDOW_MIN);
    to_window_start();
    run_cycles(2 * WINDOW_MIN);
    $display("INFO: longest window done, %0d suspensions", model.suspensions);

    // Starvation guard: the victim is never picked unless it leads the order
    $display("INFO: starvation guard");
    active        = '1;
    cfg.icount_en = 1'b1;
    icount_range  = 60;
    starve_test   = 1;
    starve_victim = NUM_THREADS - 1;
    run_cycles(2000);
    starve_test = 0;
    $display("INFO: victim eligible %0d cycles, led the order and won %0d times", starve_cycles,
             starve_wins);
    if (starve_wins == 0) begin
      fail("starvation guard never put the victim first");
    end

    // The victim resolves in every cycle, so it leads only after its
    // demotions while starved run out
    $display("INFO: starvation guard, victim resolving in every cycle");
    starve_wins      = 0;
    starve_cycles    = 0;
    starve_test      = 1;
    starve_resolving = 1;
    run_cycles(2000);
    starve_test      = 0;
    starve_resolving = 0;
    $display("INFO: victim eligible %0d cycles, led the order and won %0d times", starve_cycles,
             starve_wins);
    if (starve_wins == 0) begin
      fail("a victim resolving in every cycle never led the order");
    end

    // Reset in mid-traffic, then traffic from the first cycle after it
    $display("INFO: reset in mid-traffic");
    occ_mode = OCC_RANDOM;
    run_cycles(37);
    do_reset();
    cfg.window = WINDOW_W'(WINDOW_RESET);
    cfg.th_o   = 8'(TH_O_RESET);
    cfg.th_ih  = 8'(TH_IH_RESET);
    occ_mode   = OCC_DOMINANT;
    dominant   = 0;
    to_window_start();
    run_cycles(2 * VISIBLE_CYCLE);

    $display("INFO: %0d cycles, %0d order checks, %0d decisions, %0d suspensions", cycles,
             order_checks, model.decisions, model.suspensions);
    $display("INFO: %0d cycles with a branch or jump in ALU0's register read", resolving_seen);
    if (resolving_seen == 0) begin
      fail("no branch or jump was drawn in ALU0's register read");
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
