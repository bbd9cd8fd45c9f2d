// Rename unit testbench

module tb_rks_rename;
  import rks_pkg::*;
  import tb_rks_rename_model_pkg::*;

  localparam int unsigned NumPhases = 4;
  localparam int unsigned TrafficCycles = 3000;
  localparam int unsigned DrainCycles = 200;
  localparam int unsigned TailCycles = 40;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned WatchdogCycles =
      NumPhases * (TrafficCycles + DrainCycles + TailCycles + ResetCycles + 10) + 100;
  localparam int unsigned MaxReports = 30;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                             clk_i;
  logic                                             rst_ni;
  logic        [RENAME_WIDTH-1:0]                   dec_valid_i;
  dec_uop_t    [RENAME_WIDTH-1:0]                   dec_uop_i;
  logic        [ NUM_THREADS-1:0][    RB_CNT_W-1:0] dec_credit_o;
  rb_need_t    [ NUM_THREADS-1:0][RENAME_WIDTH-1:0] rb_need_o;
  pick_t                                            pick_i;
  preg_t       [RENAME_WIDTH-1:0]                   fl_int_head_i;
  preg_t       [RENAME_WIDTH-1:0]                   fl_fp_head_i;
  logic        [   GRP_CNT_W-1:0]                   fl_int_pop_o;
  logic        [   GRP_CNT_W-1:0]                   fl_fp_pop_o;
  preg_alloc_t [RENAME_WIDTH-1:0]                   alloc_o;
  robid_t      [ NUM_THREADS-1:0]                   rob_tail_i;
  part_t       [ NUM_THREADS-1:0]                   part_i;
  lq_idx_t     [ NUM_THREADS-1:0]                   lq_tail_i;
  sq_idx_t     [ NUM_THREADS-1:0]                   sq_tail_i;
  tmask_t                                           sq_any_i;
  tmask_t                                           ckpt_avail_i;
  ckpt_id_t                                         ckpt_next_id_i;
  ckpt_take_t                                       ckpt_take_o;
  rn1_sum_t                                         rn1_sum_o;
  rn_uop_t     [RENAME_WIDTH-1:0]                   ds_uop_o;
  squash_t                                          squash_i;
  restore_t                                         restore_i;
  walk_t       [  WALK_WIDTH-1:0]                   walk_i;
  map_copy_t                                        map_copy_i;

  rks_rename u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dec_valid_i   (dec_valid_i),
      .dec_uop_i     (dec_uop_i),
      .dec_credit_o  (dec_credit_o),
      .rb_need_o     (rb_need_o),
      .pick_i        (pick_i),
      .pick_thread_i (tmask_t'(pick_i.valid) << pick_i.tid),
      .fl_int_head_i (fl_int_head_i),
      .fl_fp_head_i  (fl_fp_head_i),
      .fl_int_pop_o  (fl_int_pop_o),
      .fl_fp_pop_o   (fl_fp_pop_o),
      .alloc_o       (alloc_o),
      .rob_tail_i    (rob_tail_i),
      .part_i        (part_i),
      .lq_tail_i     (lq_tail_i),
      .sq_tail_i     (sq_tail_i),
      .sq_any_i      (sq_any_i),
      .ckpt_avail_i  (ckpt_avail_i),
      .ckpt_next_id_i(ckpt_next_id_i),
      .ckpt_take_o   (ckpt_take_o),
      .rn1_sum_o     (rn1_sum_o),
      .ds_uop_o      (ds_uop_o),
      .squash_i      (squash_i),
      .restore_i     (restore_i),
      .walk_i        (walk_i),
      .map_copy_i    (map_copy_i)
  );

  // ---------------------------------------------------------------------------
  // Clock and watchdog
  // ---------------------------------------------------------------------------
  int unsigned cycle;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL watchdog: %0d cycles without finishing", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  rename_model model;
  int unsigned errors;
  int unsigned fe_credit           [ NUM_THREADS];
  int unsigned seq                 [ NUM_THREADS];
  rn_uop_t     exp_ds              [RENAME_WIDTH];
  tid_t        last_pick_tid;

  // Knobs of the running phase, in percent
  int unsigned dec_rate;
  int unsigned pick_rate;
  int unsigned squash_rate;
  int unsigned small_regs;
  logic        traffic_on;
  logic        squash_on;

  // Walk engine stand-in
  logic        walk_active;
  tid_t        walk_tid;
  int unsigned walk_left;
  logic        walk_map_write;

  // Event counts
  int unsigned n_groups;
  int unsigned n_uops;
  int unsigned n_same_thread;
  int unsigned n_bypass;
  int unsigned n_in_group;
  int unsigned n_take;
  int unsigned n_ckpt_none;
  int unsigned n_squash            [           3];
  int unsigned n_discard;
  int unsigned n_rn1_kill;
  int unsigned n_walk_slots;
  int unsigned n_restore_over_walk;
  int unsigned n_dropped_slots;
  int unsigned n_resets;
  int unsigned n_credit_checks;
  int unsigned n_reuse;

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  function automatic void report(string msg);
    errors++;
    if (errors <= MaxReports) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic int unsigned rnd(int unsigned n);
    return (n == 0) ? 0 : $urandom_range(n - 1, 0);
  endfunction

  function automatic logic chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  function automatic areg_t gen_areg(logic is_dst);
    areg_t a;
    a.valid  = chance(is_dst ? 80 : 75);
    a.rclass = (HAS_FP && chance(25)) ? RC_FP : RC_INT;
    if (a.rclass == RC_FP) begin
      a.idx = areg_idx_t'(chance(small_regs) ? rnd(5) : rnd(32));
    end else begin
      a.idx = areg_idx_t'(chance(small_regs) ? rnd(5) : rnd(NUM_AREG_INT + 1));
    end
    return a;
  endfunction

  function automatic dec_uop_t gen_uop(tid_t t);
    dec_uop_t u;
    int unsigned c;
    u = '0;
    u.tid = t;
    u.pc = (64'(t) << 48) | (64'(seq[t]) << 2);
    seq[t]++;
    u.rvc = chance(20);
    u.insn = $urandom;
    c = rnd(15);
    if (!HAS_FP && (c >= 11) && (c <= 13)) c = 0;
    u.uclass = uop_class_e'(c);
    u.op = 5'($urandom);
    u.word = chance(30);
    u.size = mem_size_e'(rnd(4));
    u.usign = chance(50);
    u.rm = 3'($urandom);
    u.src1 = gen_areg(1'b0);
    u.src2 = gen_areg(1'b0);
    u.src3 = gen_areg(1'b0);
    u.dst = gen_areg(1'b1);
    u.imm_valid = chance(40);
    u.imm = $urandom;
    u.pred_npc = {$urandom, $urandom};
    u.exc_valid = chance(3);
    u.exc_cause = EXC_ILLEGAL_INSN;
    u.serialize = (u.uclass inside {UC_CSR, UC_SYSTEM, UC_AMO});
    u.ckpt_req = (u.uclass inside {UC_BRANCH, UC_JALR});
    return u;
  endfunction

  function automatic preg_t rnd_preg(reg_class_e rclass);
    return preg_t'((rclass == RC_FP && HAS_FP) ? rnd(NUM_PREG_FP) : rnd(NUM_PREG_INT));
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  function automatic void check_pr(string what, int k, pr_t got, pr_t exp);
    if (got.valid !== exp.valid) begin
      report($sformatf("slot %0d %s valid %0b, expected %0b", k, what, got.valid, exp.valid));
    end else if (exp.valid && (got.rclass !== exp.rclass || got.preg !== exp.preg)) begin
      report($sformatf(
             "slot %0d %s class %0d preg %0d, expected class %0d preg %0d",
             k,
             what,
             got.rclass,
             got.preg,
             exp.rclass,
             exp.preg
             ));
    end
  endfunction

  function automatic void check_ds(int k, rn_uop_t got, rn_uop_t exp);
    rn_uop_t g;
    rn_uop_t e;
    if (got.valid !== exp.valid) begin
      report($sformatf("DS slot %0d valid %0b, expected %0b", k, got.valid, exp.valid));
      return;
    end
    if (!exp.valid) return;
    check_pr("psrc1", k, got.psrc1, exp.psrc1);
    check_pr("psrc2", k, got.psrc2, exp.psrc2);
    check_pr("psrc3", k, got.psrc3, exp.psrc3);
    check_pr("pdst", k, got.pdst, exp.pdst);
    for (int j = 0; j < 3; j++) begin
      logic src_valid;
      src_valid = (j == 0) ? exp.psrc1.valid : (j == 1) ? exp.psrc2.valid : exp.psrc3.valid;
      if (src_valid && got.src_in_group[j] !== exp.src_in_group[j]) begin
        report($sformatf(
               "DS slot %0d src_in_group[%0d] %0b, expected %0b (pc %h)",
               k,
               j,
               got.src_in_group[j],
               exp.src_in_group[j],
               exp.pc
               ));
      end
    end
    if (exp.pdst.valid && got.pdst_old !== exp.pdst_old) begin
      report($sformatf(
             "DS slot %0d pdst_old %0d, expected %0d (pc %h)", k, got.pdst_old, exp.pdst_old, exp.pc
             ));
    end
    if (got.adst.valid !== exp.adst.valid ||
        (exp.adst.valid && (got.adst.rclass !== exp.adst.rclass ||
                            got.adst.idx !== exp.adst.idx))) begin
      report($sformatf("DS slot %0d adst %p, expected %p", k, got.adst, exp.adst));
    end
    if (exp.ckpt_valid && got.ckpt_id !== exp.ckpt_id) begin
      report($sformatf("DS slot %0d ckpt_id %0d, expected %0d", k, got.ckpt_id, exp.ckpt_id));
    end

    // Compare the remaining fields in one go
    g = got;
    e = exp;
    g.psrc1 = '0;
    g.psrc2 = '0;
    g.psrc3 = '0;
    g.pdst = '0;
    g.src_in_group = '0;
    g.pdst_old = '0;
    g.adst = '0;
    g.ckpt_id = '0;
    e.psrc1 = '0;
    e.psrc2 = '0;
    e.psrc3 = '0;
    e.pdst = '0;
    e.src_in_group = '0;
    e.pdst_old = '0;
    e.adst = '0;
    e.ckpt_id = '0;
    if (g !== e) begin
      report($sformatf("DS slot %0d fields differ:\n  got %p\n  exp %p", k, g, e));
    end
  endfunction

  task automatic check_registered_outputs(logic in_reset);
    for (int t = 0; t < NUM_THREADS; t++) begin
      int unsigned exp_credit;
      exp_credit = in_reset ? 0 : model.credit_next[t];
      if (dec_credit_o[t] !== RB_CNT_W'(exp_credit)) begin
        report($sformatf("thread %0d credit %0d, expected %0d", t, dec_credit_o[t], exp_credit));
      end
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        logic exp_valid;
        exp_valid = !in_reset && (k < model.buffer_count[t]);
        if (rb_need_o[t][k].valid !== exp_valid) begin
          report(
              $sformatf(
              "thread %0d need %0d valid %0b, expected %0b", t, k, rb_need_o[t][k].valid, exp_valid
              ));
        end else if (exp_valid && rb_need_o[t][k] !== rename_model::need_of(
                model.buffer[t][k]
            )) begin
          report($sformatf(
                 "thread %0d need %0d is %p, expected %p",
                 t,
                 k,
                 rb_need_o[t][k],
                 rename_model::need_of(
                     model.buffer[t][k]
                 )
                 ));
        end
      end
    end
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      rn_uop_t exp;
      exp = in_reset ? '0 : exp_ds[k];
      check_ds(k, ds_uop_o[k], exp);
    end
  endtask

  task automatic check_rn1_outputs(rn1_result r);
    if (fl_int_pop_o !== GRP_CNT_W'(r.int_pops) || fl_fp_pop_o !== GRP_CNT_W'(r.fp_pops)) begin
      report(
          $sformatf(
          "pops int %0d fp %0d, expected %0d %0d", fl_int_pop_o, fl_fp_pop_o, r.int_pops, r.fp_pops
          ));
    end
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (alloc_o[k].valid !== r.alloc[k].valid ||
          (r.alloc[k].valid && alloc_o[k] !== r.alloc[k])) begin
        report($sformatf("alloc %0d is %p, expected %p", k, alloc_o[k], r.alloc[k]));
      end
    end
    if (rn1_sum_o.valid !== r.valid ||
        (r.valid && (rn1_sum_o.tid !== r.tid || rn1_sum_o.count !== GRP_CNT_W'(r.count) ||
                    rn1_sum_o.loads !== GRP_CNT_W'(r.loads) ||
                    rn1_sum_o.stores !== GRP_CNT_W'(r.stores)))) begin
      report($sformatf(
             "rn1_sum %p, expected valid %0b tid %0d count %0d loads %0d stores %0d",
             rn1_sum_o,
             r.valid,
             r.tid,
             r.count,
             r.loads,
             r.stores
             ));
    end
    if (ckpt_take_o.valid !== r.take.valid) begin
      report($sformatf("ckpt_take valid %0b, expected %0b", ckpt_take_o.valid, r.take.valid));
    end else if (r.take.valid) begin
      ckpt_take_t got;
      got = ckpt_take_o;
      if (!HAS_FP) got.fp_map = '0;
      if (got.int_map !== r.take.int_map) begin
        for (int i = 0; i < NUM_AREG_INT; i++) begin
          if (got.int_map[i] !== r.take.int_map[i]) begin
            report(
                $sformatf(
                "ckpt_take x%0d maps to %0d, expected %0d", i + 1, got.int_map[i], r.take.int_map[i]
                ));
          end
        end
      end
      if (got.fp_map !== r.take.fp_map) begin
        report("ckpt_take FP map differs from the model");
      end
      got.int_map = '0;
      got.fp_map = '0;
      r.take.int_map = '0;
      r.take.fp_map = '0;
      if (got !== r.take) begin
        report($sformatf("ckpt_take %p, expected %p", got, r.take));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // One cycle of stimulus, checks and model update
  // ---------------------------------------------------------------------------
  task automatic run_cycle();
    logic      dec_valid_s    [RENAME_WIDTH];
    dec_uop_t  dec_uop_s      [RENAME_WIDTH];
    walk_t     walk_s         [  WALK_WIDTH];
    preg_t     fl_int_s       [RENAME_WIDTH];
    preg_t     fl_fp_s        [RENAME_WIDTH];
    pick_t     pick_s;
    squash_t   squash_s;
    restore_t  restore_s;
    map_copy_t copy_s;
    rn1_result r;
    logic      walk_now;
    logic      walk_start;
    tid_t      walk_start_tid;
    logic      walk_start_mw;
    logic      walk_cancel;

    @(negedge clk_i);
    check_registered_outputs(1'b0);

    // Return credits to the front end
    for (int t = 0; t < NUM_THREADS; t++) fe_credit[t] += dec_credit_o[t];

    // Choose a squash
    squash_s = '0;
    restore_s = '0;
    copy_s = '0;
    walk_start = 1'b0;
    walk_start_tid = '0;
    walk_start_mw = 1'b0;
    walk_cancel = 1'b0;
    walk_now = walk_active;
    if (squash_on && chance(squash_rate)) begin
      tid_t t;
      int unsigned kind;
      t = tid_t'(rnd(NUM_THREADS));
      if (walk_active && chance(50)) t = walk_tid;
      kind = rnd(4);
      if (walk_active && t != walk_tid) kind = 0;
      squash_s = squash_make(SQ_RESTORE, t, chance(50), robid_t'($urandom), robid_t'($urandom));
      if (kind <= 1) begin
        squash_s.kind = SQ_RESTORE;
        restore_s.valid = 1'b1;
        restore_s.tid = t;
        restore_s.id = ckpt_id_t'($urandom);
        for (int i = 0; i < NUM_AREG_INT; i++) restore_s.int_map[i] = rnd_preg(RC_INT);
        for (int i = 0; i < NUM_AREG_FP; i++) restore_s.fp_map[i] = rnd_preg(RC_FP);
        if (walk_active && t == walk_tid) begin
          walk_cancel = 1'b1;
          walk_now = chance(50);
          if (walk_now) n_restore_over_walk++;
        end
      end else if (kind == 2) begin
        squash_s.kind = SQ_WALK;
        walk_start = 1'b1;
        walk_start_tid = t;
        walk_start_mw = 1'b1;
      end else begin
        squash_s.kind = SQ_TRAP;
        squash_s.all = 1'b1;
        copy_s.valid = 1'b1;
        copy_s.tid = t;
        for (int i = 0; i < NUM_AREG_INT; i++) copy_s.int_map[i] = rnd_preg(RC_INT);
        for (int i = 0; i < NUM_AREG_FP; i++) copy_s.fp_map[i] = rnd_preg(RC_FP);
        walk_start = 1'b1;
        walk_start_tid = t;
        walk_start_mw = 1'b0;
      end
      n_squash[squash_s.kind]++;
    end

    // Drive the running walk
    for (int k = 0; k < WALK_WIDTH; k++) begin
      walk_s[k] = '0;
      if (walk_now && chance(80)) begin
        walk_s[k].valid = 1'b1;
        walk_s[k].tid = walk_tid;
        walk_s[k].map_write = walk_map_write;
        walk_s[k].rclass = (HAS_FP && chance(30)) ? RC_FP : RC_INT;
        if (walk_s[k].rclass == RC_FP) begin
          walk_s[k].areg = areg_idx_t'(chance(small_regs) ? rnd(5) : rnd(32));
        end else begin
          walk_s[k].areg = areg_idx_t'(1 + (chance(small_regs) ? rnd(4) : rnd(NUM_AREG_INT)));
        end
        walk_s[k].preg = rnd_preg(walk_s[k].rclass);
        walk_s[k].preg_old = rnd_preg(walk_s[k].rclass);
        n_walk_slots++;
      end
    end

    // Present decode slots within the credits
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      dec_valid_s[s] = 1'b0;
      dec_uop_s[s]   = '0;
      if (traffic_on && chance(dec_rate)) begin
        tid_t t;
        t = tid_t'(rnd(NUM_THREADS));
        if (fe_credit[t] > 0) begin
          fe_credit[t]--;
          dec_valid_s[s] = 1'b1;
          dec_uop_s[s]   = gen_uop(t);
          if (squash_s.valid && squash_s.tid == t) n_dropped_slots++;
        end
      end
    end

    // Pick a group the way admission would
    pick_s = '0;
    if (chance(pick_rate)) begin
      tid_t        t;
      logic        found;
      int unsigned start;
      found = 1'b0;
      t = last_pick_tid;
      if (!(chance(50) && model.buffer_count[t] > 0 && !(walk_active && walk_tid == t))) begin
        start = rnd(NUM_THREADS);
        for (int i = 0; i < NUM_THREADS; i++) begin
          tid_t c;
          c = tid_t'((start + i) % NUM_THREADS);
          if (!found && model.buffer_count[c] > 0 && !(walk_active && walk_tid == c)) begin
            t = c;
            found = 1'b1;
          end
        end
      end else begin
        found = 1'b1;
      end
      if (found) begin
        int unsigned limit;
        int unsigned n;
        logic        has_ckpt;
        limit = model.buffer_count[t];
        if (limit > RENAME_WIDTH) limit = RENAME_WIDTH;
        if (chance(50)) limit = 1 + rnd(limit);
        n = 0;
        has_ckpt = 1'b0;
        for (int k = 0; k < int'(limit); k++) begin
          rb_need_t need;
          need = rename_model::need_of(model.buffer[t][k]);
          if (need.ckpt && has_ckpt) break;
          has_ckpt |= need.ckpt;
          n++;
          pick_s.int_regs += GRP_CNT_W'(need.int_dst);
          pick_s.fp_regs += GRP_CNT_W'(need.fp_dst);
          if (need.serialize) break;
        end
        pick_s.valid = 1'b1;
        pick_s.tid   = t;
        pick_s.count = GRP_CNT_W'(n);
        for (int k = 0; k < RENAME_WIDTH; k++) pick_s.port[k] = port_e'(rnd(NUM_PORTS));
        last_pick_tid = t;
        if (squash_s.valid && squash_s.tid == t) n_discard++;
        if (model.rn1_valid && model.rn1_tid == t && !(squash_s.valid && squash_s.tid == t)) begin
          n_same_thread++;
          for (int k = 0; k < int'(n); k++) begin
            for (int m = 0; m < int'(model.rn1_count); m++) begin
              rb_need_t pn;
              dec_uop_t pu;
              dec_uop_t cu;
              pn = rename_model::need_of(model.rn1_uop[m]);
              pu = model.rn1_uop[m];
              cu = model.buffer[t][k];
              if ((pn.int_dst || pn.fp_dst) &&
                  ((cu.src1.valid && cu.src1.rclass == pu.dst.rclass && cu.src1.idx == pu.dst.idx) ||
                   (cu.src2.valid && cu.src2.rclass == pu.dst.rclass && cu.src2.idx == pu.dst.idx)))
                n_bypass++;
            end
          end
        end
      end
    end

    // Drive the remaining inputs at random
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      fl_int_s[k] = rnd_preg(RC_INT);
      fl_fp_s[k] = rnd_preg(RC_FP);
      fl_int_head_i[k] = fl_int_s[k];
      fl_fp_head_i[k] = fl_fp_s[k];
      dec_valid_i[k] = dec_valid_s[k];
      dec_uop_i[k] = dec_uop_s[k];
    end
    for (int k = 0; k < WALK_WIDTH; k++) walk_i[k] = walk_s[k];
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_tail_i[t] = part_i[t].base | (robid_t'($urandom) & part_i[t].mask);
      lq_tail_i[t]  = lq_idx_t'($urandom);
      sq_tail_i[t]  = sq_idx_t'($urandom);
    end
    sq_any_i = tmask_t'($urandom);
    ckpt_avail_i = tmask_t'($urandom) | tmask_t'($urandom);
    ckpt_next_id_i = ckpt_id_t'($urandom);
    pick_i = pick_s;
    squash_i = squash_s;
    restore_i = restore_s;
    map_copy_i = copy_s;
    #1;

    // Check RN1 against the model
    r = model.rn1_eval(
        squash_s,
        fl_int_s,
        fl_fp_s,
        rob_tail_i[model.rn1_tid],
        part_i[model.rn1_tid],
        lq_tail_i[model.rn1_tid],
        sq_tail_i[model.rn1_tid],
        sq_any_i[model.rn1_tid],
        ckpt_avail_i[model.rn1_tid],
        ckpt_next_id_i
    );
    check_rn1_outputs(r);
    if (model.rn1_valid && !r.live) n_rn1_kill++;
    if (r.live) begin
      n_groups++;
      n_uops += r.count;
      n_in_group += r.in_group_srcs;
      if (r.take.valid) n_take++;
      for (int k = 0; k < int'(r.count); k++) if (r.uop[k].ckpt_none) n_ckpt_none++;
    end
    for (int k = 0; k < RENAME_WIDTH; k++) exp_ds[k] = r.live ? r.uop[k] : '0;

    // Count slots written over the entries of the group now in RN1
    if (r.live) begin
      int unsigned written;
      written = 0;
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        if (dec_valid_s[s] && dec_uop_s[s].tid == r.tid) written++;
      end
      if (model.buffer_count[r.tid] + written > RB_DEPTH - r.count) n_reuse++;
    end

    // Advance the model and the walk stand-in
    model.clock(r, squash_s, restore_s, walk_s, copy_s, dec_valid_s, dec_uop_s, pick_s);
    if (walk_active) begin
      if (walk_left <= 1) walk_active = 1'b0;
      else walk_left--;
    end
    if (walk_cancel) walk_active = 1'b0;
    if (walk_start) begin
      walk_active = 1'b1;
      walk_tid = walk_start_tid;
      walk_map_write = walk_start_mw;
      walk_left = 2 + rnd(10);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset in the middle of traffic
  // ---------------------------------------------------------------------------
  task automatic apply_reset();
    @(negedge clk_i);
    rst_ni = 1'b0;
    n_resets++;
    for (int c = 0; c < int'(ResetCycles); c++) begin
      // Decode slots during reset must be ignored
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        dec_valid_i[s] = 1'b1;
        dec_uop_i[s]   = gen_uop(tid_t'(rnd(NUM_THREADS)));
      end
      pick_i = '0;
      squash_i = '0;
      restore_i = '0;
      map_copy_i = '0;
      walk_i = '0;
      #1;
      check_registered_outputs(1'b1);
      if (rn1_sum_o.valid || fl_int_pop_o != '0 || fl_fp_pop_o != '0 || ckpt_take_o.valid) begin
        report("RN1 output active during reset");
      end
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        if (alloc_o[k].valid) report($sformatf("alloc %0d valid during reset", k));
      end
      @(negedge clk_i);
    end
    // Release just after an edge so that the next edge takes the first slots
    @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
    dec_valid_i = '0;
    model.reset();
    for (int t = 0; t < NUM_THREADS; t++) fe_credit[t] = RB_DEPTH;
    for (int k = 0; k < RENAME_WIDTH; k++) exp_ds[k] = '0;
    walk_active = 1'b0;
  endtask

  // Check that every credit came back
  task automatic check_credits();
    for (int t = 0; t < NUM_THREADS; t++) begin
      n_credit_checks++;
      if (fe_credit[t] != RB_DEPTH || model.buffer_count[t] != 0) begin
        report($sformatf(
               "thread %0d holds %0d credits and %0d buffered uops after drain",
               t,
               fe_credit[t],
               model.buffer_count[t]
               ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    model = new();
    errors = 0;
    cycle = 0;
    rst_ni = 1'b0;
    dec_valid_i = '0;
    dec_uop_i = '0;
    pick_i = '0;
    squash_i = '0;
    restore_i = '0;
    walk_i = '0;
    map_copy_i = '0;
    fl_int_head_i = '0;
    fl_fp_head_i = '0;
    sq_any_i = '0;
    ckpt_avail_i = '0;
    ckpt_next_id_i = '0;
    last_pick_tid = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      seq[t] = 0;
      part_i[t].mask = robid_t'(ROB_SIZE / NUM_THREADS - 1);
      part_i[t].base = robid_t'(t * (ROB_SIZE / NUM_THREADS));
      rob_tail_i[t] = part_i[t].base;
      lq_tail_i[t] = '0;
      sq_tail_i[t] = '0;
    end
    repeat (3) @(negedge clk_i);
    apply_reset();

    for (int phase = 0; phase < int'(NumPhases); phase++) begin
      seed = 1 + phase;
      void'($urandom(seed));
      dec_rate = 40 + 15 * phase;
      pick_rate = 95 - 10 * phase;
      squash_rate = (phase == 0) ? 0 : 2 * phase;
      small_regs = (phase == 2) ? 90 : 60;
      traffic_on = 1'b1;
      squash_on = squash_rate != 0;

      // Move the partitions of the upper threads in the last phase
      if (phase == NumPhases - 1 && NUM_THREADS > 2) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          part_i[t].mask = robid_t'(ROB_SIZE / 2 - 1);
          part_i[t].base = robid_t'((t % 2) * (ROB_SIZE / 2));
        end
      end
      $display("INFO phase %0d seed %0d: decode %0d%%, pick %0d%%, squash %0d%%", phase, seed,
               dec_rate, pick_rate, squash_rate);

      repeat (TrafficCycles) run_cycle();

      // Drain the buffers and count the credits
      traffic_on = 1'b0;
      squash_on  = 1'b0;
      pick_rate  = 100;
      repeat (DrainCycles) run_cycle();
      check_credits();
      $display("INFO phase %0d drained: %0d groups, %0d uops renamed so far, %0d errors", phase,
               n_groups, n_uops, errors);

      // Reset with traffic flowing
      traffic_on = 1'b1;
      squash_on  = squash_rate != 0;
      repeat (TailCycles) run_cycle();
      apply_reset();
    end

    // Summary and coverage of the stimulus
    $display("INFO groups %0d, uops %0d, same-thread back-to-back %0d, bypassed sources %0d",
             n_groups, n_uops, n_same_thread, n_bypass);
    $display("INFO in-group sources %0d, checkpoints taken %0d, without checkpoint %0d",
             n_in_group, n_take, n_ckpt_none);
    $display("INFO squashes restore %0d walk %0d trap %0d, picks discarded %0d, RN1 kills %0d",
             n_squash[SQ_RESTORE], n_squash[SQ_WALK], n_squash[SQ_TRAP], n_discard, n_rn1_kill);
    $display("INFO walk slots %0d, restore over walk %0d, dropped slots %0d, resets %0d",
             n_walk_slots, n_restore_over_walk, n_dropped_slots, n_resets);
    $display("INFO entries of an RN1 group rewritten in its RN1 cycle %0d", n_reuse);
    if (n_same_thread == 0 || n_bypass == 0 || n_in_group == 0 || n_take == 0 ||
        n_ckpt_none == 0 || n_squash[SQ_RESTORE] == 0 || n_squash[SQ_WALK] == 0 ||
        n_squash[SQ_TRAP] == 0 || n_discard == 0 || n_rn1_kill == 0 || n_walk_slots == 0 ||
        n_restore_over_walk == 0 || n_dropped_slots == 0 || n_credit_checks == 0 || n_reuse == 0) begin
      $display("FAIL stimulus missed a case counted above");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
