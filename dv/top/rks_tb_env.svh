// Rakvere-SMT testbench environment

class rks_tb_env;
  virtual rks_tb_sys_if   sys;
  virtual rks_tb_fe_if    fe_vif;
  virtual rks_tb_lsu_if   lsu_vif;
  virtual rks_tb_apb_if   apb_vif;
  virtual rks_tb_trace_if trace_vif;
`ifdef RKS_FP
  virtual rks_tb_fp_if fp_vif;
`endif

  rks_tb_cfg cfg;
  rks_tb_rng rng;
  rks_tb_log log;
  rks_tb_fe  fe;
  rks_tb_lsu lsu;
`ifdef RKS_FP
  rks_tb_fp fp;
`endif
  rks_tb_apb        apb;
  rks_tb_scoreboard sb;
  rks_tb_flow       flow;
  rks_tb_watch      watch;
  rks_tb_stats      stats;
  rks_tb_older      older;
  rks_tb_cap        cap;

  // Run control in testbench cycles, which go on counting across a reset
  longint           cycle;
  int               reset_cycles;
  bit               rst_n;
  int               port_errors;

  // Keep the FP port argument on lines of its own, which the formatter would join
  // verilog_format: off
  function new(virtual rks_tb_sys_if sys, virtual rks_tb_fe_if fe_vif,
               virtual rks_tb_lsu_if lsu_vif, virtual rks_tb_apb_if apb_vif,
               virtual rks_tb_trace_if trace_vif
`ifdef RKS_FP
               , virtual rks_tb_fp_if fp_vif
`endif
               );
  // verilog_format: on
    this.sys = sys;
    this.fe_vif = fe_vif;
    this.lsu_vif = lsu_vif;
    this.apb_vif = apb_vif;
    this.trace_vif = trace_vif;
    cfg = new();
    rng = new();
    log = new();
    fe = new(fe_vif, cfg, rng, log);
    lsu = new(lsu_vif, cfg, rng, log);
    apb = new(apb_vif, log);
    sb = new(trace_vif, cfg, log);
    flow = new(cfg, log);
    watch = new(cfg, log);
    stats = new(cfg, log);
    older = new(fe_vif, trace_vif, cfg, log);
    cap = new(cfg, log);
`ifdef RKS_FP
    this.fp_vif = fp_vif;
    fp = new(fp_vif, cfg, log);
`endif

    // Connect the models that look at each other's state
    fe.flow = flow;
    fe.stats = stats;
    fe.cap = cap;
    lsu.fe = fe;
    lsu.flow = flow;
    lsu.sb = sb;
    apb.watch = watch;
    apb.sb = sb;
    apb.cap = cap;
    sb.fe = fe;
    sb.lsu = lsu;
    sb.flow = flow;
    flow.fe = fe;
    flow.stats = stats;
    watch.fe = fe;
    watch.sb = sb;
    stats.fe = fe;
    stats.flow = flow;
    older.stats = stats;
`ifdef RKS_FP
    fp.fe = fe;
    sb.fp = fp;
`endif
  endfunction

  // Hold the block in reset from time 0, before the first clock edge
  function void start();
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (cfg.programs[t] != "") tb_dpi_program(t, cfg.programs[t]);
    end
    sys.rst_n = 1'b0;
    fe_vif.dec_valid = '0;
    fe_vif.dec_uop = '0;
    lsu_vif.ld_rsp_valid = 1'b0;
    lsu_vif.ld_rsp = '0;
    lsu_vif.ld_fill_pending = 1'b0;
    lsu_vif.ld_viol_valid = 1'b0;
    lsu_vif.ld_viol = '0;
    lsu_vif.st_rsp_valid = 1'b0;
    lsu_vif.st_rsp = '0;
    lsu_vif.st_release_ready = '0;
    lsu_vif.st_drain = '0;
    lsu_vif.irq = '0;
`ifdef RKS_FP
    fp_vif.fp_rsp_valid = '0;
    fp_vif.fp_rsp = '0;
`endif
    apb_vif.psel = 1'b0;
    apb_vif.penable = 1'b0;
    apb_vif.pwrite = 1'b0;
    apb_vif.paddr = '0;
    apb_vif.pwdata = '0;
    apb_vif.pstrb = '0;
    rst_n = 1'b0;
    cycle = 0;
    reset_cycles = 6;
    apb.status_quiet = cfg.susp_watch != 0;
    apb.free_quiet = cfg.free_sample != 0;
  endfunction

  // Reset every model, as the block is reset
  function void reset_models();
    rng.start(cfg.seed);
    if (tb_dpi_reset(int'(HAS_FP)) == 0) log.error("cannot load the programs");
    log.cycle = 0;
    fe.reset();
    lsu.reset();
`ifdef RKS_FP
    fp.reset();
`endif
    sb.reset();
    flow.reset();
    watch.reset();
    stats.reset();
    older.reset();
    cap.reset();
  endfunction

  // Hand the outputs of a cycle to the models, in a fixed order
  function void sample ();
    redirect_t                             redirect;
    rn1_sum_t                              rename;
    wb_t           [NUM_WB_TRACE-1:0]      wb;
    logic          [COMMIT_WIDTH-1:0]      cmt_valid;
    commit_trace_t [COMMIT_WIDTH-1:0]      cmt;
    logic          [ NUM_THREADS-1:0][2:0] release_count;

    for (int t = 0; t < NUM_THREADS; t++) begin
      stats.credit(t, int'(fe_vif.cb.dec_credit[t]));
      fe.credit(t, int'(fe_vif.cb.dec_credit[t]));
      redirect = fe_vif.cb.redirect[t];
      if (redirect.valid) take_redirect(t, redirect);
    end

    rename = trace_vif.cb.rename_trace;
    watch.rename(rename.valid, int'(rename.tid), int'(rename.count));
    if (cfg.loss_check != 0) flow.rename_cycle(rename.valid, int'(rename.tid), int'(rename.count));
    cap.rename(rename.valid, int'(rename.tid), int'(rename.count));
    stats.rename_latency(rename.valid, int'(rename.tid), int'(rename.count));
    stats.rename_idle();

    wb = trace_vif.cb.wb_trace;
    for (int p = 0; p < NUM_WB_TRACE; p++) begin
      flow.alu_write(p, wb[p]);
      cap.alu_write(p, wb[p]);
      sb.writeback(wb[p]);
    end
    cmt_valid = trace_vif.cb.cmt_valid;
    cmt = trace_vif.cb.cmt;
    for (int s = 0; s < COMMIT_WIDTH; s++) begin
      if (cmt_valid[s]) sb.commit(cmt[s]);
      if (cmt_valid[s]) cap.commit(cmt[s]);
    end

    release_count = lsu_vif.cb.st_release;
    for (int t = 0; t < NUM_THREADS; t++) lsu.release_stores(t, int'(release_count[t]));
    lsu.load_issue(lsu_vif.cb.ld_valid, lsu_vif.cb.ld_req);
    lsu.store_issue(lsu_vif.cb.st_valid, lsu_vif.cb.st_req);
    lsu.squash(lsu_vif.cb.lsu_squash);
    cap.load_issue(lsu_vif.cb.ld_valid, lsu_vif.cb.ld_req);
    cap.store_issue(lsu_vif.cb.st_valid, lsu_vif.cb.st_req);
    older.sample();
`ifdef RKS_FP
    for (int p = 0; p < 2; p++) fp.issue(p, fp_vif.cb.fp_valid[p], fp_vif.cb.fp_req[p]);
    for (int p = 0; p < 2; p++) cap.fp_issue(fp_vif.cb.fp_valid[p], fp_vif.cb.fp_req[p]);
`endif
  endfunction

  function void take_redirect(int t, redirect_t redirect);
    if (t >= cfg.threads || !fe.used[t]) begin
      log.error($sformatf("redirect of idle thread %0d", t));
      return;
    end
    stats.redirect(t, redirect.pc, redirect.cause);
    flow.redirect(t, redirect.pc, redirect.cause);
    cap.redirect(t, redirect.pc, redirect.cause);
    watch.redirect(t, redirect.cause);
    fe.redirect(t, redirect.pc);
  endfunction

  // Choose the inputs of the next cycle
  function void cycle_end();
    lsu.choose_results();
    for (int t = 0; t < cfg.threads; t++) begin
      lsu.choose_thread_inputs(t);
      sb.record_irq(t, lsu.irq_out[t]);
    end
`ifdef RKS_FP
    fp.choose_results();
`endif
    fe.choose_slots();
    flow.snapshot();
    log.cycle++;
  endfunction

  function void drive();
    fe.drive();
    lsu.drive();
`ifdef RKS_FP
    fp.drive();
`endif
  endfunction

  // Reset holds every valid output low
  function void check_reset_outputs();
    bit bad;
    bad = lsu_vif.ld_valid || lsu_vif.st_valid || lsu_vif.lsu_squash.valid ||
          (|trace_vif.cmt_valid) || apb_vif.pready || apb_vif.pslverr ||
          trace_vif.rename_trace.valid;
    for (int t = 0; t < NUM_THREADS; t++) begin
      bad |= fe_vif.redirect[t].valid || (lsu_vif.st_release[t] != '0) ||
             (fe_vif.dec_credit[t] != '0);
    end
    for (int p = 0; p < NUM_WB_TRACE; p++) bad |= trace_vif.wb_trace[p].valid;
`ifdef RKS_FP
    bad |= |fp_vif.fp_valid;
`endif
    if (bad) begin
      $display("ERROR: cycle %0d: a valid output is high during reset", cycle);
      port_errors++;
    end
  endfunction

  // One clock: reset or the models' cycle, then the APB requester
  function void step();
    if (reset_cycles > 0) begin
      // Check outputs only once the reset asserted at an earlier edge has taken effect
      if (!rst_n) check_reset_outputs();
      rst_n = 1'b0;
      sys.rst_n = 1'b0;
      fe.drive_idle();
      lsu.drive_idle();
`ifdef RKS_FP
      fp.drive_idle();
`endif
      if (reset_cycles == 1) begin
        reset_models();
        cycle_end();
        drive();
        rst_n = 1'b1;
        sys.rst_n = 1'b1;
      end
      reset_cycles--;
    end else begin
      sample ();
      cycle_end();
      drive();
      cycle++;
    end

    // Start transfers only outside reset, the first one in the first cycle after it
    apb.cycle = cycle;
    if (rst_n) begin
      apb.step();
    end else begin
      apb.idle();
    end
  endfunction

  function void reset_now();
    reset_cycles = 4;
  endfunction

  function longint since_commit();
    return sb.since_commit();
  endfunction

  function bit done();
    return sb.all_done();
  endfunction

  function int errors();
    return log.errors;
  endfunction

  function void report();
    longint total;
    watch.report();
`ifdef RKS_FP
    fp.report();
`endif
    total = sb.report_threads();
    $display("INFO: %0d commits in %0d cycles, %.3f commits a cycle", total, log.cycle,
             log.cycle != 0 ? real'(total) / real'(log.cycle) : 0.0);
    stats.report();
    $display("INFO: loads missed %0d, fills %0d, stores released %0d, violations raised %0d",
             lsu.misses_sent, lsu.fills_sent, lsu.releases, lsu.violations);
    lsu.report_fill_pending();
    if (lsu.gap_violations != 0) begin
      log.error($sformatf(
                "%0d times the load port stayed busy for %0d cycles after fill pending",
                lsu.gap_violations,
                cfg.fill_gap
                ));
    end
    stats.report_recovery();
    older.report();
  endfunction
endclass
