// Replay rule harness of rks_iq with rks_replay

`include "rks_defines.svh"

module rks_replay_formal
  import rks_pkg::*;
#(
    // One thread, two uops a group, eight registers, ALU uops and loads
    // only, no squash and no fill pending, for a deeper bound
    parameter bit NARROW   = 1'b0,
    // Check the two rules that need the dataflow, which take the solver far
    // longer than the others
    parameter bit DATAFLOW = 1'b0
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input rn_uop_t [RENAME_WIDTH-1:0] ds_uop_i,
    input squash_t                    squash_i,
    input robid_t  [ NUM_THREADS-1:0] rob_head_i,
    input fp_csr_t [ NUM_THREADS-1:0] fp_csr_i,
    input logic                       fill_pending_i,
    // LSU choices: miss or hit, response of a squashed load, fill
    input logic                       miss_i,
    input logic                       late_rsp_i,
    input logic                       fill_i,
    input logic    [             1:0] fill_pick_i
);

  localparam int unsigned LoadDelay = 6;
  localparam int unsigned NumFill = 4;
  // Physical registers the uops may name, each a destination at most once
  localparam int unsigned RegLimit = NARROW ? 8 : 16;

  issue_t        [    NUM_PORTS-1:0]                                iss;
  wakeup_t       [     NUM_WAKE-1:0]                                wakeup;
  wakeup_t       [NUM_LATE_WAKE-1:0]                                late_wakeup;
  shadow_alloc_t                                                    shadow_alloc;
  shadow_free_t                                                     shadow_free;
  ldvec_t                                                           ld_clear;
  ldvec_t                                                           ld_cancel;
  logic                                                             rsp_valid;
  load_rsp_t                                                        rsp;
  logic          [       NUM_IQ-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_release;
  src_rdy_t      [ RENAME_WIDTH-1:0][            2:0]               ds_rdy;

  rks_iq u_iq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ds_uop_i      (ds_uop_i),
      .ds_rdy_i      (ds_rdy),
      .squash_i      (squash_i),
      .rob_head_i    (rob_head_i),
      .iss_o         (iss),
      .fp_csr_i      (fp_csr_i),
      .wakeup_o      (wakeup),
      .late_wakeup_i (late_wakeup),
      .shadow_free_i (shadow_free),
      .shadow_alloc_o(shadow_alloc),
      .ld_clear_i    (ld_clear),
      .ld_cancel_i   (ld_cancel),
      .fill_pending_i(fill_pending_i),
      .iq_release_o  (iq_release)
  );

  rks_replay u_replay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .squash_i      (squash_i),
      .shadow_alloc_i(shadow_alloc),
      .shadow_free_o (shadow_free),
      .ld_rsp_valid_i(rsp_valid),
      .ld_rsp_i      (rsp),
      .ld_clear_o    (ld_clear),
      .ld_cancel_o   (ld_cancel)
  );

  function automatic iq_e queue_of(port_e port);
    unique case (port)
      PORT_ALU0, PORT_ALU1:  return IQ_INT0;
      PORT_ALU2:             return IQ_INT1;
      PORT_LOAD, PORT_STORE: return IQ_MEM;
      default:               return IQ_FP;
    endcase
  endfunction

  // Hold reset for the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Queue room and scoreboard slots
  // ---------------------------------------------------------------------------
  logic [NUM_IQ-1:0][IQ_CNT_W:0] occ_q = '0;
  logic [NUM_IQ-1:0][IQ_CNT_W:0] reserve;
  logic [NUM_IQ-1:0][IQ_CNT_W:0] released;

  always_comb begin
    reserve  = '0;
    released = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (ds_uop_i[k].valid && (ds_uop_i[k].uclass != UC_NOP) && (int'(queue_of(
              ds_uop_i[k].port
          )) < NUM_IQ)) begin
        reserve[queue_of(ds_uop_i[k].port)] = reserve[queue_of(ds_uop_i[k].port)] + 1'b1;
      end
    end
    for (int q = 0; q < NUM_IQ; q++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        released[q] = released[q] + iq_release[q][t];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NUM_IQ; q++) begin
      occ_q[q] <= occ_q[q] + reserve[q] - released[q];
    end
  end

  // ---------------------------------------------------------------------------
  // LSU
  // ---------------------------------------------------------------------------
  // A load in the issue register reaches the LSU two cycles later and is
  // answered four cycles after that. A load that a squash kills may still be
  // answered up to the cycle after the squash, and never later.
  typedef struct packed {
    logic    valid;
    logic    dying;
    logic    dead;
    tid_t    tid;
    robid_t  robid;
    lq_idx_t lq_idx;
    preg_t   pdst;
    logic    dst;
  } load_t;

  typedef struct packed {
    logic    valid;
    tid_t    tid;
    robid_t  robid;
    lq_idx_t lq_idx;
    preg_t   pdst;
    logic    dst;
  } fill_t;

  load_t   [LoadDelay-1:0] pipe_q = '0;
  load_t   [LoadDelay-1:0] pipe_d;
  load_t                   head;
  fill_t   [  NumFill-1:0] fill_q = '0;
  fill_t   [  NumFill-1:0] fill_d;
  logic                    answer;
  logic                    fill_go;
  wakeup_t                 fill_wake_q = '0;
  logic                    fill_room;
  logic    [          1:0] fill_slot;

  assign head = pipe_q[LoadDelay-1];
  assign answer = head.valid && !head.dead && (!head.dying || late_rsp_i);
  assign fill_go = !answer && fill_i && fill_q[fill_pick_i].valid;

  always_comb begin
    fill_room = 1'b0;
    fill_slot = '0;
    for (int f = NumFill - 1; f >= 0; f--) begin
      if (!fill_q[f].valid) begin
        fill_room = 1'b1;
        fill_slot = 2'(f);
      end
    end
  end

  always_comb begin
    rsp_valid = answer || fill_go;
    rsp       = '0;
    if (answer) begin
      rsp.tid    = head.tid;
      rsp.lq_idx = head.lq_idx;
      rsp.kind   = (miss_i && fill_room) ? LD_MISS : LD_HIT;
    end else if (fill_go) begin
      rsp.tid    = fill_q[fill_pick_i].tid;
      rsp.lq_idx = fill_q[fill_pick_i].lq_idx;
      rsp.kind   = LD_FILL;
    end
  end

  // Advance the loads and record the misses
  always_comb begin
    pipe_d[0]        = '0;
    pipe_d[0].valid  = iss[PORT_LOAD].valid && (iss[PORT_LOAD].uclass == UC_LOAD);
    pipe_d[0].tid    = iss[PORT_LOAD].tid;
    pipe_d[0].robid  = iss[PORT_LOAD].robid;
    pipe_d[0].lq_idx = iss[PORT_LOAD].lq_idx;
    pipe_d[0].pdst   = iss[PORT_LOAD].pdst.preg;
    pipe_d[0].dst    = iss[PORT_LOAD].pdst.valid;
    for (int s = 1; s < LoadDelay; s++) begin
      pipe_d[s] = pipe_q[s-1];
    end
    for (int s = 0; s < LoadDelay; s++) begin
      if (pipe_d[s].dying) begin
        pipe_d[s].dead = 1'b1;
      end
      if (squash_hit(squash_i, pipe_d[s].tid, pipe_d[s].robid)) begin
        pipe_d[s].dying = 1'b1;
      end
    end

    fill_d = fill_q;
    if (fill_go) begin
      fill_d[fill_pick_i].valid = 1'b0;
    end
    if (answer && (rsp.kind == LD_MISS) && !head.dying) begin
      fill_d[fill_slot] = '{
          valid: 1'b1,
          tid: head.tid,
          robid: head.robid,
          lq_idx: head.lq_idx,
          pdst: head.pdst,
          dst: head.dst
      };
    end
    for (int f = 0; f < NumFill; f++) begin
      if (squash_hit(squash_i, fill_d[f].tid, fill_d[f].robid)) begin
        fill_d[f].valid = 1'b0;
      end
    end
  end

  // The fill writes its register from the WB flop and wakes its consumers
  // one cycle later, without a load dependency
  always_ff @(posedge clk_i) begin
    pipe_q      <= pipe_d;
    fill_q      <= fill_d;
    fill_wake_q <= '0;
    if (fill_go && fill_q[fill_pick_i].dst) begin
      fill_wake_q <= '{valid: 1'b1, rclass: RC_INT, preg: fill_q[fill_pick_i].pdst, ldvec: '0};
    end
  end

  assign late_wakeup[0] = fill_wake_q;

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  // Kept as rks_prf keeps it: every wakeup sets a ready bit with its load
  // dependency at the end of its cycle, the cycle's masks apply, and DS clears
  // the ready bits of its destinations. A register that no uop has named as a
  // destination holds a committed value and is ready.
  logic   [RegLimit-1:0] sb_rdy_q = '1;
  ldvec_t [RegLimit-1:0] sb_vec_q = '0;
  logic   [RegLimit-1:0] dst_used_q = '0;
  logic   [RegLimit-1:0] src_old_q = '0;
  logic   [RegLimit-1:0] sb_rdy_d;
  ldvec_t [RegLimit-1:0] sb_vec_d;
  logic   [RegLimit-1:0] dst_used_d;
  logic   [RegLimit-1:0] src_old_d;

  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      pr_t [2:0] srcs;
      srcs = {ds_uop_i[k].psrc3, ds_uop_i[k].psrc2, ds_uop_i[k].psrc1};
      for (int s = 0; s < 3; s++) begin
        ds_rdy[k][s].ready = sb_rdy_q[srcs[s].preg[3:0]];
        ds_rdy[k][s].ldvec = sb_vec_q[srcs[s].preg[3:0]];
      end
    end
  end

  always_comb begin
    sb_rdy_d   = sb_rdy_q;
    sb_vec_d   = sb_vec_q;
    dst_used_d = dst_used_q;
    src_old_d  = src_old_q;
    for (int w = 0; w < NUM_WAKE + NUM_LATE_WAKE; w++) begin
      wakeup_t wake;
      wake = (w < NUM_WAKE) ? wakeup[w] : late_wakeup[w-NUM_WAKE];
      if (wake.valid && ((wake.ldvec & ld_cancel) == '0)) begin
        sb_rdy_d[wake.preg[3:0]] = 1'b1;
        sb_vec_d[wake.preg[3:0]] = wake.ldvec;
      end
    end
    for (int p = 0; p < RegLimit; p++) begin
      if ((sb_vec_d[p] & ld_cancel) != '0) begin
        sb_rdy_d[p] = 1'b0;
        sb_vec_d[p] = '0;
      end
      sb_vec_d[p] = sb_vec_d[p] & ~ld_clear;
    end
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (ds_uop_i[k].valid) begin
        for (int s = 0; s < 3; s++) begin
          pr_t src;
          src = (s == 0) ? ds_uop_i[k].psrc1 : ((s == 1) ? ds_uop_i[k].psrc2 : ds_uop_i[k].psrc3);
          if (src.valid && !ds_uop_i[k].src_in_group[s] && !dst_used_q[src.preg[3:0]]) begin
            src_old_d[src.preg[3:0]] = 1'b1;
          end
        end
        if (ds_uop_i[k].pdst.valid) begin
          sb_rdy_d[ds_uop_i[k].pdst.preg[3:0]]   = 1'b0;
          sb_vec_d[ds_uop_i[k].pdst.preg[3:0]]   = '0;
          dst_used_d[ds_uop_i[k].pdst.preg[3:0]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sb_rdy_q   <= sb_rdy_d;
    sb_vec_q   <= sb_vec_d;
    dst_used_q <= dst_used_d;
    src_old_q  <= src_old_d;
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // DS writes groups of one thread, of ALU uops, multiplies and loads with no
  // older store, whose sources carry only slots allocated before
  always_comb begin
    assume (rst_ni == started_q);
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (ds_uop_i[k].valid) begin
        assume (ds_uop_i[k].tid == ds_uop_i[0].tid);
        if (k > 0) begin
          assume (ds_uop_i[k-1].valid);
        end
        assume (!ds_uop_i[k].exc_valid);
        assume (!ds_uop_i[k].serialize);
        assume (!ds_uop_i[k].sq_any);
        assume (ds_uop_i[k].uclass inside {UC_ALU, UC_MUL, UC_LOAD});
        unique case (ds_uop_i[k].uclass)
          UC_ALU:  assume (ds_uop_i[k].port inside {PORT_ALU0, PORT_ALU1, PORT_ALU2});
          UC_MUL:  assume (ds_uop_i[k].port == PORT_ALU2);
          default: assume (ds_uop_i[k].port == PORT_LOAD);
        endcase
        // Integer uops read rs1 and rs2 only, and loads rs1 only
        assume (!ds_uop_i[k].psrc3.valid);
        if (ds_uop_i[k].uclass == UC_LOAD) begin
          assume (!ds_uop_i[k].psrc2.valid);
        end
        assume (ds_uop_i[k].psrc1.rclass == RC_INT);
        assume (ds_uop_i[k].psrc2.rclass == RC_INT);
        assume (ds_uop_i[k].psrc3.rclass == RC_INT);
        assume (ds_uop_i[k].pdst.rclass == RC_INT);
        assume (int'(ds_uop_i[k].psrc1.preg) < RegLimit);
        assume (int'(ds_uop_i[k].psrc2.preg) < RegLimit);
        assume (int'(ds_uop_i[k].psrc3.preg) < RegLimit);
        assume (int'(ds_uop_i[k].pdst.preg) < RegLimit);

        // A new destination is named once, never read before, and differs
        // from the group's other destinations
        if (ds_uop_i[k].pdst.valid) begin
          assume (!dst_used_q[ds_uop_i[k].pdst.preg[3:0]]);
          assume (!src_old_q[ds_uop_i[k].pdst.preg[3:0]]);
          for (int j = 0; j < RENAME_WIDTH; j++) begin
            if (j != k) begin
              assume (!ds_uop_i[j].valid || !ds_uop_i[j].pdst.valid ||
                      (ds_uop_i[j].pdst.preg != ds_uop_i[k].pdst.preg));
            end
          end
        end

        // A source made in the group names an older uop's destination, and
        // every other source names a register written before the group
        begin
          pr_t [2:0] srcs;
          srcs = {ds_uop_i[k].psrc3, ds_uop_i[k].psrc2, ds_uop_i[k].psrc1};
          for (int s = 0; s < 3; s++) begin
            logic in_group;
            in_group = 1'b0;
            for (int j = 0; j < k; j++) begin
              if (ds_uop_i[j].valid && ds_uop_i[j].pdst.valid &&
                  (ds_uop_i[j].pdst.preg == srcs[s].preg)) begin
                in_group = 1'b1;
              end
            end
            assume (!srcs[s].valid || (ds_uop_i[k].src_in_group[s] == in_group));
            for (int j = k; j < RENAME_WIDTH; j++) begin
              assume (!srcs[s].valid || !ds_uop_i[j].valid || !ds_uop_i[j].pdst.valid ||
                      (ds_uop_i[j].pdst.preg != srcs[s].preg));
            end
            if (!srcs[s].valid) begin
              assume (!ds_uop_i[k].src_in_group[s]);
            end
          end
        end
      end
    end
    for (int q = 0; q < NUM_IQ; q++) begin
      assume (occ_q[q] + reserve[q] <= (IQ_CNT_W + 1)'(IQ_SIZE));
    end
    if (NARROW) begin
      assume (!squash_i.valid);
      assume (!fill_pending_i);
      assume (!ds_uop_i[2].valid);
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        assume (!ds_uop_i[k].valid || (ds_uop_i[k].tid == '0));
        assume (!ds_uop_i[k].valid || (ds_uop_i[k].uclass != UC_MUL));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Load identity
  // ---------------------------------------------------------------------------
  // A load takes an LQ entry of its thread that no load in flight holds, as
  // rks_disp guarantees. The entry is held until the hit, the fill or the
  // squash of its load, and the harness keeps the load's destination there.
  typedef logic [3:0] reg_idx_t;

  logic [NUM_THREADS-1:0][LQ_PER_THREAD-1:0] lq_busy_q = '0;
  logic [NUM_THREADS-1:0][LQ_PER_THREAD-1:0] lq_busy_d;
  robid_t [NUM_THREADS-1:0][LQ_PER_THREAD-1:0] lq_robid_q = '0;
  robid_t [NUM_THREADS-1:0][LQ_PER_THREAD-1:0] lq_robid_d;
  reg_idx_t [NUM_THREADS-1:0][LQ_PER_THREAD-1:0] lq_dst_q = '0;
  reg_idx_t [NUM_THREADS-1:0][LQ_PER_THREAD-1:0] lq_dst_d;

  always_comb begin
    lq_busy_d  = lq_busy_q;
    lq_robid_d = lq_robid_q;
    lq_dst_d   = lq_dst_q;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 0; e < LQ_PER_THREAD; e++) begin
        if (squash_hit(squash_i, tid_t'(t), lq_robid_q[t][e])) begin
          lq_busy_d[t][e] = 1'b0;
        end
      end
    end
    if (answer && (rsp.kind == LD_HIT)) begin
      lq_busy_d[head.tid][head.lq_idx] = 1'b0;
    end
    if (fill_go) begin
      lq_busy_d[fill_q[fill_pick_i].tid][fill_q[fill_pick_i].lq_idx] = 1'b0;
    end
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (ds_uop_i[k].valid && (ds_uop_i[k].uclass == UC_LOAD)) begin
        lq_busy_d[ds_uop_i[k].tid][ds_uop_i[k].lq_idx]  = 1'b1;
        lq_robid_d[ds_uop_i[k].tid][ds_uop_i[k].lq_idx] = ds_uop_i[k].robid;
        lq_dst_d[ds_uop_i[k].tid][ds_uop_i[k].lq_idx]   = ds_uop_i[k].pdst.preg[3:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lq_busy_q  <= lq_busy_d;
    lq_robid_q <= lq_robid_d;
    lq_dst_q   <= lq_dst_d;
  end

  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (ds_uop_i[k].valid && (ds_uop_i[k].uclass == UC_LOAD)) begin
        assume (!lq_busy_q[ds_uop_i[k].tid][ds_uop_i[k].lq_idx]);
        for (int j = 0; j < k; j++) begin
          assume (!ds_uop_i[j].valid || (ds_uop_i[j].uclass != UC_LOAD) ||
                  (ds_uop_i[j].lq_idx != ds_uop_i[k].lq_idx));
        end
      end
    end
  end

  // Record the load of each shadow slot from its allocation to its clear or
  // cancel, and the hit or miss of the previous cycle
  logic     [NUM_SHADOW-1:0] owner_valid_q = '0;
  tid_t     [NUM_SHADOW-1:0] owner_tid_q = '0;
  lq_idx_t  [NUM_SHADOW-1:0] owner_lq_q = '0;
  logic                      miss_q = 1'b0;
  tid_t                      miss_tid_q = '0;
  lq_idx_t                   miss_lq_q = '0;
  reg_idx_t [NUM_SHADOW-1:0] slot_dst;

  always_comb begin
    for (int b = 0; b < NUM_SHADOW; b++) begin
      slot_dst[b] = lq_dst_q[owner_tid_q[b]][owner_lq_q[b]];
    end
  end

  always_ff @(posedge clk_i) begin
    owner_valid_q <= owner_valid_q & ~(ld_clear | ld_cancel);
    if (shadow_alloc.valid) begin
      owner_valid_q[shadow_alloc.slot] <= 1'b1;
      owner_tid_q[shadow_alloc.slot]   <= shadow_alloc.tid;
      owner_lq_q[shadow_alloc.slot]    <= shadow_alloc.lq_idx;
    end
    miss_q     <= answer && (rsp.kind == LD_MISS);
    miss_tid_q <= head.tid;
    miss_lq_q  <= head.lq_idx;
  end

  // ---------------------------------------------------------------------------
  // Dependencies
  // ---------------------------------------------------------------------------
  // Every register the harness names holds the loads whose results it was
  // computed from, found at DS through the sources of its producer
  logic [RegLimit-1:0][RegLimit-1:0] anc_q = '0;
  logic [RegLimit-1:0][RegLimit-1:0] anc_d;

  always_comb begin
    anc_d = anc_q;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (ds_uop_i[k].valid && ds_uop_i[k].pdst.valid) begin
        logic [RegLimit-1:0] from;
        pr_t  [         2:0] srcs;
        srcs = {ds_uop_i[k].psrc3, ds_uop_i[k].psrc2, ds_uop_i[k].psrc1};
        from = '0;
        if (ds_uop_i[k].uclass == UC_LOAD) begin
          from[ds_uop_i[k].pdst.preg[3:0]] = 1'b1;
        end
        for (int s = 0; s < 3; s++) begin
          if (srcs[s].valid) begin
            from = from | anc_d[srcs[s].preg[3:0]];
          end
        end
        anc_d[ds_uop_i[k].pdst.preg[3:0]] = from;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    anc_q <= anc_d;
  end

  // ---------------------------------------------------------------------------
  // Queue entries
  // ---------------------------------------------------------------------------
  logic   [NUM_IQ-1:0][IQ_SIZE-1:0]      q_valid;
  logic   [NUM_IQ-1:0][IQ_SIZE-1:0]      q_kill;
  logic   [NUM_IQ-1:0][IQ_SIZE-1:0]      q_written;
  logic   [NUM_IQ-1:0][IQ_SIZE-1:0]      q_grant;
  logic   [NUM_IQ-1:0][IQ_SIZE-1:0]      q_drop;
  logic   [NUM_IQ-1:0][IQ_SIZE-1:0]      q_held;
  logic   [NUM_IQ-1:0][IQ_SIZE-1:0]      q_wait_next;
  logic   [NUM_IQ-1:0][IQ_SIZE-1:0][2:0] q_rdy;
  ldvec_t [NUM_IQ-1:0][IQ_SIZE-1:0][2:0] q_vec;
  pr_t    [NUM_IQ-1:0][IQ_SIZE-1:0][2:0] q_src;
  ldvec_t [NUM_IQ-1:0][IQ_SIZE-1:0]      q_vec_all;

  // Read the same signals of every queue. The harness writes no store, so
  // part A is the whole uop. The part states are those of rks_iq_queue.
  localparam logic [1:0] PartWait = 2'd0;
  localparam logic [1:0] PartHeld = 2'd2;

  always_comb begin
    for (int i = 0; i < IQ_SIZE; i++) begin
      q_valid[IQ_INT0][i]     = u_iq.u_int0.valid_q[i];
      q_kill[IQ_INT0][i]      = u_iq.u_int0.kill[i];
      q_written[IQ_INT0][i]   = u_iq.u_int0.wr_any[i];
      q_grant[IQ_INT0][i]     = u_iq.u_int0.grant_a[i];
      q_drop[IQ_INT0][i]      = u_iq.u_int0.drop_a[i];
      q_held[IQ_INT0][i]      = u_iq.u_int0.part_a_q[i] == PartHeld;
      q_wait_next[IQ_INT0][i] = u_iq.u_int0.part_a_d[i] == PartWait;
      q_valid[IQ_INT1][i]     = u_iq.u_int1.valid_q[i];
      q_kill[IQ_INT1][i]      = u_iq.u_int1.kill[i];
      q_written[IQ_INT1][i]   = u_iq.u_int1.wr_any[i];
      q_grant[IQ_INT1][i]     = u_iq.u_int1.grant_a[i];
      q_drop[IQ_INT1][i]      = u_iq.u_int1.drop_a[i];
      q_held[IQ_INT1][i]      = u_iq.u_int1.part_a_q[i] == PartHeld;
      q_wait_next[IQ_INT1][i] = u_iq.u_int1.part_a_d[i] == PartWait;
      q_valid[IQ_MEM][i]      = u_iq.u_mem.valid_q[i];
      q_kill[IQ_MEM][i]       = u_iq.u_mem.kill[i];
      q_written[IQ_MEM][i]    = u_iq.u_mem.wr_any[i];
      q_grant[IQ_MEM][i]      = u_iq.u_mem.grant_a[i];
      q_drop[IQ_MEM][i]       = u_iq.u_mem.drop_a[i];
      q_held[IQ_MEM][i]       = u_iq.u_mem.part_a_q[i] == PartHeld;
      q_wait_next[IQ_MEM][i]  = u_iq.u_mem.part_a_d[i] == PartWait;
      for (int s = 0; s < 3; s++) begin
        q_rdy[IQ_INT0][i][s] = u_iq.u_int0.rdy_q[i][s];
        q_vec[IQ_INT0][i][s] = u_iq.u_int0.vec_q[i][s];
        q_src[IQ_INT0][i][s] = u_iq.u_int0.src_pr[i][s];
        q_rdy[IQ_INT1][i][s] = u_iq.u_int1.rdy_q[i][s];
        q_vec[IQ_INT1][i][s] = u_iq.u_int1.vec_q[i][s];
        q_src[IQ_INT1][i][s] = u_iq.u_int1.src_pr[i][s];
        q_rdy[IQ_MEM][i][s]  = u_iq.u_mem.rdy_q[i][s];
        q_vec[IQ_MEM][i][s]  = u_iq.u_mem.vec_q[i][s];
        q_src[IQ_MEM][i][s]  = u_iq.u_mem.src_pr[i][s];
      end
    end
    for (int q = 0; q < NUM_IQ; q++) begin
      for (int i = 0; i < IQ_SIZE; i++) begin
        q_vec_all[q][i] = q_vec[q][i][0] | q_vec[q][i][1] | q_vec[q][i][2];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Replay rule
  // ---------------------------------------------------------------------------
  // Loads whose fill each entry still waits for, set by the cancel that hits
  // the entry and cleared by the fill's wakeup of the load's destination
  logic [  NUM_IQ-1:0][IQ_SIZE-1:0][RegLimit-1:0] await_q = '0;
  logic [  NUM_IQ-1:0][IQ_SIZE-1:0][RegLimit-1:0] await_d;
  // Sources named by a wakeup of this cycle, and of the cycle before
  logic [  NUM_IQ-1:0][IQ_SIZE-1:0][         2:0] woken;
  logic [  NUM_IQ-1:0][IQ_SIZE-1:0][         2:0] woken_q = '0;
  logic [RegLimit-1:0]                            filled;

  always_comb begin
    filled = '0;
    if (late_wakeup[0].valid) begin
      filled[late_wakeup[0].preg[3:0]] = 1'b1;
    end
    for (int q = 0; q < NUM_IQ; q++) begin
      for (int i = 0; i < IQ_SIZE; i++) begin
        await_d[q][i] = await_q[q][i] & ~filled;
        if (q_valid[q][i] && !q_kill[q][i]) begin
          for (int b = 0; b < NUM_SHADOW; b++) begin
            if (ld_cancel[b] && q_vec_all[q][i][b]) begin
              await_d[q][i][slot_dst[b]] = 1'b1;
            end
          end
        end
        if (q_written[q][i]) begin
          await_d[q][i] = '0;
        end
        for (int s = 0; s < 3; s++) begin
          woken[q][i][s] = 1'b0;
          for (int w = 0; w < NUM_WAKE + NUM_LATE_WAKE; w++) begin
            wakeup_t wake;
            wake = (w < NUM_WAKE) ? wakeup[w] : late_wakeup[w-NUM_WAKE];
            if (wake.valid && q_src[q][i][s].valid && (wake.rclass == q_src[q][i][s].rclass) &&
                (wake.preg == q_src[q][i][s].preg)) begin
              woken[q][i][s] = q_valid[q][i] && !q_kill[q][i] && !q_written[q][i];
            end
          end
        end
      end
    end
  end

  // Sources that a cancel hit and no wakeup has named since
  logic [NUM_IQ-1:0][IQ_SIZE-1:0][2:0] hit_q = '0;
  logic [NUM_IQ-1:0][IQ_SIZE-1:0][2:0] hit_d;

  always_comb begin
    for (int q = 0; q < NUM_IQ; q++) begin
      for (int i = 0; i < IQ_SIZE; i++) begin
        for (int s = 0; s < 3; s++) begin
          hit_d[q][i][s] = (hit_q[q][i][s] || (q_valid[q][i] && q_rdy[q][i][s] &&
                                               ((q_vec[q][i][s] & ld_cancel) != '0))) &&
                           !woken[q][i][s] && !q_written[q][i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    await_q <= await_d;
    woken_q <= woken;
    hit_q   <= hit_d;
  end

  // Check every slot, entry and source, one property at a time
  logic cancel_ok;
  logic drop_ok;
  logic replay_ok;
  logic fill_ok;
  logic wake_ok;
  logic ancestor_ok;
  logic ready_ok;

  always_comb begin
    cancel_ok   = 1'b1;
    drop_ok     = 1'b1;
    replay_ok   = 1'b1;
    fill_ok     = 1'b1;
    wake_ok     = 1'b1;
    ancestor_ok = 1'b1;
    ready_ok    = 1'b1;
    for (int b = 0; b < NUM_SHADOW; b++) begin
      if (ld_cancel[b] && !(owner_valid_q[b] && miss_q && (owner_tid_q[b] == miss_tid_q) &&
                            (owner_lq_q[b] == miss_lq_q))) begin
        cancel_ok = 1'b0;
      end
    end
    for (int q = 0; q < NUM_IQ; q++) begin
      for (int i = 0; i < IQ_SIZE; i++) begin
        if (q_grant[q][i] && q_drop[q][i] && ((q_vec_all[q][i] & ld_cancel) == '0)) begin
          drop_ok = 1'b0;
        end
        if (q_valid[q][i] && !q_written[q][i] && q_held[q][i] && q_wait_next[q][i] &&
            ((q_vec_all[q][i] & ld_cancel) == '0)) begin
          replay_ok = 1'b0;
        end
        if (q_grant[q][i] && !q_kill[q][i] && (await_q[q][i] != '0)) begin
          fill_ok = 1'b0;
        end
        if (q_grant[q][i] && !q_kill[q][i] && (hit_q[q][i] != '0)) begin
          wake_ok = 1'b0;
        end
        for (int s = 0; s < 3; s++) begin
          for (int b = 0; b < NUM_SHADOW; b++) begin
            if (q_valid[q][i] && q_vec[q][i][s][b] &&
                !(owner_valid_q[b] && anc_q[q_src[q][i][s].preg[3:0]][slot_dst[b]])) begin
              ancestor_ok = 1'b0;
            end
          end
          if (woken_q[q][i][s] && !q_rdy[q][i][s]) begin
            ready_ok = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    if (started_q) begin
      // Cancels come only from a miss of the slot's own load
      a_cancel_missed : assert (cancel_ok);

      // A part is dropped or returned to waiting only for a cancelled bit
      a_drop_cancelled : assert (drop_ok);
      a_replay_cancelled : assert (replay_ok);

      // A source that a cancel hit is named by a wakeup before its part is
      // selected, and a source that a wakeup names is ready in the next cycle
      a_replay_waits_wake : assert (wake_ok);
      a_wake_sets_ready : assert (ready_ok);

      // Every bit names a slot whose load the source was computed from, and
      // a cancelled part is not selected before the fill of its load
      if (DATAFLOW) begin
        a_vec_ancestor : assert (ancestor_ok);
        a_replay_waits_fill : assert (fill_ok);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cover
  // ---------------------------------------------------------------------------
  // Mark an entry that a cancel returned to waiting until the entry is
  // written again, as the cover property c_replay_again does
  logic [NUM_IQ-1:0][IQ_SIZE-1:0] replayed_q = '0;
  logic                           again;
  logic                           replay_any;

  always_comb begin
    again      = 1'b0;
    replay_any = 1'b0;
    for (int q = 0; q < NUM_IQ; q++) begin
      again      = again || ((u_iq.replay[q] & replayed_q[q]) != '0);
      replay_any = replay_any || (u_iq.replay[q] != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NUM_IQ; q++) begin
      replayed_q[q] <= (replayed_q[q] | u_iq.replay[q]) & ~q_written[q];
    end
  end

  // Show a replay and a second cancel of one part
  always_comb begin
    if (started_q) begin
      c_replay : cover (replay_any);
      c_replay_again : cover (again);
    end
  end

endmodule
