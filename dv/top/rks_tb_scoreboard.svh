// Rakvere-SMT commit scoreboard

typedef struct packed {
  bit [63:0] addr;
  int        size;
  bit [63:0] data;
} rks_tb_store_t;

class rks_tb_scoreboard;
  localparam int STORE_FIFO = 256;

  virtual rks_tb_trace_if vif;
  rks_tb_cfg              cfg;
  rks_tb_log              log;
  rks_tb_fe               fe;
  rks_tb_lsu              lsu;
  rks_tb_flow             flow;
`ifdef RKS_FP
  rks_tb_fp fp;
`endif

  // Thread state
  bit                   used           [NUM_THREADS];
  bit                   done           [NUM_THREADS];
  bit            [63:0] tohost_value   [NUM_THREADS];
  longint               commits        [NUM_THREADS];
  longint               first_commit   [NUM_THREADS];
  longint               done_cycle     [NUM_THREADS];
  longint               last_commit    [NUM_THREADS];
  bit            [ 2:0] irq_history    [NUM_THREADS] [IRQ_HISTORY];
  rks_tb_store_t        expected       [NUM_THREADS] [          $];
  rks_tb_store_t        seen           [NUM_THREADS] [          $];
  longint               measure_commits[NUM_THREADS];

  // Last value written to each physical register
  bit            [63:0] prf            [          2] [   MAX_PREG];

  // Committed map of every thread, and the thread and register holding each
  // physical register in it, or -1
  int                   committed_map  [NUM_THREADS] [          2] [32];
  int                   holder         [          2] [   MAX_PREG];

  function new(virtual rks_tb_trace_if vif, rks_tb_cfg cfg, rks_tb_log log);
    this.vif = vif;
    this.cfg = cfg;
    this.log = log;
  endfunction

  function void reset();
    for (int t = 0; t < NUM_THREADS; t++) begin
      used[t] = t < cfg.threads && cfg.programs[t] != "";
      done[t] = 1'b0;
      tohost_value[t] = '0;
      commits[t] = 0;
      first_commit[t] = 0;
      done_cycle[t] = 0;
      last_commit[t] = 0;
      for (int i = 0; i < IRQ_HISTORY; i++) irq_history[t][i] = '0;
      expected[t].delete();
      seen[t].delete();
      measure_commits[t] = 0;
    end
    reset_maps();
  endfunction

  // Thread t maps x1 to x31 from register t x 31 and f0 to f31 from t x 32
  function void reset_maps();
    for (int c = 0; c < 2; c++) begin
      for (int p = 0; p < MAX_PREG; p++) holder[c][p] = -1;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int a = 0; a < 32; a++) begin
        committed_map[t][RC_INT][a] = a == 0 ? -1 : t * NUM_AREG_INT + a - 1;
        committed_map[t][RC_FP][a]  = HAS_FP ? t * NUM_AREG_FP + a : -1;
        if (a != 0) holder[RC_INT][committed_map[t][RC_INT][a]] = t * 32 + a;
        if (HAS_FP) holder[RC_FP][committed_map[t][RC_FP][a]] = t * 32 + a;
      end
    end
  endfunction

  // A new committed register must not be in any committed map, because a
  // register is exactly one of free, committed and in-flight destination
  function void commit_mapping(int t, reg_class_e rclass, int areg, int preg, bit [63:0] pc);
    int old;
    int held;
    held = holder[rclass][preg];
    if (held >= 0) begin
      log.error($sformatf(
                "thread %0d pc 0x%0h: %s register %0d committed for %s%0d is still the committed register of thread %0d %s%0d",
                t,
                pc,
                either(
                    rclass == RC_INT, "integer", "FP"
                ),
                preg,
                either(
                    rclass == RC_INT, "x", "f"
                ),
                areg,
                held / 32,
                either(
                    rclass == RC_INT, "x", "f"
                ),
                held % 32
                ));
    end
    old = committed_map[t][rclass][areg];
    if (old >= 0 && holder[rclass][old] == t * 32 + areg) holder[rclass][old] = -1;
    committed_map[t][rclass][areg] = preg;
    holder[rclass][preg] = t * 32 + areg;
  endfunction

  // Once every program ended, FREE must show every register outside the
  // committed maps, so none was lost or freed twice
  function void check_free(bit [31:0] free);
    int int_free;
    int fp_free;
    int_free = NUM_PREG_INT - NUM_THREADS * NUM_AREG_INT;
    fp_free  = HAS_FP ? NUM_PREG_FP - NUM_THREADS * NUM_AREG_FP : 0;
    $display("INFO: free registers at the end: %0d integer, %0d FP, expected %0d and %0d",
             free[15:0], free[31:16], int_free, fp_free);
    if (int'(free[15:0]) != int_free || int'(free[31:16]) != fp_free) begin
      log.error($sformatf(
                "FREE reads %0d integer and %0d FP registers at the end, expected %0d and %0d",
                free[15:0],
                free[31:16],
                int_free,
                fp_free
                ));
    end
  endfunction

  function void writeback(wb_t wb);
    if (wb.valid && int'(wb.preg) < MAX_PREG) prf[wb.rclass][wb.preg] = wb.data;
  endfunction

  function bit [2:0] irq_seen(int t);
    bit [2:0] lines = '0;
    for (int i = 0; i < IRQ_HISTORY; i++) lines |= irq_history[t][i];
    return lines;
  endfunction

  function void record_irq(int t, bit [2:0] lines);
    irq_history[t][log.cycle%IRQ_HISTORY] = lines;
  endfunction

  // Compare released stores with committed ones, in order
  function void check_stores(int t);
    rks_tb_store_t want;
    rks_tb_store_t got;
    while (expected[t].size() > 0 && seen[t].size() > 0) begin
      want = expected[t].pop_front();
      got  = seen[t].pop_front();
      if (want.addr != got.addr || want.size != got.size || want.data != got.data) begin
        log.error($sformatf(
                  "thread %0d store release: expected %0d bytes 0x%h at 0x%0h, released %0d bytes 0x%h at 0x%0h",
                  t,
                  1 << want.size,
                  want.data,
                  want.addr,
                  1 << got.size,
                  got.data,
                  got.addr
                  ));
      end
    end
  endfunction

  function void store_seen(int t, bit [63:0] addr, int size, bit [63:0] data);
    if (seen[t].size() == STORE_FIFO) begin
      log.error($sformatf("thread %0d released stores overflow the check queue", t));
      return;
    end
    seen[t].push_back('{addr: addr, size: size, data: data});
  endfunction

  // Step the thread's model for one commit slot and compare
  function void commit(commit_trace_t c);
    int        t;
    bit [63:0] pc;
    int        code;
    int        line;
    longint step_pc, cause, rd_value, store_addr, store_data, tohost;
    int insn, uclass, trap, rd, rd_volatile, store, store_size, step_done;
    longint frd_value;
    int frd_valid, frd, fflags, fp_op, fp_rm;
    bit [63:0] value;
    bit [11:0] csr;

    t  = int'(c.tid);
    pc = c.pc;
    if (t >= cfg.threads || !used[t]) begin
      log.error($sformatf("commit of idle thread %0d at pc 0x%0h", t, pc));
      return;
    end
    if (done[t]) begin
      log.error($sformatf("thread %0d commits pc 0x%0h after its end", t, pc));
      return;
    end
    if (commits[t] == 0) first_commit[t] = log.cycle;
    commits[t]++;
    if (!c.trap && cfg.measure_cycles > 0 && log.cycle >= cfg.measure_from &&
        log.cycle < longint'(cfg.measure_from) + cfg.measure_cycles) begin
      measure_commits[t]++;
    end
    last_commit[t] = log.cycle;
    lsu.retire(t, int'(c.robid));

    if (c.trap) flow.commit(t, pc, c);

    // Interrupt: the line was high lately and the model had it enabled
    if (c.trap && c.cause[5]) begin
      code = int'(c.cause[4:0]);
      line = code == IRQ_EXTERNAL_M ? 2 : code == IRQ_SOFTWARE_M ? 1 : code == IRQ_TIMER_M ? 0 : -1;
      if (pc != 64'(tb_dpi_pc(t))) begin
        log.error($sformatf(
                  "thread %0d interrupt at pc 0x%0h, model pc 0x%0h", t, pc, 64'(tb_dpi_pc(t))));
      end
      if (line < 0 || !irq_seen(t) [line]) begin
        log.error($sformatf("thread %0d took interrupt %0d that was not pending", t, code));
      end
      if (line >= 0 && tb_dpi_irq_enabled(t, code) == 0) begin
        log.error($sformatf("thread %0d took interrupt %0d while disabled", t, code));
      end
      tb_dpi_interrupt(t, code);
      return;
    end

    tb_dpi_step(t, step_pc, insn, uclass, trap, cause, rd, rd_value, rd_volatile, store, store_addr,
                store_size, store_data, step_done, tohost, frd_valid, frd, frd_value, fflags, fp_op,
                fp_rm);
    if (pc != 64'(step_pc)) begin
      log.error($sformatf("thread %0d commit pc 0x%0h, expected 0x%0h", t, pc, 64'(step_pc)));
      return;
    end
    if (c.trap) begin
      if (trap == 0 || 64'(cause) != 64'(c.cause[4:0])) begin
        log.error($sformatf(
                  "thread %0d pc 0x%0h: trap cause %0d, expected %s %0d",
                  t,
                  pc,
                  c.cause,
                  either(
                      trap != 0, "cause", "no trap"
                  ),
                  64'(cause)
                  ));
      end
      return;
    end
    if (trap != 0) begin
      log.error($sformatf("thread %0d pc 0x%0h retired, expected trap cause %0d", t, pc, 64'(cause)
                ));
      return;
    end
    flow.commit(t, pc, c);
`ifdef RKS_FP
    fp.commit(t, int'(c.robid), pc, uclass, fp_op, fp_rm, fflags);
`endif
    if (fe.release_hold(t, pc, 64'(tb_dpi_pc(t)))) flow.injected_seen[t] = 1'b0;

    // Destination: counters and mip come from the block, mip showing only its lines
    if (frd_valid != 0) begin
      value = prf[RC_FP][c.preg];
      if (!c.dst_valid || c.rclass != RC_FP || int'(c.areg) != frd) begin
        log.error($sformatf(
                  "thread %0d pc 0x%0h: destination %s class %0d register %0d, expected f%0d",
                  t,
                  pc,
                  either(
                      c.dst_valid, "valid", "missing"
                  ),
                  c.rclass,
                  c.areg,
                  frd
                  ));
      end else if (value != 64'(frd_value)) begin
        log.error(
            $sformatf(
            "thread %0d pc 0x%0h: f%0d = 0x%h, expected 0x%h", t, pc, frd, value, 64'(frd_value)));
      end
    end else if (rd != 0) begin
      value = prf[RC_INT][c.preg];
      if (!c.dst_valid || c.rclass != RC_INT || int'(c.areg) != rd) begin
        log.error($sformatf(
                  "thread %0d pc 0x%0h: destination %s x%0d, expected x%0d",
                  t,
                  pc,
                  either(
                      c.dst_valid, "valid", "missing"
                  ),
                  c.areg,
                  rd
                  ));
      end else if (rd_volatile != 0) begin
        csr = insn[31:20];
        if (csr == 12'h344 && (value & ~64'h888) != 0) begin
          log.error($sformatf("thread %0d pc 0x%0h: mip reads 0x%h", t, pc, value));
        end
        tb_dpi_set_x(t, rd, value);
      end else if (value != 64'(rd_value)) begin
        log.error($sformatf(
                  "thread %0d pc 0x%0h: x%0d = 0x%h, expected 0x%h", t, pc, rd, value, 64'(rd_value)
                  ));
      end
    end else if (c.dst_valid && !(c.rclass == RC_INT && c.areg == 0)) begin
      log.error($sformatf("thread %0d pc 0x%0h: unexpected destination x%0d", t, pc, c.areg));
    end
    if (c.dst_valid && !(c.rclass == RC_INT && c.areg == 0)) begin
      commit_mapping(t, c.rclass, int'(c.areg), int'(c.preg), pc);
    end
    if (c.store != (uclass == UC_STORE)) begin
      log.error(
          $sformatf(
          "thread %0d pc 0x%0h: store flag %0d, expected %0d", t, pc, c.store, uclass == UC_STORE));
    end
    if (store != 0 && uclass == UC_STORE) begin
      if (expected[t].size() == STORE_FIFO) begin
        log.error($sformatf("thread %0d expected stores overflow the check queue", t));
      end else begin
        expected[t].push_back('{addr: store_addr, size: store_size, data: store_data});
      end
      check_stores(t);
    end
    if (step_done != 0) begin
      done[t] = 1'b1;
      done_cycle[t] = log.cycle;
      tohost_value[t] = tohost;
      $display("INFO: cycle %0d: thread %0d wrote tohost 0x%0h after %0d commits", log.cycle, t,
               64'(tohost), commits[t]);
    end
  endfunction

  function longint since_commit();
    longint last = 0;
    for (int t = 0; t < cfg.threads; t++) begin
      if (last_commit[t] > last) last = last_commit[t];
    end
    return log.cycle - last;
  endfunction

  function bit all_done();
    for (int t = 0; t < cfg.threads; t++) begin
      if (!used[t]) continue;
      if (!done[t] || expected[t].size() != 0 || seen[t].size() != 0 ||
          lsu.sq_drain[t] != lsu.sq_release[t]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function longint span(int t);
    return done[t] ? done_cycle[t] - first_commit[t] + 1 : log.cycle - first_commit[t] + 1;
  endfunction

  function real ipc(int t);
    return commits[t] != 0 ? real'(commits[t]) / real'(span(t)) : 0.0;
  endfunction

  // Per-thread lines of the report, and what must be left once a program ended
  function longint report_threads();
    longint total = 0;
    for (int t = 0; t < cfg.threads; t++) begin
      if (!used[t]) continue;
      total += commits[t];
      $display(
          "INFO: thread %0d: %0d commits in %0d cycles, %.3f commits a cycle%s, %0d cycles with uops ready but no decode credit",
          t, commits[t], span(t), real'(commits[t]) / real'(span(t)), either(
          done[t], "", " (not finished)"), fe.credit_starved[t]);
      if (done[t] && tohost_value[t] != 1) begin
        log.error($sformatf("thread %0d program reported failure code %0d", t, tohost_value[t] >> 1
                  ));
      end
      if (done[t]) begin
        if (fe.credits[t] != cfg.rb_depth) begin
          log.error($sformatf(
                    "thread %0d holds %0d of %0d decode credits at the end",
                    t,
                    fe.credits[t],
                    cfg.rb_depth
                    ));
        end
        if (lsu.live_loads(t) != 0) begin
          log.error($sformatf(
                    "thread %0d has %0d issued loads that never committed or were squashed",
                    t,
                    lsu.live_loads(
                        t
                    )
                    ));
        end
      end
      if (expected[t].size() != 0 || seen[t].size() != 0) begin
        log.error($sformatf(
                  "thread %0d: %0d committed stores never released, %0d released stores never committed",
                  t,
                  expected[t].size(),
                  seen[t].size()
                  ));
      end
    end
    return total;
  endfunction
endclass
