// Scheduler testbench

`include "rks_defines.svh"

module tb_rks_iq;
  import rks_pkg::*;
  import tb_rks_iq_model::*;

  localparam longint WATCHDOG_CYCLES = 60000;
  localparam int PART = ROB_SIZE / NUM_THREADS;
  localparam int MAX_OPEN = PART - 8;

  // Uop as the testbench's front end and ROB see it
  class tb_uop_c;
    rn_uop_t uop;
    bit      done;
    bit      deferred;  // completes at its result, not when it leaves the queue
    longint  done_cycle;
    bit      killed;
    bit      has_slot;
    int      slot;
    longint  ds_cycle;
    int      issues;
    longint  first_issue;
  endclass

  // Result delivered later on late_wakeup_i
  typedef struct {
    longint  due;
    tb_uop_c owner;
    pr_t     dst;
  } late_t;

  logic                                                             clk;
  logic                                                             rst_n;
  rn_uop_t       [ RENAME_WIDTH-1:0]                                ds_uop;
  src_rdy_t      [ RENAME_WIDTH-1:0][            2:0]               ds_rdy;
  squash_t                                                          squash;
  robid_t        [  NUM_THREADS-1:0]                                rob_head;
  issue_t        [    NUM_PORTS-1:0]                                iss;
  wakeup_t       [     NUM_WAKE-1:0]                                wakeup;
  wakeup_t       [NUM_LATE_WAKE-1:0]                                late_wakeup;
  shadow_free_t                                                     shadow_free;
  shadow_alloc_t                                                    shadow_alloc;
  ldvec_t                                                           ld_clear;
  ldvec_t                                                           ld_cancel;
  logic                                                             fill_pending;
  tmask_t                                                           restore_mask;
  logic          [       NUM_IQ-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_release;
  fp_csr_t       [  NUM_THREADS-1:0]                                fp_csr;

  rks_iq dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ds_uop_i      (ds_uop),
      .ds_rdy_i      (ds_rdy),
      .squash_i      (squash),
      .rob_head_i    (rob_head),
      .iss_o         (iss),
      .fp_csr_i      (fp_csr),
      .wakeup_o      (wakeup),
      .late_wakeup_i (late_wakeup),
      .shadow_free_i (shadow_free),
      .shadow_alloc_o(shadow_alloc),
      .ld_clear_i    (ld_clear),
      .ld_cancel_i   (ld_cancel),
      .fill_pending_i(fill_pending),
      .restore_mask_i(restore_mask),
      .iq_release_o  (iq_release)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Wait-count cases on a lone INT0 queue, beside the main sequence
  logic wait_done;
  int   wait_errors;

  tb_rks_iq_wait u_wait (
      .clk_i   (clk),
      .done_o  (wait_done),
      .errors_o(wait_errors)
  );

  iq_model_c    model;
  in_t          in;
  out_t         exp_out;
  int           errors;
  longint       cycle;

  // Threads: program-order lists of uops not yet retired
  tb_uop_c      open               [NUM_THREADS] [           $];
  int           next_robid         [NUM_THREADS];
  pr_t          recent             [NUM_THREADS] [           $];

  // Scoreboard of the register file, as rks_prf keeps it
  bit           sb_rdy             [          2] [NUM_PREG_MAX];
  ldvec_t       sb_vec             [          2] [NUM_PREG_MAX];
  int           free_regs          [          2] [           $];

  // Queue occupancy as admission counts it
  int           occupancy          [     NUM_IQ];

  // Load shadow environment: slots, resolutions, fills
  tb_uop_c      slot_load          [ NUM_SHADOW];
  longint       slot_resolve       [ NUM_SHADOW];
  bit           slot_miss          [ NUM_SHADOW];
  shadow_free_t offer;
  late_t        lates              [          $];
  tb_uop_c      by_robid           [NUM_THREADS] [int];

  // Knobs
  int           p_ds;
  int           p_squash;
  int           p_miss;
  int           p_fill_pending;
  int           p_dep;
  int           p_two_src;
  bit           allow_div;
  bit           allow_serial;
  bit           allow_fp;
  // The LSU raises fill-pending in each cycle in which the load port holds an
  // integer loan, unless it was high in the cycle before
  bit           fill_on_loan;
  bit           fill_last;
  // The LSU holds fill-pending high in every cycle
  bit           fill_hold;
  bit           hold_fp_csr;

  // Directed plans: uops dispatched in the next cycle, forced outcomes
  rn_uop_t      plan_uops          [          $];
  tid_t         plan_tid;
  bit           force_miss;
  bit           force_hit;
  bit           hold_ds;
  tb_uop_c      plan_restore;
  squash_t      plan_squash;
  robid_t       plan_first;

  // Coverage counters
  int           n_sel              [  NUM_PORTS];
  int           n_spec_sel;
  int           n_cancel_return;
  int           n_fp_illegal;
  int           n_squash;
  int           n_killed_sel;
  int           n_cancel_sel;
  int           n_early_sel;
  int           n_early_drop;
  int           n_hold;
  int           n_br_held;
  int           n_short_wait;
  int           n_store_data_first;

  function automatic void fail(string msg);
    if (errors < 20) $display("FAIL: cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Uop generation
  // ---------------------------------------------------------------------------
  function automatic pr_t alloc_reg(reg_class_e rc);
    pr_t r;
    r = '0;
    if (free_regs[rc].size() == 0) return r;
    r.valid  = 1'b1;
    r.rclass = rc;
    r.preg   = preg_t'(free_regs[rc].pop_front());
    return r;
  endfunction

  function automatic pr_t pick_src(tid_t t, reg_class_e rc);
    pr_t r;
    r = '0;
    if ($urandom_range(0, 99) < p_dep) begin
      for (int i = recent[t].size() - 1; i >= 0; i--) begin
        if (recent[t][i].rclass == rc && $urandom_range(0, 2) != 0) return recent[t][i];
      end
    end
    if ($urandom_range(0, 4) == 0) return r;
    // A register no uop of the test writes: always ready
    r.valid  = 1'b1;
    r.rclass = rc;
    r.preg   = preg_t'(t);
    return r;
  endfunction

  // Rounding-mode field: mostly static or dynamic, now and then reserved
  function automatic logic [2:0] fp_rm_field();
    int r;
    r = $urandom_range(0, 39);
    if (r == 0) return 3'($urandom_range(5, 6));
    if (r < 12) return 3'd7;
    return 3'($urandom_range(0, 4));
  endfunction

  function automatic rn_uop_t make_uop(tid_t t);
    rn_uop_t u;
    int      r;
    u        = '0;
    u.valid  = 1'b1;
    u.tid    = t;
    u.pc     = {$urandom, $urandom};
    u.imm    = $urandom;
    u.op     = 5'($urandom_range(0, 7));
    u.lq_idx = lq_idx_t'($urandom);
    u.sq_idx = sq_idx_t'($urandom);
    r        = $urandom_range(0, 99);
    if (r < 30) begin
      u.uclass = UC_ALU;
      u.port   = port_e'($urandom_range(0, 2));
    end else if (r < 36) begin
      u.uclass = UC_BRANCH;
      u.port   = PORT_ALU0;
    end else if (r < 44) begin
      u.uclass = UC_MUL;
      u.port   = PORT_ALU2;
    end else if (r < 45 && allow_div) begin
      u.uclass = UC_DIV;
      u.port   = PORT_ALU2;
    end else if (r < 62) begin
      u.uclass = UC_LOAD;
      u.port   = PORT_LOAD;
    end else if (r < 74) begin
      u.uclass = UC_STORE;
      u.port   = PORT_STORE;
    end else if (r < 76 && allow_serial) begin
      u.uclass    = UC_AMO;
      u.port      = PORT_LOAD;
      u.serialize = 1'b1;
    end else if (r < 78 && allow_serial) begin
      u.uclass    = UC_CSR;
      u.port      = PORT_ALU0;
      u.serialize = 1'b1;
    end else if (r < 86 && allow_fp && HAS_FP) begin
      u.uclass = UC_FP_FMA;
      u.port   = port_e'(NUM_PORTS - 2);
      u.rm     = fp_rm_field();
    end else if (r < 92 && allow_fp && HAS_FP) begin
      u.uclass = ($urandom_range(0, 5) == 0) ? UC_FP_DIV : UC_FP_MISC;
      u.port   = port_e'(NUM_PORTS - 1);
      u.rm     = fp_rm_field();
    end else if (r < 94) begin
      u.uclass = UC_NOP;
      u.port   = PORT_ALU0;
    end else begin
      u.uclass = UC_ALU;
      u.port   = port_e'($urandom_range(0, 2));
    end
    u.exc_valid = $urandom_range(0, 199) == 0;
    if (u.exc_valid) return u;

    // Sources and destination by class
    case (u.uclass)
      UC_STORE: begin
        u.psrc1 = pick_src(t, RC_INT);
        u.psrc2 = pick_src(t, (HAS_FP && $urandom_range(0, 3) == 0) ? RC_FP : RC_INT);
      end
      UC_LOAD, UC_AMO: begin
        u.psrc1 = pick_src(t, RC_INT);
        if (u.uclass == UC_AMO) u.psrc2 = pick_src(t, RC_INT);
        if ($urandom_range(0, 9) != 0) begin
          u.pdst = alloc_reg((HAS_FP && u.uclass == UC_LOAD && $urandom_range(0, 3) == 0) ? RC_FP :
                             RC_INT);
        end
      end
      UC_FP_FMA, UC_FP_MISC, UC_FP_DIV: begin
        u.psrc1 = pick_src(t, RC_FP);
        u.psrc2 = pick_src(t, RC_FP);
        if (u.uclass == UC_FP_FMA) u.psrc3 = pick_src(t, RC_FP);
        u.pdst = alloc_reg(($urandom_range(0, 3) == 0) ? RC_INT : RC_FP);
      end
      UC_NOP: ;
      default: begin
        u.psrc1 = pick_src(t, RC_INT);
        if ($urandom_range(0, 99) < p_two_src) u.psrc2 = pick_src(t, RC_INT);
        if (u.uclass != UC_BRANCH || $urandom_range(0, 3) == 0) u.pdst = alloc_reg(RC_INT);
      end
    endcase
    return u;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  function automatic robid_t head_of(int t);
    if (open[t].size() > 0) return open[t][0].uop.robid;
    return robid_t'(t * PART + next_robid[t]);
  endfunction

  function automatic bit killed_by(squash_t sq, tb_uop_c u);
    return squash_hit(sq, u.uop.tid, u.uop.robid);
  endfunction

  task automatic build_inputs();
    int t;
    int need      [NUM_IQ];
    int n;
    bit do_squash;
    // Squash of a random thread at a random uop
    in.squash = '0;
    do_squash = $urandom_range(0, 999) < p_squash;
    if (do_squash) begin
      t = $urandom_range(0, NUM_THREADS - 1);
      if (open[t].size() > 0) begin
        // The entry after a mispredicting branch is never the head, so a squash
        // from the oldest uop kills the whole thread
        int k = $urandom_range(0, open[t].size() - 1);
        in.squash = squash_make(
            squash_kind_e'($urandom_range(
                0, 2
            )),
            tid_t'(t),
            k == 0,
            open[t][k].uop.robid,
            head_of(
                t)
        );
        n_squash++;
      end
    end

    // Squash of a directed case
    if (plan_squash.valid) begin
      in.squash   = plan_squash;
      plan_squash = '0;
      n_squash++;
    end

    // Restore of a directed case, in the first cycle in which its branch requests
    in.restore_mask = '0;
    if (plan_restore != null) begin
      foreach (model.entries[i]) begin
        entry_c e;
        e = model.entries[i];
        if (e.uop.tid == plan_restore.uop.tid && e.uop.robid == plan_restore.uop.robid &&
            model.raw_request(
                e, 0, in
            )) begin
          t = int'(e.uop.tid);
          in.squash = squash_make(SQ_RESTORE, tid_t'(t), 1'b0, plan_first, head_of(t));
          plan_restore = null;
          n_squash++;
          break;
        end
      end
    end

    // Hold the branches and jumps of the restoring thread, as rks_ckpt's flop shows it
    if (in.squash.valid && in.squash.kind == SQ_RESTORE) in.restore_mask[in.squash.tid] = 1'b1;

    // FP state of the threads, changed now and then
    if (!hold_fp_csr && $urandom_range(0, 99) == 0) begin
      t = $urandom_range(0, NUM_THREADS - 1);
      in.fp_csr[t].off = $urandom_range(0, 9) == 0;
      in.fp_csr[t].frm = ($urandom_range(0, 7) == 0) ? 3'($urandom_range(5, 7)) :
          3'($urandom_range(0, 4));
    end

    // Dispatch group of one thread, within queue room and ROB window
    foreach (in.ds_uop[k]) in.ds_uop[k] = '0;
    foreach (need[q]) need[q] = 0;
    if (plan_uops.size() > 0) begin
      t = plan_tid;
      n = plan_uops.size();
    end else begin
      t = $urandom_range(0, NUM_THREADS - 1);
      n = (!hold_ds && $urandom_range(0, 99) < p_ds) ? $urandom_range(1, RENAME_WIDTH) : 0;
    end
    for (int k = 0; k < n; k++) begin
      rn_uop_t u;
      if (open[t].size() >= MAX_OPEN) break;
      u = (plan_uops.size() > 0) ? plan_uops.pop_front() : make_uop(tid_t'(t));
      if (u.uclass != UC_NOP) begin
        int q = iq_model_c::queue_of(u.port);
        if (occupancy[q] + need[q] + 1 > IQ_SIZE) break;
        need[q]++;
      end
      u.tid = tid_t'(t);
      // An FP uop that traps at DS writes nothing, so nothing may wait for it.
      // Its register keeps its class, which the check reads.
      if (fp_illegal(u, in.fp_csr[t]) && u.pdst.valid) begin
        free_regs[u.pdst.rclass].push_back(int'(u.pdst.preg));
        u.pdst.valid = 1'b0;
      end
      u.robid = robid_t'(t * PART + next_robid[t]);
      next_robid[t] = (next_robid[t] + 1) % PART;
      // Sources written by an older uop of the group
      for (int j = 0; j < k; j++) begin
        for (int s = 0; s < 3; s++) begin
          pr_t x = iq_model_c::src(u, s);
          if (x.valid && in.ds_uop[j].pdst.valid && x == in.ds_uop[j].pdst) begin
            u.src_in_group[s] = 1'b1;
          end
        end
      end
      in.ds_uop[k] = u;
      if (u.pdst.valid && !u.exc_valid) begin
        recent[t].push_back(u.pdst);
        if (recent[t].size() > 6) void'(recent[t].pop_front());
      end
    end
    plan_uops.delete();
    foreach (need[q]) occupancy[q] += need[q];

    // Scoreboard read at DS
    foreach (in.ds_rdy[k, s]) begin
      pr_t x = iq_model_c::src(in.ds_uop[k], s);
      in.ds_rdy[k][s].ready = x.valid && !in.ds_uop[k].src_in_group[s] ? sb_rdy[x.rclass][x.preg] : 1'b0;
      in.ds_rdy[k][s].ldvec = sb_vec[x.rclass][x.preg];
    end

    for (int i = 0; i < NUM_THREADS; i++) in.rob_head[i] = head_of(i);


    // Late wakeups due this cycle: load fills, AMO and FP results
    foreach (in.late[w]) in.late[w] = '0;
    for (int i = lates.size() - 1; i >= 0; i--) begin
      if (lates[i].due == cycle) begin
        int w;
        if (!lates[i].owner.killed && !killed_by(in.squash, lates[i].owner)) begin
          w = 0;
          if (HAS_FP && lates[i].owner.uop.uclass inside {UC_FP_FMA}) w = 1;
          if (HAS_FP && lates[i].owner.uop.uclass inside {UC_FP_MISC, UC_FP_DIV}) w = 2;
          if (in.late[w].valid) begin
            lates[i].due++;
            continue;
          end
          in.late[w] = '{
              valid: 1'b1,
              rclass: lates[i].dst.rclass,
              preg: lates[i].dst.preg,
              ldvec: '0
          };
          lates[i].owner.done = 1'b1;
          lates[i].owner.done_cycle = cycle;
        end
        lates.delete(i);
      end
    end

    // Replay masks: resolution three cycles after the wakeup, squash clears
    in.clear  = '0;
    in.cancel = '0;
    for (int s = 0; s < NUM_SHADOW; s++) begin
      if (slot_load[s] != null) begin
        if (killed_by(in.squash, slot_load[s])) in.clear[s] = 1'b1;
        else if (slot_resolve[s] == cycle) begin
          if (slot_miss[s]) in.cancel[s] = 1'b1;
          else in.clear[s] = 1'b1;
        end
      end
    end
    in.shadow_free = offer;
    if (fill_hold) begin
      in.fill_pending = 1'b1;
    end else if (fill_on_loan) begin
      in.fill_pending = (model.arb.int_count(int'(PORT_LOAD) - NUM_ALU) > 0) && !fill_last;
    end else begin
      in.fill_pending = $urandom_range(0, 99) < p_fill_pending;
    end
    fill_last = in.fill_pending;
  endtask

  task automatic drive_inputs();
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      ds_uop[k] = in.ds_uop[k];
      for (int s = 0; s < 3; s++) ds_rdy[k][s] = in.ds_rdy[k][s];
    end
    squash = in.squash;
    for (int t = 0; t < NUM_THREADS; t++) rob_head[t] = in.rob_head[t];
    for (int w = 0; w < NUM_LATE_WAKE; w++) late_wakeup[w] = in.late[w];
    shadow_free  = in.shadow_free;
    ld_clear     = in.clear;
    ld_cancel    = in.cancel;
    fill_pending = in.fill_pending;
    restore_mask = in.restore_mask;
    for (int t = 0; t < NUM_THREADS; t++) fp_csr[t] = in.fp_csr[t];
  endtask

  function automatic string fmt_iss(issue_t x);
    return $sformatf(
        "v%0b t%0d rob%0d cls%0d dst%0d sd%0b vec%b rd %0b%0d %0b%0d %0b%0d",
        x.valid,
        x.tid,
        x.robid,
        x.uclass,
        x.pdst.preg,
        x.store_data,
        x.ldvec,
        x.rd[0].valid,
        x.rd[0].idx,
        x.rd[1].valid,
        x.rd[1].idx,
        x.rd[2].valid,
        x.rd[2].idx
    );
  endfunction

  // Read ports match where a port is given; the index of an unused one is free
  function automatic bit rd_match(rd_port_t [2:0] got, rd_port_t [2:0] exp);
    for (int s = 0; s < 3; s++) begin
      if (got[s].valid !== exp[s].valid) return 1'b0;
      if (exp[s].valid && (got[s].idx !== exp[s].idx)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // DUT outputs of the cycle, sampled before the clock edge
  issue_t        seen_iss    [NUM_PORTS];
  wakeup_t       seen_wake   [ NUM_WAKE];
  shadow_alloc_t seen_alloc;
  int            seen_release[   NUM_IQ] [NUM_THREADS];

  // Count the branch and jump requests that a restore holds in this cycle
  function automatic void count_held();
    in_t open_in;
    if (in.restore_mask == '0) return;
    open_in = in;
    open_in.restore_mask = '0;
    foreach (model.entries[i]) begin
      if (model.raw_request(
              model.entries[i], 0, open_in
          ) && !model.raw_request(
              model.entries[i], 0, in
          )) begin
        n_br_held++;
      end
    end
  endfunction

  task automatic compare();
    for (int p = 0; p < NUM_PORTS; p++) seen_iss[p] = iss[p];
    for (int w = 0; w < NUM_WAKE; w++) seen_wake[w] = wakeup[w];
    seen_alloc = shadow_alloc;
    foreach (seen_release[q, t]) seen_release[q][t] = int'(iq_release[q][t]);
    for (int p = 0; p < NUM_PORTS; p++) begin
      issue_t e = exp_out.iss[p];
      if (iss[p].valid !== e.valid ||
          (e.valid && (iss[p].tid !== e.tid || iss[p].robid !== e.robid ||
                       iss[p].uclass !== e.uclass || iss[p].pdst !== e.pdst ||
                       iss[p].psrc1 !== e.psrc1 || iss[p].psrc2 !== e.psrc2 ||
                       iss[p].store_data !== e.store_data || iss[p].ldvec !== e.ldvec ||
                       !rd_match(
              iss[p].rd, e.rd
          ) || iss[p].lq_idx !== e.lq_idx || iss[p].imm !== e.imm))) begin
        fail($sformatf("iss_o[%0d] %s, expected %s", p, fmt_iss(iss[p]), fmt_iss(e)));
      end
    end
    for (int w = 0; w < NUM_WAKE; w++) begin
      wakeup_t e = exp_out.wake[w];
      if (wakeup[w].valid !== e.valid ||
          (e.valid && (wakeup[w].preg !== e.preg || wakeup[w].rclass !== e.rclass ||
                       wakeup[w].ldvec !== e.ldvec))) begin
        fail($sformatf(
             "wakeup_o[%0d] v%0b p%0d vec%b, expected v%0b p%0d vec%b",
             w,
             wakeup[w].valid,
             wakeup[w].preg,
             wakeup[w].ldvec,
             e.valid,
             e.preg,
             e.ldvec
             ));
      end
    end
    if (shadow_alloc.valid !== exp_out.alloc.valid ||
        (exp_out.alloc.valid && shadow_alloc !== exp_out.alloc)) begin
      fail($sformatf("shadow_alloc_o %p, expected %p", shadow_alloc, exp_out.alloc));
    end
    for (int q = 0; q < NUM_IQ; q++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (int'(iq_release[q][t]) != exp_out.freed[q][t]) begin
          fail($sformatf(
               "iq_release_o[%0d][%0d] %0d, expected %0d",
               q,
               t,
               iq_release[q][t],
               exp_out.freed[q][t]
               ));
        end
      end
    end

    // Check the ALU hold flops against the loan model
    for (int a = 0; a < NUM_ALU; a++) begin
      if (dut.u_read.hold_q[a] !== model.arb.hold[a]) begin
        fail($sformatf("hold_q[%0d] %b, expected %b", a, dut.u_read.hold_q[a], model.arb.hold[a]));
      end
      if (model.arb.hold[a]) n_hold++;
    end
    if (dut.u_int1.short_wait_q !== model.short_wait) begin
      fail($sformatf("short_wait_q %b, expected %b", dut.u_int1.short_wait_q, model.short_wait));
    end
    if (model.short_wait) n_short_wait++;
  endtask

  // Environment state after the clock edge
  task automatic update_env();
    // Registered release counts free admission room
    for (int q = 0; q < NUM_IQ; q++) begin
      for (int t = 0; t < NUM_THREADS; t++) occupancy[q] -= seen_release[q][t];
    end

    // Scoreboard: masks, DS destinations, wakeups
    for (int c = 0; c < 2 && (in.clear | in.cancel) != '0; c++) begin
      for (int r = 0; r < NUM_PREG_MAX; r++) begin
        if (sb_rdy[c][r] && (sb_vec[c][r] & in.cancel) != '0) begin
          sb_rdy[c][r] = 1'b0;
          sb_vec[c][r] = '0;
        end else begin
          sb_vec[c][r] &= ~in.clear;
        end
      end
    end
    foreach (in.ds_uop[k]) begin
      if (in.ds_uop[k].valid && in.ds_uop[k].pdst.valid) begin
        sb_rdy[in.ds_uop[k].pdst.rclass][in.ds_uop[k].pdst.preg] = 1'b0;
        sb_vec[in.ds_uop[k].pdst.rclass][in.ds_uop[k].pdst.preg] = '0;
      end
    end
    for (int w = 0; w < NUM_WAKE + NUM_LATE_WAKE; w++) begin
      wakeup_t x = (w < NUM_WAKE) ? seen_wake[w] : in.late[w-NUM_WAKE];
      if (x.valid && (x.ldvec & in.cancel) == '0) begin
        sb_rdy[x.rclass][x.preg] = 1'b1;
        sb_vec[x.rclass][x.preg] = x.ldvec & ~in.clear;
      end
    end

    // Dispatched uops join their thread; killed ones are dropped
    foreach (in.ds_uop[k]) begin
      if (in.ds_uop[k].valid) begin
        tb_uop_c u = new();
        u.uop = in.ds_uop[k];
        u.ds_cycle = cycle;
        u.done = (u.uop.uclass == UC_NOP) || u.uop.exc_valid ||
            fp_illegal(u.uop, in.fp_csr[u.uop.tid]);
        if (u.uop.uclass != UC_NOP && !u.uop.exc_valid && fp_illegal(u.uop, in.fp_csr[u.uop.tid]))
          n_fp_illegal++;
        u.deferred = u.uop.pdst.valid && (u.uop.uclass inside {UC_LOAD, UC_AMO, UC_FP_FMA,
                                                               UC_FP_MISC, UC_FP_DIV});
        open[u.uop.tid].push_back(u);
        by_robid[u.uop.tid][int'(u.uop.robid)] = u;
      end
    end

    // Slots: clear, cancel, allocate; resolution three cycles later
    for (int s = 0; s < NUM_SHADOW; s++) begin
      if (in.clear[s] || in.cancel[s]) begin
        if (in.clear[s]) begin
          slot_load[s].done       = 1'b1;
          slot_load[s].done_cycle = cycle;
        end
        if (in.cancel[s] && !slot_load[s].killed) begin
          lates.push_back('{due: cycle + $urandom_range(2, 30), owner: slot_load[s],
                          dst: slot_load[s].uop.pdst});
        end
        slot_load[s] = null;
      end
    end
    // Free the slot of a load killed in its allocation cycle at once, which is
    // within what rks_iq must accept from rks_replay
    if (seen_alloc.valid && !squash_hit(in.squash, seen_alloc.tid, seen_alloc.robid)) begin
      tb_uop_c l = by_robid[seen_alloc.tid][int'(seen_alloc.robid)];
      slot_load[seen_alloc.slot] = l;
      slot_resolve[seen_alloc.slot] = cycle + 3;
      slot_miss[seen_alloc.slot] = force_miss ? 1'b1 :
          force_hit ? 1'b0 : ($urandom_range(0, 99) < p_miss);
    end
    offer = '0;
    for (int s = NUM_SHADOW - 1; s >= 0; s--) begin
      if (slot_load[s] == null) offer = '{valid: 1'b1, slot: SHADOW_ID_W'(s)};
    end

    // Results of FP uops and AMOs confirmed in RR
    for (int p = int'(PORT_LOAD); p < NUM_PORTS; p++) begin
      if (seen_iss[p].valid && seen_iss[p].pdst.valid && !squash_hit(
              in.squash, seen_iss[p].tid, seen_iss[p].robid
          )) begin
        tb_uop_c u = by_robid[seen_iss[p].tid][int'(seen_iss[p].robid)];
        int lat = -1;
        if (seen_iss[p].uclass == UC_AMO) lat = 8;
        if (seen_iss[p].uclass == UC_FP_FMA) lat = 3 + FP0_LATENCY;
        if (seen_iss[p].uclass == UC_FP_MISC) lat = 3 + FP1_LATENCY;
        if (seen_iss[p].uclass == UC_FP_DIV) lat = 3 + FPDIV_LATENCY;
        if (lat > 0) lates.push_back('{due: cycle + lat, owner: u, dst: seen_iss[p].pdst});
      end
    end

    // Issue bookkeeping for the directed checks
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (seen_iss[p].valid && by_robid[seen_iss[p].tid].exists(int'(seen_iss[p].robid))) begin
        tb_uop_c u = by_robid[seen_iss[p].tid][int'(seen_iss[p].robid)];
        if (u.issues == 0) u.first_issue = cycle;
        u.issues++;
        n_sel[p]++;
        if (seen_iss[p].ldvec != '0) n_spec_sel++;
        if (seen_iss[p].store_data && seen_iss[p].valid) n_store_data_first++;
      end
    end

    // Count killed entries that won a select in the squash cycle
    foreach (model.sel[p]) begin
      if (model.sel[p] != null && squash_hit(
              in.squash, model.sel[p].uop.tid, model.sel[p].uop.robid
          )) begin
        n_killed_sel++;
      end
    end

    // Count selects dropped by the cancel of their cycle, and parts that need
    // an empty vector selected in the cycle that resolves their last bit
    foreach (model.sel[p]) begin
      if (model.sel[p] == null) continue;
      if ((model.sel_vec[p] & in.cancel) != '0) n_cancel_sel++;
      if (model.sel_early[p] && model.sel_drop[p]) n_early_drop++;
      else if (model.sel_early[p]) n_early_sel++;
    end

    // Squash: drop killed uops, move the tail back, return registers
    if (in.squash.valid) begin
      int t = in.squash.tid;
      for (int i = open[t].size() - 1; i >= 0; i--) begin
        tb_uop_c u = open[t][i];
        if (killed_by(in.squash, u)) begin
          u.killed = 1'b1;
          next_robid[t] = int'(u.uop.robid) - t * PART;
          if (u.uop.pdst.valid) free_regs[u.uop.pdst.rclass].push_back(int'(u.uop.pdst.preg));
          by_robid[t].delete(int'(u.uop.robid));
          open[t].delete(i);
        end
      end
      recent[t].delete();
    end

    // Uops that left their queue complete; retire in order
    foreach (model.left[i]) begin
      if (!model.left[i].squashed && by_robid[model.left[i].tid].exists(
              int'(model.left[i].robid)
          )) begin
        tb_uop_c u = by_robid[model.left[i].tid][int'(model.left[i].robid)];
        // Hold a multiply or divide until its result, so that its ROB id stays
        // live while the pipe may still wake its consumers
        if (!u.deferred) begin
          u.done       = 1'b1;
          u.done_cycle = cycle;
          if (u.uop.uclass == UC_MUL) u.done_cycle += MUL_LATENCY;
          if (u.uop.uclass == UC_DIV) u.done_cycle += DIV_LATENCY;
        end
      end
      if (model.left[i].squashed) continue;
      if (!by_robid[model.left[i].tid].exists(int'(model.left[i].robid))) begin
        fail($sformatf(
             "uop t%0d rob%0d left the queue unknown", model.left[i].tid, model.left[i].robid));
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      // Retire a few cycles after completion, once the issue register is past
      while (open[t].size() > 0 && open[t][0].done && open[t][0].done_cycle + 2 < cycle &&
             $urandom_range(
          0, 3
      ) != 0) begin
        tb_uop_c u = open[t].pop_front();
        // A retired register is free again once its value is no longer read
        if (u.uop.pdst.valid) begin
          free_regs[u.uop.pdst.rclass].push_back(int'(u.uop.pdst.preg));
          for (int i = recent[t].size() - 1; i >= 0; i--) begin
            if (recent[t][i] == u.uop.pdst) recent[t].delete(i);
          end
        end
        by_robid[t].delete(int'(u.uop.robid));
      end
    end
  endtask

  task automatic step();
    @(negedge clk);
    build_inputs();
    drive_inputs();
    #1;
    model.evaluate(in, exp_out);
    count_held();
    compare();
    @(posedge clk);
    #1;
    model.advance(in);
    update_env();
    cycle++;
  endtask

  task automatic do_reset(int cycles = 3);
    rst_n        = 1'b0;
    ds_uop       = '0;
    ds_rdy       = '0;
    squash       = '0;
    rob_head     = '0;
    late_wakeup  = '0;
    shadow_free  = '0;
    ld_clear     = '0;
    ld_cancel    = '0;
    fill_pending = 1'b0;
    restore_mask = '0;
    repeat (cycles) @(posedge clk);
    #1;
    model.reset();
    for (int t = 0; t < NUM_THREADS; t++) begin
      open[t].delete();
      recent[t].delete();
      by_robid[t].delete();
      next_robid[t] = 0;
    end
    for (int c = 0; c < 2; c++) begin
      free_regs[c].delete();
      for (int r = 0; r < NUM_PREG_MAX; r++) begin
        sb_rdy[c][r] = 1'b1;
        sb_vec[c][r] = '0;
        if (r >= NUM_THREADS) free_regs[c].push_back(r);
      end
    end
    foreach (occupancy[q]) occupancy[q] = 0;
    foreach (slot_load[s]) slot_load[s] = null;
    lates.delete();
    offer = '{valid: 1'b1, slot: '0};
    rst_n = 1'b1;
  endtask

  // Waits until every queue is empty and nothing is in flight
  task automatic drain();
    int saved = p_ds;
    int saved_sq = p_squash;
    p_ds     = 0;
    p_squash = 0;
    // A backlog of divides takes DIV_LATENCY cycles each
    for (int i = 0; i < 5000; i++) begin
      bit busy = 1'b0;
      for (int q = 0; q < NUM_IQ; q++) if (model.count(q) != 0) busy = 1'b1;
      foreach (slot_load[s]) if (slot_load[s] != null) busy = 1'b1;
      if (!busy && lates.size() == 0) break;
      step();
    end
    for (int q = 0; q < NUM_IQ; q++) begin
      if (model.count(q) != 0) fail($sformatf("queue %0d does not drain", q));
    end
    foreach (model.entries[i]) begin
      entry_c e;
      e = model.entries[i];
      $display(
          "INFO: left in queue: t%0d rob%0d class %0d parts %0d %0d ready %b%b%b vec %b %b head %0d",
          e.uop.tid, e.uop.robid, e.uop.uclass, e.a, e.b, e.rdy[0], e.rdy[1], e.rdy[2], e.vec[0],
          e.vec[1], head_of(e.uop.tid));
    end
    p_ds     = saved;
    p_squash = saved_sq;
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  function automatic rn_uop_t plain(uop_class_e c, port_e p, pr_t s1, pr_t s2, pr_t d);
    rn_uop_t u;
    u        = '0;
    u.valid  = 1'b1;
    u.uclass = c;
    u.port   = p;
    u.psrc1  = s1;
    u.psrc2  = s2;
    u.pdst   = d;
    return u;
  endfunction

  function automatic pr_t ready_reg();
    return '{valid: 1'b1, rclass: RC_INT, preg: '0};
  endfunction

  task automatic dispatch(tid_t t);
    plan_tid = t;
    step();
  endtask

  function automatic tb_uop_c find(tid_t t, pr_t dst);
    foreach (open[t][i]) if (open[t][i].uop.pdst == dst) return open[t][i];
    return null;
  endfunction

  // Back-to-back single-cycle chain on three ALU ports
  task automatic case_back_to_back();
    pr_t a, b, c;
    tb_uop_c ua, ub, uc;
    $display("INFO: directed: back-to-back ALU chain");
    a = alloc_reg(RC_INT);
    b = alloc_reg(RC_INT);
    c = alloc_reg(RC_INT);
    plan_uops.push_back(plain(UC_ALU, PORT_ALU0, ready_reg(), '0, a));
    plan_uops.push_back(plain(UC_ALU, PORT_ALU1, a, '0, b));
    plan_uops.push_back(plain(UC_ALU, PORT_ALU2, b, '0, c));
    dispatch(0);
    ua = find(0, a);
    ub = find(0, b);
    uc = find(0, c);
    repeat (6) step();
    if (ua == null || ub == null || uc == null) fail("chain uops missing");
    else if (ub.first_issue != ua.first_issue + 1 || uc.first_issue != ub.first_issue + 1) begin
      fail($sformatf(
           "chain issued in RR cycles %0d %0d %0d, expected consecutive",
           ua.first_issue,
           ub.first_issue,
           uc.first_issue
           ));
    end
    drain();
  endtask

  // A consumer dispatched in the cycle its load's miss cancels the slot
  task automatic case_ds_in_cancel_cycle();
    pr_t l, c;
    tb_uop_c ul, uc;
    longint resolve;
    $display("INFO: directed: consumer dispatched in the miss cancel cycle");
    force_miss = 1'b1;
    l = alloc_reg(RC_INT);
    c = alloc_reg(RC_INT);
    plan_uops.push_back(plain(UC_LOAD, PORT_LOAD, ready_reg(), '0, l));
    dispatch(1);
    ul = find(1, l);
    // Wait for the speculative wakeup, then dispatch in the resolution cycle
    resolve = -1;
    for (int i = 0; i < 20 && resolve < 0; i++) begin
      foreach (slot_load[s]) if (slot_load[s] == ul) resolve = slot_resolve[s];
      if (resolve < 0) step();
    end
    if (resolve < 0) fail("load got no shadow slot");
    while (cycle < resolve) step();
    plan_uops.push_back(plain(UC_ALU, PORT_ALU1, l, '0, c));
    dispatch(1);
    force_miss = 1'b0;
    uc = find(1, c);
    repeat (40) step();
    if (uc == null || uc.issues != 1) fail("consumer of the missed load issued other than once");
    drain();
  endtask

  // A consumer ready with the load's bit in the miss cancel cycle is selected
  // there, dropped behind the select, and issued once after the fill
  task automatic case_select_in_cancel_cycle();
    pr_t l, c;
    tb_uop_c ul, uc;
    longint resolve;
    int dropped;
    $display("INFO: directed: speculative consumer selected in the miss cancel cycle");
    force_miss = 1'b1;
    l = alloc_reg(RC_INT);
    c = alloc_reg(RC_INT);
    plan_uops.push_back(plain(UC_LOAD, PORT_LOAD, ready_reg(), '0, l));
    dispatch(3 % NUM_THREADS);
    ul = find(3 % NUM_THREADS, l);
    resolve = -1;
    for (int i = 0; i < 20 && resolve < 0; i++) begin
      foreach (slot_load[s]) if (slot_load[s] == ul) resolve = slot_resolve[s];
      if (resolve < 0) step();
    end
    if (resolve < 0) fail("load got no shadow slot");
    // Dispatch one cycle ahead, so that the entry is ready with the bit
    while (cycle < resolve - 1) step();
    plan_uops.push_back(plain(UC_ALU, PORT_ALU1, l, '0, c));
    dropped = n_cancel_sel;
    dispatch(3 % NUM_THREADS);
    force_miss = 1'b0;
    uc = find(3 % NUM_THREADS, c);
    step();
    if (n_cancel_sel != dropped + 1) fail("consumer was not selected in the cancel cycle");
    repeat (40) step();
    if (uc == null || uc.issues != 1 || uc.first_issue <= resolve + 1) begin
      fail("consumer selected in the cancel cycle issued other than once after the fill");
    end
    drain();
  endtask

  // A JALR on a loaded address is selected in the cycle that resolves the
  // load: it issues there on a hit, and on a miss it is dropped behind the
  // select, its wakeup wakes nothing, and it issues once after the fill
  task automatic case_nonspec_in_resolve_cycle(bit miss);
    pr_t l, d;
    tb_uop_c ul, ud;
    longint resolve;
    int early;
    $display("INFO: directed: JALR selected in its load's resolution cycle, %s",
             miss ? "miss" : "hit");
    force_miss = miss;
    force_hit = !miss;
    l = alloc_reg(RC_INT);
    d = alloc_reg(RC_INT);
    plan_uops.push_back(plain(UC_LOAD, PORT_LOAD, ready_reg(), '0, l));
    plan_uops.push_back(plain(UC_JALR, PORT_ALU0, l, '0, d));
    dispatch(0);
    ul = find(0, l);
    ud = find(0, d);
    resolve = -1;
    for (int i = 0; i < 20 && resolve < 0; i++) begin
      foreach (slot_load[s]) if (slot_load[s] == ul) resolve = slot_resolve[s];
      if (resolve < 0) step();
    end
    if (resolve < 0) fail("load got no shadow slot");
    early = miss ? n_early_drop : n_early_sel;
    while (cycle <= resolve) step();
    force_miss = 1'b0;
    force_hit  = 1'b0;
    if ((miss ? n_early_drop : n_early_sel) != early + 1) begin
      fail("JALR was not selected in the resolution cycle");
    end
    repeat (40) step();
    if (ud == null || ud.issues != 1) fail("JALR issued other than once");
    else if (!miss && ud.first_issue != resolve + 1) fail("JALR missed its load's hit cycle");
    else if (miss && ud.first_issue <= resolve + 1) fail("JALR issued on the miss");
    drain();
  endtask

  // A consumer selected in the shadow is returned by the miss and reissued
  task automatic case_cancel_returns_entry();
    pr_t l, c, d;
    tb_uop_c uc;
    $display("INFO: directed: speculative consumer returned by a miss");
    force_miss = 1'b1;
    l = alloc_reg(RC_INT);
    c = alloc_reg(RC_INT);
    d = alloc_reg(RC_INT);
    plan_uops.push_back(plain(UC_LOAD, PORT_LOAD, ready_reg(), '0, l));
    plan_uops.push_back(plain(UC_ALU, PORT_ALU0, l, '0, c));
    plan_uops.push_back(plain(UC_MUL, PORT_ALU2, c, '0, d));
    dispatch(2 % NUM_THREADS);
    uc = find(2 % NUM_THREADS, c);
    repeat (12) step();
    force_miss = 1'b0;
    repeat (40) step();
    if (uc == null || uc.issues < 2) fail("speculative consumer was not reissued after the miss");
    else n_cancel_return++;
    drain();
  endtask

  // A store data part on a load waits for the hit to be confirmed
  task automatic case_nonspec_waits();
    pr_t l;
    tb_uop_c ul, us;
    $display("INFO: directed: store data waits for its load's confirmation");
    force_hit = 1'b1;
    l = alloc_reg(RC_INT);
    plan_uops.push_back(plain(UC_LOAD, PORT_LOAD, ready_reg(), '0, l));
    plan_uops.push_back(plain(UC_STORE, PORT_STORE, ready_reg(), l, '0));
    dispatch(0);
    ul = find(0, l);
    us = open[0][open[0].size()-1];
    repeat (20) step();
    force_hit = 1'b0;
    if (ul == null || us == null) fail("store case uops missing");
    else if (us.issues < 2 || us.first_issue < 0) fail("store parts did not both issue");
    drain();
  endtask

  // Multiply then single-cycle op on ALU2 two cycles later share a WB cycle
  task automatic case_alu2_slots();
    pr_t m, a, b;
    $display("INFO: directed: ALU2 write-slot reservation");
    m = alloc_reg(RC_INT);
    a = alloc_reg(RC_INT);
    b = alloc_reg(RC_INT);
    hold_ds = 1'b1;
    plan_uops.push_back(plain(UC_MUL, PORT_ALU2, ready_reg(), '0, m));
    dispatch(1);
    step();
    plan_uops.push_back(plain(UC_ALU, PORT_ALU2, ready_reg(), '0, a));
    plan_uops.push_back(plain(UC_DIV, PORT_ALU2, ready_reg(), '0, b));
    dispatch(1);
    repeat (8) step();
    hold_ds = 1'b0;
    drain();
  endtask

  // An ALU2 uop refused its write slot by two multiply chains in two of every
  // three cycles, while loads and stores keep asking for read ports. It may be
  // passed over for a lent port at most twice before it is selected. Its wait
  // behind the older multiplies is reported only.
  task automatic case_alu2_gated_wait();
    localparam int ChainLength = 4;
    localparam int PassMax = 2;
    pr_t     chain  [2] [ChainLength];
    pr_t     load   [8];
    pr_t     a;
    tb_uop_c ua;
    longint  waited;
    int      passed;
    $display("INFO: directed: ALU2 uop gated by multiply chains beside borrowing ports");
    for (int c = 0; c < 2; c++) begin
      for (int k = 0; k < ChainLength; k++) begin
        chain[c][k] = alloc_reg(RC_INT);
        plan_uops.push_back(
            plain(UC_MUL, PORT_ALU2, (k == 0) ? ready_reg() : chain[c][k-1], '0, chain[c][k]));
      end
      dispatch(tid_t'(c + 1));
    end
    foreach (load[i]) load[i] = alloc_reg(RC_INT);
    for (int g = 0; g < 2; g++) begin
      for (int k = 0; k < 4; k++) begin
        plan_uops.push_back(plain(UC_LOAD, PORT_LOAD, ready_reg(), '0, load[4*g+k]));
      end
      dispatch(tid_t'(NUM_THREADS - 1));
    end
    a = alloc_reg(RC_INT);
    for (int k = 0; k < 3; k++) begin
      plan_uops.push_back(plain(UC_STORE, PORT_STORE, ready_reg(), ready_reg(), '0));
    end
    plan_uops.push_back(plain(UC_ALU, PORT_ALU2, ready_reg(), ready_reg(), a));
    dispatch(0);
    ua = find(0, a);
    passed = 0;
    for (int c = 0; c < 6 * ChainLength; c++) begin
      step();
      foreach (model.entries[i]) begin
        if (model.entries[i].uop.tid == 0 && model.entries[i].uop.pdst == a) begin
          passed = model.entries[i].passed_total;
        end
      end
    end
    if (ua == null || ua.issues == 0) begin
      fail("gated ALU2 uop was not selected");
    end else begin
      waited = ua.first_issue - ua.ds_cycle;
      $display(
          "INFO: gated ALU2 uop reached RR %0d cycles after DS, passed over %0d times for a lent port (bound %0d)",
          waited, passed, PassMax);
      if (passed > PassMax) fail("gated ALU2 uop passed over too often for a lent port");
    end
    drain();
  endtask

  // Three dependent multiply chains select on ALU2 in every cycle, so every
  // write slot of a single-cycle ALU2 uop is claimed two cycles ahead. The
  // uop must reach RR within a bound of slot refusals.
  task automatic case_alu2_three_chains();
    localparam int ChainLength = 4;
    localparam int Chains = 3;
    // DS, four refusals, the select and RR
    localparam int WaitMax = 6;
    pr_t     chain  [Chains][ChainLength];
    pr_t     a;
    tb_uop_c ua;
    longint  waited;
    $display("INFO: directed: single-cycle ALU2 uop beside three multiply chains");
    for (int c = 0; c < Chains; c++) begin
      for (int k = 0; k < ChainLength; k++) begin
        chain[c][k] = alloc_reg(RC_INT);
        plan_uops.push_back(
            plain(UC_MUL, PORT_ALU2, (k == 0) ? ready_reg() : chain[c][k-1], '0, chain[c][k]));
      end
      dispatch(tid_t'((c + 1) % NUM_THREADS));
    end
    a = alloc_reg(RC_INT);
    plan_uops.push_back(plain(UC_ALU, PORT_ALU2, ready_reg(), ready_reg(), a));
    dispatch(0);
    ua = find(0, a);
    repeat (3 * Chains * ChainLength) step();
    if (ua == null || ua.issues == 0) begin
      fail("single-cycle ALU2 uop beside three multiply chains was not selected");
    end else begin
      waited = ua.first_issue - ua.ds_cycle;
      $display("INFO: single-cycle ALU2 uop reached RR %0d cycles after DS (bound %0d)", waited,
               WaitMax);
      if (waited > WaitMax) fail("single-cycle ALU2 uop waited too long beside multiply chains");
    end
    drain();
  endtask

  // Two divides of one thread become ready in the same cycle, the divider is
  // free, and the loan decided in the cycle before lends port 5, which only
  // the older divide reads. The younger one takes the divider, and the older
  // one waits until the divider frees, DIV_LATENCY cycles in all.
  task automatic case_div_overtaken();
    localparam int LentPort = 2 * int'(PORT_ALU2) + 1;
    pr_t     d1;
    pr_t     d2;
    tb_uop_c u1;
    tb_uop_c u2;
    longint  ready;
    longint  waited;
    $display("INFO: directed: older divide misses a lent port, younger divide takes the divider");
    d1 = alloc_reg(RC_INT);
    d2 = alloc_reg(RC_INT);

    // Let the divider of an earlier case free
    while (dut.u_pipe.div_cnt_q != '0) step();

    // Make ports 0 to 3 busy and give the load port a demand of one port
    plan_uops.push_back(plain(UC_ALU, PORT_ALU0, ready_reg(), ready_reg(), '0));
    plan_uops.push_back(plain(UC_ALU, PORT_ALU1, ready_reg(), ready_reg(), '0));
    plan_uops.push_back(plain(UC_LOAD, PORT_LOAD, ready_reg(), '0, '0));
    dispatch(2 % NUM_THREADS);

    // Write the divides at DS during that decision, the younger one without a
    // second source
    plan_uops.push_back(plain(UC_DIV, PORT_ALU2, ready_reg(), ready_reg(), d1));
    plan_uops.push_back(plain(UC_DIV, PORT_ALU2, ready_reg(), '0, d2));
    dispatch(1);
    u1 = find(1, d1);
    u2 = find(1, d2);
    ready = cycle;

    // Check the state of the first ready cycle
    if (dut.u_read.lent_q[LentPort] !== 1'b1) begin
      fail("divide case: port 5 is not lent in the first ready cycle");
    end
    if (dut.u_pipe.div_cnt_q != '0) begin
      fail("divide case: the divider is busy in the first ready cycle");
    end

    // Run until the older divide issues
    for (int c = 0; c < DIV_LATENCY + 8 && (u1 == null || u1.issues == 0); c++) step();

    if (u1 == null || u2 == null || u1.issues == 0 || u2.issues == 0) begin
      fail("divide case: a divide was not selected");
    end else begin
      waited = u1.first_issue - 1 - ready;
      $display(
          "INFO: younger divide selected %0d cycles after the first ready cycle, older one after %0d (bound %0d)",
          u2.first_issue - 1 - ready, waited, WAIT_BOUND[WAIT_DIV]);
      if (u2.first_issue != ready + 1) begin
        fail("divide case: the younger divide did not take the divider in the first ready cycle");
      end
      if (waited > WAIT_BOUND[WAIT_DIV]) begin
        fail("divide case: the older divide waited past its bound");
      end
    end
    if (model.max_wait[WAIT_DIV] > WAIT_BOUND[WAIT_DIV]) fail("divide wait exceeds its bound");
    drain();
  endtask

  // Nine uops woken in one cycle by an FP result need more integer read ports
  // than the ALU uops leave, so the load, store and FP parts are passed over
  // together, and busy ALU ports are lent to them
  task automatic case_port_contention();
    pr_t     d;
    pr_t     f;
    pr_t     dst       [8];
    rn_uop_t u;
    int      busy_lent;
    if (!HAS_FP) return;
    $display("INFO: directed: read-port contention after one wakeup");
    busy_lent = model.arb.n_busy_lent;
    d = alloc_reg(RC_INT);
    f = '{valid: 1'b1, rclass: RC_FP, preg: '0};
    foreach (dst[i]) dst[i] = alloc_reg(RC_INT);
    u = plain(UC_FP_MISC, port_e'(NUM_PORTS - 1), f, f, d);
    plan_uops.push_back(u);
    plan_uops.push_back(plain(UC_ALU, PORT_ALU0, d, ready_reg(), dst[0]));
    plan_uops.push_back(plain(UC_ALU, PORT_ALU1, d, ready_reg(), dst[1]));
    plan_uops.push_back(plain(UC_ALU, PORT_ALU2, d, ready_reg(), dst[2]));
    dispatch(3 % NUM_THREADS);
    plan_uops.push_back(plain(UC_ALU, PORT_ALU0, d, ready_reg(), dst[3]));
    plan_uops.push_back(plain(UC_ALU, PORT_ALU2, d, ready_reg(), dst[4]));
    plan_uops.push_back(plain(UC_LOAD, PORT_LOAD, d, '0, dst[5]));
    plan_uops.push_back(plain(UC_STORE, PORT_STORE, d, ready_reg(), '0));
    dispatch(3 % NUM_THREADS);
    u = plain(UC_FP_MISC, port_e'(NUM_PORTS - 1), d, '0, dst[6]);
    plan_uops.push_back(u);
    plan_uops.push_back(plain(UC_ALU, PORT_ALU0, d, ready_reg(), dst[7]));
    dispatch(3 % NUM_THREADS);
    repeat (60) step();
    if (model.arb.n_busy_lent == busy_lent) fail("no busy ALU port was lent");
    drain();
  endtask

  // A restore holds its thread's branches and jumps from ALU0 for one cycle.
  // ALU0 then takes the oldest other request, an ALU uop of the same thread
  // older than the mispredict or another thread's uop, and the held branch
  // goes in the next cycle. Every source waits on a two-multiply chain, so
  // that all of them become ready in one cycle.
  task automatic case_restore_hold(uop_class_e cti, bit own_alu);
    pr_t     m1;
    pr_t     m2;
    pr_t     z;
    pr_t     y;
    pr_t     x;
    tb_uop_c ub;
    tb_uop_c uz;
    tb_uop_c ux;
    int      n;
    $display("INFO: directed: restore holds class %0d from ALU0, %s", cti,
             own_alu ? "own ALU uop selected" : "other thread selected");
    m1 = alloc_reg(RC_INT);
    m2 = alloc_reg(RC_INT);
    z  = alloc_reg(RC_INT);
    y  = alloc_reg(RC_INT);
    x  = alloc_reg(RC_INT);
    plan_uops.push_back(plain(UC_MUL, PORT_ALU2, ready_reg(), '0, m1));
    plan_uops.push_back(plain(UC_MUL, PORT_ALU2, m1, '0, m2));
    dispatch(tid_t'(2 % NUM_THREADS));

    // Older branch, an optional ALU uop, then the uop after the mispredict
    plan_uops.push_back(plain(cti, PORT_ALU0, m2, '0, '0));
    if (own_alu) plan_uops.push_back(plain(UC_ALU, PORT_ALU0, m2, '0, z));
    plan_uops.push_back(plain(UC_ALU, PORT_ALU1, m2, '0, y));
    dispatch(0);
    n = open[0].size();
    ub = open[0][n-(own_alu?3 : 2)];
    uz = own_alu ? open[0][n-2] : null;
    plan_restore = ub;
    plan_first = open[0][n-1].uop.robid;

    plan_uops.push_back(plain(UC_ALU, PORT_ALU0, m2, '0, x));
    dispatch(1);
    ux = find(1, x);
    repeat (20) step();

    if (plan_restore != null) begin
      fail("restore case: the branch never requested");
      plan_restore = null;
    end else if (ub.issues == 0 || ux == null || ux.issues == 0 || (own_alu && uz.issues == 0)) begin
      fail("restore case: a uop was not selected");
    end else if (own_alu && !(uz.first_issue + 1 == ub.first_issue &&
                              ub.first_issue + 1 == ux.first_issue)) begin
      fail($sformatf(
           "restore case: RR cycles own ALU %0d, branch %0d, other %0d, expected consecutive",
           uz.first_issue,
           ub.first_issue,
           ux.first_issue
           ));
    end else if (!own_alu && ux.first_issue + 1 != ub.first_issue) begin
      fail($sformatf(
           "restore case: RR cycles other %0d, branch %0d, expected the branch next",
           ux.first_issue,
           ub.first_issue
           ));
    end
    drain();
  endtask

  // Every integer read port is busy and the store and FP ports always have
  // demand, so the load port holds a loan only when it ranks first. The LSU
  // raises fill-pending in each such cycle unless it was high in the cycle
  // before. Each load must still be selected, within its bound, which
  // a_ready_wait_bounded and the model's count check.
  task automatic case_fill_on_loan();
    localparam int Loads = 4;
    localparam int Cycles = 200;
    localparam int AluWaiting = 3;
    localparam int OtherWaiting = 2;
    port_e   others     [        $];
    tb_uop_c loads      [        $];
    int      waiting    [NUM_PORTS];
    int      refused;
    int      next_other;
    int      longest;
    int      sent;
    $display("INFO: directed: fill-pending raised whenever the load port holds a loan");
    others = '{PORT_STORE};
    if (HAS_FP) begin
      others.push_back(PORT_FP0);
      others.push_back(port_e'(NUM_PORTS - 1));
    end
    hold_fp_csr = 1'b1;
    foreach (in.fp_csr[t]) in.fp_csr[t] = '0;
    fill_on_loan = 1'b1;
    fill_last    = 1'b0;
    refused      = 0;
    next_other   = 0;
    for (int c = 0; c < Cycles; c++) begin
      bit   load_waits;
      tid_t t;

      // Count the parts that still wait for their select, per port
      foreach (waiting[p]) waiting[p] = 0;
      load_waits = 1'b0;
      foreach (model.entries[i]) begin
        entry_c e = model.entries[i];
        if (e.a == PART_WAIT || e.b == PART_WAIT) waiting[int'(e.uop.port)]++;
      end
      foreach (loads[k]) if (loads[k].issues == 0) load_waits = 1'b1;

      // Send a new load alone on thread 0 once the last one has issued, and
      // keep the ALU, store and FP ports supplied from the other threads
      if (!load_waits && loads.size() < Loads && c >= 8) begin
        t = '0;
        plan_uops.push_back(plain(UC_LOAD, PORT_LOAD, ready_reg(), '0, '0));
      end else begin
        t = tid_t'(1 + c % (NUM_THREADS - 1));
      end
      for (int p = 0; p < NUM_ALU; p++) begin
        if (waiting[p] < AluWaiting) begin
          plan_uops.push_back(plain(UC_ALU, port_e'(p), ready_reg(), ready_reg(), '0));
        end
      end
      for (int k = 0; k < others.size() && plan_uops.size() < RENAME_WIDTH; k++) begin
        port_e p = others[(next_other+k)%others.size()];
        if (t == 0 || waiting[int'(p)] >= OtherWaiting) continue;
        if (p == PORT_STORE) begin
          plan_uops.push_back(plain(UC_STORE, p, ready_reg(), ready_reg(), '0));
        end else if (p == PORT_FP0) begin
          plan_uops.push_back(plain(UC_FP_FMA, p, ready_reg(), '0, '0));
        end else begin
          plan_uops.push_back(plain(UC_FP_MISC, p, ready_reg(), '0, '0));
        end
        next_other = (next_other + k + 1) % others.size();
      end
      while (plan_uops.size() > RENAME_WIDTH) void'(plan_uops.pop_back());
      sent = open[0].size();
      dispatch(t);
      for (int k = sent; k < open[0].size(); k++) begin
        if (open[0][k].uop.uclass == UC_LOAD) loads.push_back(open[0][k]);
      end
      if (in.fill_pending) refused++;
    end
    fill_on_loan = 1'b0;
    hold_fp_csr = 1'b0;

    longest = 0;
    foreach (loads[k]) begin
      if (loads[k].issues == 0) begin
        fail($sformatf("load %0d of the fill-on-loan case was never selected", k));
      end else if (loads[k].first_issue - loads[k].ds_cycle > longest) begin
        longest = int'(loads[k].first_issue - loads[k].ds_cycle);
      end
    end
    $display("INFO: %0d loads, fill-pending raised in %0d loan cycles, longest DS to RR %0d cycles",
             loads.size(), refused, longest);
    if (loads.size() < Loads) fail("the fill-on-loan case sent too few loads");
    if (refused == 0) fail("the fill-on-loan case never refused a load");
    drain();
  endtask

  // The LSU holds fill-pending high for a run of fills while every integer
  // read port is idle. A refused load keeps the load port first, FP0 has a
  // demand of three FP ports in every decision from two threads' fused
  // multiply-adds, and an FP1 uop with two FP sources becomes ready. The load
  // reads no FP port, so the FP1 uop must reach RR within its own bound
  // while the input is still high, and the load must issue once it is low.
  task automatic case_fill_hold_fp();
    localparam int HoldCycles = 22;
    localparam int FpAt = 4;
    localparam int FmaWaiting = 3;
    // DS, the wait bound of an FP1 2-cycle operation, the select and RR
    localparam int FpWaitMax = 2 * RR_REFUSE_MAX + 2;
    pr_t     f;
    pr_t     l;
    pr_t     d;
    tb_uop_c ul;
    tb_uop_c up;
    longint  hold_end;
    longint  waited;
    int      kept;
    if (!HAS_FP) return;
    $display("INFO: directed: fill-pending held %0d cycles, FP0 saturated, FP1 uop waiting",
             HoldCycles);
    hold_fp_csr = 1'b1;
    foreach (in.fp_csr[t]) in.fp_csr[t] = '0;
    f = '{valid: 1'b1, rclass: RC_FP, preg: '0};
    l = alloc_reg(RC_INT);
    d = alloc_reg(RC_INT);
    ul = null;
    up = null;
    kept = 0;
    fill_hold = 1'b1;
    hold_end = cycle + HoldCycles;
    for (int c = 0; c < HoldCycles + 20; c++) begin
      int   waiting;
      tid_t t;
      if (c == HoldCycles) fill_hold = 1'b0;

      // Keep fused multiply-adds waiting on FP0, from threads 1 and 2 in turn
      waiting = 0;
      foreach (model.entries[i]) begin
        if (model.entries[i].uop.port == PORT_FP0 && model.entries[i].a == PART_WAIT) waiting++;
      end
      t = tid_t'(1 + c % 2);
      if (c < HoldCycles + 4) begin
        for (int k = waiting; k < FmaWaiting; k++) begin
          plan_uops.push_back(plain(UC_FP_FMA, PORT_FP0, f, f, '0));
          plan_uops[plan_uops.size()-1].psrc3 = f;
        end
      end
      if (c == 0) begin
        t = '0;
        plan_uops.delete();
        plan_uops.push_back(plain(UC_LOAD, PORT_LOAD, ready_reg(), '0, l));
      end else if (c == FpAt) begin
        t = tid_t'(3 % NUM_THREADS);
        plan_uops.delete();
        plan_uops.push_back(plain(UC_FP_MISC, port_e'(NUM_PORTS - 1), f, f, d));
      end
      dispatch(t);
      if (c == 0) ul = find(0, l);
      if (c == FpAt) up = find(tid_t'(3 % NUM_THREADS), d);
      if (dut.u_read.keep_q) kept++;
    end
    fill_hold   = 1'b0;
    hold_fp_csr = 1'b0;

    if (ul == null || up == null) begin
      fail("fill-hold case: uops missing");
    end else begin
      waited = up.first_issue - up.ds_cycle;
      $display(
          "INFO: FP1 uop reached RR %0d cycles after DS (bound %0d), load %0d cycles after the input fell, load port kept %0d cycles",
          waited, FpWaitMax, ul.first_issue - hold_end, kept);
      if (kept == 0) fail("fill-hold case: the refused load did not keep the load port first");
      if (up.issues == 0 || waited > FpWaitMax) begin
        fail("fill-hold case: the FP1 uop waited past its bound beside a kept load port");
      end
      if (ul.issues == 0 || ul.first_issue < hold_end) begin
        fail("fill-hold case: the load did not issue after fill-pending fell");
      end
    end
    drain();
  endtask

  // A load refused by fill-pending keeps the load port first and is then
  // killed by its thread's squash, while an AMO of another thread waits for
  // its ROB head behind a uop whose source never becomes ready. No load can
  // use the kept loans, so keep_q must clear within two cycles of the squash
  // once the input is low, and stay clear.
  task automatic case_kept_load_killed();
    localparam int ClearMax = 2;
    localparam int Watch = 20;
    pr_t     never;
    pr_t     h;
    pr_t     a;
    pr_t     l;
    rn_uop_t amo;
    tb_uop_c ul;
    tb_uop_c ua;
    int      cleared;
    $display("INFO: directed: kept load killed while an AMO waits for its ROB head");
    never = alloc_reg(RC_INT);
    h = alloc_reg(RC_INT);
    a = alloc_reg(RC_INT);
    l = alloc_reg(RC_INT);

    // Hold thread 0's head on a source that nothing writes; the AMO behind
    // it has both sources in the register file
    sb_rdy[RC_INT][never.preg] = 1'b0;
    plan_uops.push_back(plain(UC_ALU, PORT_ALU0, never, '0, h));
    amo = plain(UC_AMO, PORT_LOAD, ready_reg(), ready_reg(), a);
    amo.serialize = 1'b1;
    plan_uops.push_back(amo);
    dispatch(0);
    ua = find(0, a);

    // Refuse thread 1's load until it keeps the load port first
    fill_hold = 1'b1;
    plan_uops.push_back(plain(UC_LOAD, PORT_LOAD, ready_reg(), '0, l));
    dispatch(1);
    ul = find(1, l);
    for (int i = 0; i < 6 && !dut.u_read.keep_q; i++) step();
    if (!dut.u_read.keep_q) fail("kept-load case: the refused load did not set keep_q");

    // Squash all of thread 1 and lower the input
    plan_squash = squash_make(SQ_TRAP, tid_t'(1), 1'b1, ul.uop.robid, head_of(1));
    fill_hold   = 1'b0;
    step();
    cleared = -1;
    for (int i = 0; i < Watch; i++) begin
      if (!dut.u_read.keep_q && cleared < 0) cleared = i;
      if (dut.u_read.keep_q && cleared >= 0) begin
        fail("kept-load case: keep_q set again with no load refused");
      end
      step();
    end
    $display("INFO: keep_q cleared %0d cycles after the squash (bound %0d)", cleared, ClearMax);
    if (cleared < 0 || cleared > ClearMax) fail("kept-load case: keep_q did not clear");
    if (ul == null || ul.issues != 0) fail("kept-load case: the killed load issued");
    if (ua == null || ua.issues != 0) fail("kept-load case: the AMO issued before its head");

    // Squash thread 0 too, so that the queues drain
    plan_squash = squash_make(SQ_TRAP, tid_t'(0), 1'b1, head_of(0), head_of(0));
    step();
    sb_rdy[RC_INT][never.preg] = 1'b1;
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Power-up state
  // ---------------------------------------------------------------------------
  // One power-up state: leave reset after five cycles, stay idle for 20, then
  // take random traffic with squashes and drain
  task automatic power_up_run();
    localparam int ResetCycles = 5;
    localparam int IdleCycles = 20;
    localparam int TrafficCycles = 60;
    $display("INFO: power-up: reset for %0d cycles, idle for %0d, traffic for %0d", ResetCycles,
             IdleCycles, TrafficCycles);
    do_reset(ResetCycles);
    p_ds = 0;
    repeat (IdleCycles) step();
    p_ds     = 60;
    p_squash = 20;
    repeat (TrafficCycles) step();
    drain();
  endtask

  // Run the bench again in its power-up part from other random initial
  // states. The simulator draws initial values once, when it starts, so each
  // state needs a process of its own. sh is started by this process, so its
  // parent's executable is this bench. The runs keep no coverage data, so
  // that they cannot overwrite this run's file.
  task automatic power_up_loop(int runs);
    int failed;
    failed = 0;
    $display("INFO: power-up: %0d runs from random initial states", runs);
    for (int k = 0; k < runs; k++) begin
      int status;
      status = $system(
          $sformatf(
              {
                "exec /proc/$PPID/exe +part=power_up +verilator+rand+reset+2 +verilator+seed+%0d",
                " +seed=%0d +verilator+coverage+file+/dev/null > power_up.log 2>&1"
              },
              k + 2,
              k + 2
          )
      );
      if (status != 0 || $system("grep -q '^PASS' power_up.log") != 0) begin
        failed++;
        $display("INFO: power-up: seed %0d failed", k + 2);
        $fflush();
        if (failed <= 3) void'($system("grep -E '^FAIL|Error|Assertion' power_up.log | head -4"));
      end
      if ((k + 1) % 100 == 0) $display("INFO: power-up: %0d runs done, %0d failed", k + 1, failed);
    end
    if (failed != 0) fail($sformatf("%0d of %0d power-up runs failed", failed, runs));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // +part=power_up runs one power-up state, +part=power_up_loop only the runs
  // from further power-up states, +part=wait and its three parts only the
  // wait-count cases, +part=div_overtaken only the overtaken divide, and
  // +power_up_runs sets the number of power-up states
  localparam int PowerUpRuns = 400;

  initial begin
    string part;
    int    seed;
    int    power_up_runs;
    if (!$value$plusargs("part=%s", part)) part = "all";
    if (!$value$plusargs("power_up_runs=%d", power_up_runs)) power_up_runs = PowerUpRuns;
    void'($urandom(32'h5eed_0002));
    model          = new();
    errors         = 0;
    cycle          = 0;
    p_ds           = 60;
    p_squash       = 0;
    p_miss         = 30;
    p_fill_pending = 0;
    p_dep          = 60;
    p_two_src      = 50;
    allow_div      = 1'b0;
    allow_serial   = 1'b0;
    allow_fp       = 1'b1;
    force_miss     = 1'b0;
    force_hit      = 1'b0;
    hold_ds        = 1'b0;
    plan_restore   = null;
    plan_squash    = '0;
    fill_on_loan   = 1'b0;
    fill_last      = 1'b0;
    fill_hold      = 1'b0;
    hold_fp_csr    = 1'b0;
    foreach (in.fp_csr[t]) in.fp_csr[t] = '0;

    if (part == "power_up") begin
      if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
      power_up_run();
      if (errors == 0) $display("PASS");
      else $display("FAIL: %0d errors", errors);
      $finish;
    end

    if (part == "power_up_loop") begin
      power_up_loop(power_up_runs);
      if (errors == 0) $display("PASS");
      else $display("FAIL: %0d errors", errors);
      $finish;
    end

    if (part == "div_overtaken") begin
      do_reset();
      hold_ds = 1'b1;
      case_div_overtaken();
      if (errors == 0) $display("PASS");
      else $display("FAIL: %0d errors", errors);
      $finish;
    end

    if (part inside {"wait", "wait_killed", "wait_held", "wait_short"}) begin
      wait (wait_done);
      if (wait_errors == 0) $display("PASS");
      else $display("FAIL: %0d errors", wait_errors);
      $finish;
    end

    do_reset();
    $display("INFO: reset done");

    hold_ds = 1'b1;
    case_back_to_back();
    case_ds_in_cancel_cycle();
    case_cancel_returns_entry();
    case_nonspec_waits();
    case_alu2_slots();
    case_alu2_gated_wait();
    case_alu2_three_chains();
    case_port_contention();
    case_restore_hold(UC_BRANCH, 1'b0);
    case_restore_hold(UC_JALR, 1'b1);
    case_restore_hold(UC_JAL, 1'b0);
    case_select_in_cancel_cycle();
    case_nonspec_in_resolve_cycle(1'b0);
    case_nonspec_in_resolve_cycle(1'b1);
    case_fill_on_loan();
    case_fill_hold_fp();
    case_kept_load_killed();
    hold_ds = 1'b0;

    $display("INFO: random dispatch and wakeup traffic");
    repeat (3000) step();
    $display("INFO: fill-pending, divides and serializing uops");
    p_fill_pending = 15;
    allow_serial   = 1'b1;
    allow_div      = 1'b1;
    repeat (3000) step();
    $display("INFO: read-port pressure: two sources, few dependencies");
    p_two_src = 100;
    p_dep     = 10;
    p_ds      = 90;
    repeat (2000) step();
    p_two_src = 50;
    p_dep     = 60;
    p_ds      = 60;
    $display("INFO: squashes under traffic");
    p_squash = 20;
    p_miss   = 60;
    repeat (4000) step();
    drain();

    $display("INFO: reset in mid-traffic");
    p_squash = 0;
    repeat (200) step();
    do_reset();
    repeat (1500) step();
    drain();

    // Run this case after the random traffic, so that the traffic keeps the
    // inputs it had without it
    hold_ds        = 1'b1;
    p_fill_pending = 0;
    case_div_overtaken();
    hold_ds = 1'b0;

    $display("INFO: %0d cycles, selects ALU0 %0d ALU1 %0d ALU2 %0d LOAD %0d STORE %0d", cycle,
             n_sel[0], n_sel[1], n_sel[2], n_sel[3], n_sel[4]);
    if (HAS_FP) $display("INFO: selects FP0 %0d FP1 %0d", n_sel[NUM_PORTS-2], n_sel[NUM_PORTS-1]);
    $display(
        "INFO: %0d speculative selects, %0d parts passed over, %0d squashes, %0d store data parts",
        n_spec_sel, model.n_passed, n_squash, n_store_data_first);
    $display(
        "INFO: %0d selects of killed entries, %0d cycles with a busy ALU port lent, %0d ALU uops passed over",
        n_killed_sel, model.arb.n_busy_lent, model.n_alu_passed);
    $display(
        "INFO: %0d ALU port cycles held, %0d selects dropped by a cancel, %0d cycles with a single-cycle ALU2 uop waiting",
        n_hold, n_cancel_sel, n_short_wait);
    $display("INFO: %0d parts selected in the cycle that clears their last bit, %0d dropped there",
             n_early_sel, n_early_drop);
    $display("INFO: %0d branch and jump requests held in restore cycles", n_br_held);
    for (int k = 0; k < NUM_WAIT_KINDS; k++) begin
      $display("INFO: oldest ready %s part unselected at most %0d cycles in a row (bound %0d)",
               WAIT_NAME[k], model.max_wait[k], WAIT_BOUND[k]);
      if (model.max_wait[k] > WAIT_BOUND[k])
        fail($sformatf("%s wait exceeds its bound", WAIT_NAME[k]));
    end
    $display("INFO: at most %0d cycles in a row passed over (bound %0d), ALU uops %0d (bound 2)",
             model.max_passed, RR_REFUSE_MAX, model.max_alu_passed);
    if (model.max_passed > RR_REFUSE_MAX) fail("read-port wait exceeds its bound");
    if (model.max_alu_passed > 2) fail("ALU wait for a lent port exceeds its bound");
    $display("INFO: %0d FP uops dropped at DS by the FP illegal-instruction check", n_fp_illegal);
    if (!wait_done) fail("the wait-count cases did not end");
    errors += wait_errors;
    if (part == "all") power_up_loop(power_up_runs);
    if (n_spec_sel == 0 || model.n_passed == 0 || n_squash == 0 || n_store_data_first == 0 ||
        n_killed_sel == 0 || n_cancel_sel == 0 || n_early_sel == 0 || n_early_drop == 0 ||
        model.arb.n_busy_lent == 0 || model.n_alu_passed == 0 || n_hold == 0 || n_br_held == 0 ||
        n_short_wait == 0 ||
        (HAS_FP && (n_fp_illegal == 0))) begin
      fail("a case class was never reached");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
