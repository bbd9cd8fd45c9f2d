// Rakvere-SMT older-jump recovery watcher

// Mispredict recoveries of a thread whose older jump resolves correctly after
// the mispredict. A jump's resolution cycle is taken from its link write on
// ALU0's write port, which the writeback trace shows in the cycle after EX.
class rks_tb_older;
  localparam int MAX_OFFSET = 6;
  localparam int MAX_LATENCY = 8;

  virtual rks_tb_fe_if    fe_vif;
  virtual rks_tb_trace_if trace_vif;
  rks_tb_cfg              cfg;
  rks_tb_log              log;
  rks_tb_stats            stats;

  // One record per mispredict redirect, in the order seen
  longint                 redirect_cycle[           $];
  int                     redirect_tid  [           $];
  int                     latency       [           $];
  bit                     on_time       [           $];
  int                     older_offset  [           $];
  int                     r4_tid        [           $];
  int                     open_record   [ NUM_THREADS];
  longint                 alu0_write    [    MAX_PREG];

  // Figures by the older jump's resolution cycle after R
  longint                 by_offset     [MAX_OFFSET+1] [MAX_LATENCY+1];
  longint                 r4_other      [MAX_OFFSET+1];
  longint                 r4_none       [MAX_OFFSET+1];
  longint                 jumps_matched;

  function new(virtual rks_tb_fe_if fe_vif, virtual rks_tb_trace_if trace_vif, rks_tb_cfg cfg,
               rks_tb_log log);
    this.fe_vif = fe_vif;
    this.trace_vif = trace_vif;
    this.cfg = cfg;
    this.log = log;
  endfunction

  function bit enabled();
    return cfg.min_older_jumps >= 0;
  endfunction

  // Close the records of the run so far, since a reset drops what is in flight
  function void reset();
    for (int t = 0; t < NUM_THREADS; t++) open_record[t] = -1;
    for (int p = 0; p < MAX_PREG; p++) alu0_write[p] = -1;
  endfunction

  function void sample ();
    rn1_sum_t                         rename;
    wb_t           [NUM_WB_TRACE-1:0] wb;
    logic          [COMMIT_WIDTH-1:0] cmt_valid;
    commit_trace_t [COMMIT_WIDTH-1:0] cmt;
    redirect_t                        redirect;
    longint                           now;
    int                               t;
    int                               r;

    if (!enabled()) return;
    now = log.cycle;

    // Close a recovery at its thread's first rename, as the recovery statistics do
    rename = trace_vif.cb.rename_trace;
    if (rename.valid && rename.count != 0) begin
      t = int'(rename.tid);
      r = open_record[t];
      if (r >= 0 && now > redirect_cycle[r]) begin
        latency[r] = int'(now - redirect_cycle[r]);
        on_time[r] = stats.presented_on_time[t];
        open_record[t] = -1;
      end
    end

    // Note the thread renamed in R + 4 of every recent recovery
    for (int i = redirect_cycle.size() - 1; i >= 0 && redirect_cycle[i] + 4 >= now; i--) begin
      if (redirect_cycle[i] + 4 == now) r4_tid[i] = rename.valid ? int'(rename.tid) : -1;
    end

    // Keep the cycle of the last ALU0 write of every integer register
    wb = trace_vif.cb.wb_trace;
    if (wb[0].valid && wb[0].rclass == RC_INT) alu0_write[int'(wb[0].preg)] = now;

    // Match each retired jump with a link to the thread's last mispredict before it resolved
    cmt_valid = trace_vif.cb.cmt_valid;
    cmt = trace_vif.cb.cmt;
    for (int s = 0; s < COMMIT_WIDTH; s++) begin
      if (cmt_valid[s] && !cmt[s].trap && cmt[s].dst_valid && cmt[s].rclass == RC_INT && is_jalr(
              cmt[s].pc
          )) begin
        match_jump(int'(cmt[s].tid), alu0_write[int'(cmt[s].preg)]);
      end
    end

    // Open a record at every mispredict redirect
    for (int u = 0; u < NUM_THREADS; u++) begin
      redirect = fe_vif.cb.redirect[u];
      if (!redirect.valid || redirect.cause != RDR_MISPREDICT) continue;
      redirect_cycle.push_back(now);
      redirect_tid.push_back(u);
      latency.push_back(-1);
      on_time.push_back(1'b0);
      older_offset.push_back(0);
      r4_tid.push_back(-1);
      open_record[u] = redirect_cycle.size() - 1;
    end
  endfunction

  static function bit is_jalr(bit [63:0] pc);
    int rvc, insn, uclass, op, word, size, usign, rm, src1, src2, src3, dst, imm_valid, imm;
    int exc_valid, exc_cause, serialize, ckpt_req;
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
      return 1'b0;
    end
    return uclass == int'(UC_JALR);
  endfunction

  // The jump resolved in EX one cycle before its write. A redirect in D shows a
  // resolution in D - 1, so the jump resolved write - D cycles after R. A jump
  // renamed after the redirect resolves later than MAX_OFFSET cycles after R,
  // so a match within it is a jump older than the mispredicted branch.
  function void match_jump(int t, longint write);
    int offset;
    if (write < 0) return;
    for (int i = redirect_cycle.size() - 1; i >= 0; i--) begin
      if (redirect_tid[i] != t || redirect_cycle[i] >= write) continue;
      offset = int'(write - redirect_cycle[i]);
      if (offset <= MAX_OFFSET) begin
        older_offset[i] = offset;
        jumps_matched++;
      end
      return;
    end
  endfunction

  // Recoveries by the cycle of the older jump's resolution. ALU0 selects no
  // branch or jump of the thread in its squash cycle R + 1, so no older jump
  // resolves in R + 3, and one that was ready then resolves in R + 4.
  function void report();
    string  text;
    longint reached;
    longint late;
    longint held_cycle;
    if (!enabled()) return;
    held_cycle = 0;
    for (int i = 0; i < redirect_cycle.size(); i++) held_cycle += longint'(older_offset[i] == 3);
    for (int i = 0; i < redirect_cycle.size(); i++) begin
      if (latency[i] < 0 || !on_time[i]) continue;
      by_offset[older_offset[i]][latency[i]<MAX_LATENCY?latency[i] : MAX_LATENCY]++;
      if (r4_tid[i] < 0) r4_none[older_offset[i]]++;
      else if (r4_tid[i] != redirect_tid[i]) r4_other[older_offset[i]]++;
    end
    $display("INFO: older jumps: %0d retired jumps matched to a younger mispredict of their thread",
             jumps_matched);
    for (int d = 0; d <= MAX_OFFSET; d++) begin
      text = "";
      for (int l = 0; l <= MAX_LATENCY; l++) begin
        if (by_offset[d][l] != 0)
          text = {
            text, $sformatf(" %0d%s x%0d", l, either(l == MAX_LATENCY, "+", ""), by_offset[d][l])
          };
      end
      if (text == "") continue;
      $display(
          "INFO: older jumps: %s: recovery latency%s; RN1 in R + 4 by another thread x%0d, by none x%0d",
          either(d == 0, "no older jump resolving", $sformatf("older jump resolving in R + %0d", d)
          ), text, r4_other[d], r4_none[d]);
    end
    reached = 0;
    late = 0;
    for (int l = 0; l <= MAX_LATENCY; l++) begin
      reached += by_offset[4][l];
      if (l > 4) late += by_offset[4][l];
    end
    $display("INFO: target: %0d older jumps resolving in R + 3, required none", held_cycle);
    $display(
        "INFO: target: %0d recoveries with an older jump resolving correctly in R + 4, %0d of them renamed after R + 4, required at least %0d",
        reached, late, cfg.min_older_jumps);
    if (held_cycle != 0) begin
      log.error("an older jump resolved in R + 3, so ALU0 selected it in the squash cycle");
    end
    if (reached < cfg.min_older_jumps) begin
      log.error(
          "too few recoveries with an older jump resolving in R + 4, so the test did not reach its state");
    end
  endfunction
endclass
