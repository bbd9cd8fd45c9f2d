// ROB unit testbench

`include "rks_defines.svh"

module tb_rks_rob;
  import rks_pkg::*;

  localparam int NT = NUM_THREADS;
  localparam int NA = NUM_AREG_INT;
  localparam int NPI = NUM_PREG_INT;
  localparam int NPF = HAS_FP ? NUM_PREG_FP : 1;
  localparam int NAF = HAS_FP ? NUM_AREG_FP : 0;
  localparam int W = COMMIT_WIDTH;
  localparam longint WATCHDOG_CYCLES = 60000;
  localparam int STALL_LIMIT = 2000;
  localparam int PORT_ALU0_I = 0;
  localparam int PORT_ALU1_I = 1;
  localparam int PORT_ALU2_I = 2;
  localparam int PORT_LOAD_I = 3;
  localparam int PORT_STORE_I = 4;
  localparam int PORT_FP0_I = 5;
  localparam int PORT_FP1_I = 6;

  typedef enum int {
    K_ALU,
    K_MUL,
    K_LOAD,
    K_STORE,
    K_AMO,
    K_BRANCH,
    K_JALR,
    K_FP,
    K_CSR,
    K_FENCE,
    K_FENCE_I,
    K_MRET,
    K_ECALL,
    K_EBREAK,
    K_NOP
  } kind_e;

  localparam int GROUP_END = -1;
  localparam int FE_EXC = 100;
  localparam int SET_MIE = 101;
  localparam int SET_IRQ_EN = 102;
  localparam int BR_CK_LATE = 103;
  localparam int BR_NOCK_LATE = 104;
  localparam int LD_EXC_LATE = 105;
  localparam int BR_NOCK_SOON = 106;
  localparam int BR_NOCK_LATER = 107;
  localparam int MINSTRET_WRITE = 108;
  localparam int MINSTRET_READ = 109;
  localparam int INSTRET_READ = 110;
  // Partitions of eight entries take shorter walk scripts and delays
  localparam bit SMALL_PART = (ROB_SIZE / NUM_THREADS) < 16;

  typedef enum int {
    T_NONE,
    T_EXC,
    T_INT,
    T_MRET,
    T_FENCE_I,
    T_REFETCH
  } trap_e;

  // Uop as the testbench pipeline and the reference model see it
  typedef struct {
    int          id;
    kind_e       kind;
    robid_t      robid;
    xlen_t       pc;
    bit          rvc;
    logic [31:0] insn;
    bit          serialize;
    bit          dst_valid;
    reg_class_e  rclass;
    areg_idx_t   areg;
    preg_t       preg;
    preg_t       preg_old;
    bit          fe_exc;
    exc_cause_e  fe_cause;
    bit          ckpt;
    bit          written;
    bit          done;
    bit          exc;
    exc_cause_e  cause;
    xlen_t       tval;
    logic [4:0]  fflags;
    bit          refetch;
    longint      sched;
    bit          csr_illegal;
    bit          csr_read;
    bit          instret_write;
    bit          force_exc;
    int          delay;
    fp_op_e      fop;
    logic [2:0]  rm;
  } uop_t;

  typedef struct {
    reg_class_e rclass;
    areg_idx_t  areg;
    preg_t      preg;
    preg_t      preg_old;
    bit         map_write;
  } witem_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                            clk;
  logic                                            rst_n;
  cfg_t                                            cfg;
  rn1_sum_t                                        rn1_sum;
  rn_uop_t       [RENAME_WIDTH-1:0]                ds_uop;
  complete_t     [   NUM_PORTS-1:0]                complete;
  refetch_t                                        refetch;
  br_res_t                                         br_ex;
  br_res_t                                         br_res;
  robid_t        [          NT-1:0]                tail;
  robid_t        [          NT-1:0]                head;
  part_t         [          NT-1:0]                part;
  tmask_t                                          active;
  logic                                            drain;
  logic          [          NT-1:0][ROB_CNT_W-1:0] release_cnt;
  squash_t                                         squash;
  tmask_t                                          squash_thread;
  redirect_t     [          NT-1:0]                redirect;
  commit_t       [           W-1:0]                commit;
  walk_t         [  WALK_WIDTH-1:0]                walk;
  tmask_t                                          walk_busy;
  map_copy_t                                       map_copy;
  logic          [          NT-1:0][          2:0] st_release;
  logic          [          NT-1:0]                st_ready;
  logic          [          NT-1:0]                st_drain;
  logic          [          NT-1:0][          2:0] irq;
  csr_req_t                                        csr_req;
  csr_rsp_t                                        csr_rsp;
  fp_csr_t       [          NT-1:0]                fp_csr;
  logic          [           W-1:0]                cmt_valid;
  commit_trace_t [           W-1:0]                cmt;

  rks_rob u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .rn1_sum_i         (rn1_sum),
      .ds_uop_i          (ds_uop),
      .complete_i        (complete),
      .refetch_i         (refetch),
      .br_ex_i           (br_ex),
      .tail_o            (tail),
      .head_o            (head),
      .part_o            (part),
      .active_o          (active),
      .drain_o           (drain),
      .release_o         (release_cnt),
      .squash_o          (squash),
      .squash_thread_o   (squash_thread),
      .redirect_o        (redirect),
      .commit_o          (commit),
      .walk_o            (walk),
      .walk_busy_o       (walk_busy),
      .map_copy_o        (map_copy),
      .st_release_o      (st_release),
      .st_release_ready_i(st_ready),
      .st_drain_i        (st_drain),
      .irq_i             (irq),
      .csr_req_i         (csr_req),
      .csr_rsp_o         (csr_rsp),
      .fp_csr_o          (fp_csr),
      .cmt_valid_o       (cmt_valid),
      .cmt_o             (cmt)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference model and testbench pipeline state
  // ---------------------------------------------------------------------------
  longint         cyc;
  longint         trace_from;
  longint         trace_to;
  int             errors;
  int             next_id;
  uop_t           rob_q                  [ NT] [$];
  witem_t         wlist                  [ NT] [$];
  int             killed_unrel           [ NT];
  bit             m_trapwalk             [ NT];
  robid_t         m_head                 [ NT];
  robid_t         m_tail                 [ NT];
  robid_t         m_stop                 [ NT];
  int             exp_rel_sq             [ NT];
  tmask_t         m_active;
  tmask_t         cfg_prev_target;
  int_map_t       spec_int               [ NT];
  int_map_t       cmt_int                [ NT];
  fp_map_t        spec_fp                [ NT];
  fp_map_t        cmt_fp                 [ NT];
  bit             free_int               [NPI];
  bit             free_fp                [NPF];
  int_map_t       snap_int               [int];
  fp_map_t        snap_fp                [int];

  bit             c_mie                  [ NT];
  bit             c_mpie                 [ NT];
  logic     [1:0] c_fs                   [ NT];
  xlen_t          c_mtvec                [ NT];
  xlen_t          c_mepc                 [ NT];
  xlen_t          c_mcause               [ NT];
  xlen_t          c_mtval                [ NT];
  xlen_t          c_mscratch             [ NT];
  logic     [2:0] c_irqen                [ NT];
  logic     [4:0] c_fflags               [ NT];
  logic     [2:0] c_frm                  [ NT];
  xlen_t          c_minstret             [ NT];
  xlen_t          mcyc_val               [ NT];
  longint         mcyc_at                [ NT];
  logic     [2:0] irq_prev               [ NT];

  int             outst                  [ NT];
  longint         drain_due              [ NT] [$];
  xlen_t          next_pc                [ NT];
  int             credits                [ NT];
  tid_t           last_tid;

  bit             adm_valid;
  tid_t           adm_tid;
  uop_t           adm_uops               [  $];
  bit             ds_valid;
  tid_t           ds_tid;
  int             ds_ids                 [  $];

  int             pred_offer             [ NT];
  trap_e          pred_trap;
  tid_t           pred_tid;
  uop_t           pred_head;
  logic     [5:0] pred_cause;
  int             last_commit            [ NT];

  // Per-phase stimulus knobs, in percent
  int             p_branch;
  int             p_mispredict;
  int             p_ckpt;
  int             p_exc;
  int             p_irq_change;
  int             p_csr;
  bit             csr_counter_writes;
  csr_op_e        dir_csr_op;
  bit             dir_after_write;
  xlen_t          dir_written;
  int             dir_minstret_reads;
  int             p_st_ready;
  int             branch_delay;
  bit             admit_en;
  bit             directed;
  int             script                 [  $];
  int             dir_hits               [  3];
  bit             in_reset;

  // Scenario counters
  int             cov_restore_in_walk;
  int             cov_walk_extend;
  int             cov_trap_in_walk;
  int             cov_mp_and_trap;
  int             cov_sq_ds              [  3];
  int             cov_sq_rn1             [  3];
  int             cov_trap_ds;
  int             cov_trap_rn1;
  int             cov_fence_wait;
  int             cov_irq_held;
  int             cov_store_held;
  int             cov_repartition;
  int             cov_park_busy;
  int             cov_reset;
  int             cov_traps              [  6];
  int             cov_commits;
  int             cov_walk_slots;
  int             cov_full_commit;
  int             cov_instret_after_full;
  int             full_tid;
  int             cov_ex_killed;
  int             cov_fp_illegal;
  int             cov_fp_rm_illegal;
  int             cov_fp_retired;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int pct(int p);
    return ($urandom_range(99) < p) ? 1 : 0;
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, msg);
  endtask

  // Partition of the specification: equal power-of-two shares in thread order
  function automatic void part_spec(tmask_t act, int t, output robid_t base, output robid_t mask);
    int n;
    int rank;
    int share;
    n    = 0;
    rank = 0;
    for (int u = 0; u < NT; u++) begin
      n += int'(act[u]);
      if (u < t) rank += int'(act[u]);
    end
    share = (n > 2) ? 4 : ((n > 1) ? 2 : 1);
    mask  = robid_t'(ROB_SIZE / share - 1);
    base  = act[t] ? robid_t'(rank * (ROB_SIZE / share)) : '0;
  endfunction

  function automatic robid_t step(int t, robid_t idx, int k);
    robid_t base;
    robid_t mask;
    part_spec(m_active, t, base, mask);
    return base | robid_t'((int'(idx & mask) + k) & int'(mask));
  endfunction

  function automatic tmask_t eff_target(tmask_t en);
    return (en == '0) ? tmask_t'(1) : en;
  endfunction

  function automatic int find_uop(int t, int id);
    for (int i = 0; i < rob_q[t].size(); i++) begin
      if (rob_q[t][i].id == id) return i;
    end
    return -1;
  endfunction

  function automatic int find_any(int id, output int t);
    for (int u = 0; u < NT; u++) begin
      int i;
      i = find_uop(u, id);
      if (i >= 0) begin
        t = u;
        return i;
      end
    end
    t = 0;
    return -1;
  endfunction

  // Admission leaves one entry of each partition unused, so that the entry
  // after a mispredicted branch never equals the head
  // ---------------------------------------------------------------------------
  // Register pool, standing in for the free list
  // ---------------------------------------------------------------------------
  function automatic int pool_count(reg_class_e rc);
    int n;
    n = 0;
    if (rc == RC_INT) begin
      for (int i = 0; i < NPI; i++) n += int'(free_int[i]);
    end else begin
      for (int i = 0; i < NPF; i++) n += int'(free_fp[i]);
    end
    return n;
  endfunction

  function automatic int pool_pop(reg_class_e rc);
    int n;
    int pick;
    n = pool_count(rc);
    if (n == 0) return -1;
    pick = $urandom_range(n - 1);
    for (int i = 0; i < ((rc == RC_INT) ? NPI : NPF); i++) begin
      if ((rc == RC_INT) ? free_int[i] : free_fp[i]) begin
        if (pick == 0) begin
          if (rc == RC_INT) free_int[i] = 1'b0;
          else free_fp[i] = 1'b0;
          return i;
        end
        pick--;
      end
    end
    return -1;
  endfunction

  task automatic pool_push(reg_class_e rc, preg_t p, string why);
    if (rc == RC_INT) begin
      if (int'(p) >= NPI || free_int[p]) fail($sformatf("%s: integer p%0d freed twice", why, p));
      else free_int[p] = 1'b1;
    end else begin
      if (int'(p) >= NPF || free_fp[p]) fail($sformatf("%s: FP p%0d freed twice", why, p));
      else free_fp[p] = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // CSR model
  // ---------------------------------------------------------------------------
  function automatic xlen_t csr_read(int t, logic [11:0] addr, bit write, output bit illegal);
    xlen_t v;
    bit    fp_csr;
    bit    fp_ok;
    v       = '0;
    illegal = 1'b0;
    fp_csr  = (addr == CSR_FFLAGS) || (addr == CSR_FRM) || (addr == CSR_FCSR);
    fp_ok   = HAS_FP && (c_fs[t] != 2'b00);
    case (addr)
      CSR_FFLAGS: v = xlen_t'(c_fflags[t]);
      CSR_FRM: v = xlen_t'(c_frm[t]);
      CSR_FCSR: v = xlen_t'({c_frm[t], c_fflags[t]});
      CSR_MSTATUS: begin
        v[3]     = c_mie[t];
        v[7]     = c_mpie[t];
        v[12:11] = 2'b11;
        v[14:13] = c_fs[t];
        v[63]    = (c_fs[t] == 2'b11);
      end
      CSR_MISA: v = HAS_FP ? 64'h8000_0000_0000_112D : 64'h8000_0000_0000_1105;
      CSR_MIE:
      v = (xlen_t'(c_irqen[t][2]) << 11) | (xlen_t'(c_irqen[t][1]) << 3) |
                        (xlen_t'(c_irqen[t][0]) << 7);
      CSR_MTVEC: v = c_mtvec[t];
      CSR_MSCRATCH: v = c_mscratch[t];
      CSR_MEPC: v = c_mepc[t];
      CSR_MCAUSE: v = c_mcause[t];
      CSR_MTVAL: v = c_mtval[t];
      CSR_MIP:
      v = (xlen_t'(irq_prev[t][2]) << 11) | (xlen_t'(irq_prev[t][1]) << 3) |
                        (xlen_t'(irq_prev[t][0]) << 7);
      CSR_MCYCLE, CSR_CYCLE: v = mcyc_val[t] + xlen_t'(cyc - mcyc_at[t] - 1);
      CSR_MINSTRET, CSR_INSTRET: v = c_minstret[t];
      CSR_MHARTID: v = xlen_t'(t);
      default: illegal = 1'b1;
    endcase
    if (fp_csr && !fp_ok) begin
      illegal = 1'b1;
      v       = '0;
    end
    if (write && (addr[11:10] == 2'b11)) illegal = 1'b1;
    return v;
  endfunction

  task automatic csr_write(int t, logic [11:0] addr, xlen_t w);
    case (addr)
      CSR_FFLAGS: begin
        c_fflags[t] = w[4:0];
        c_fs[t]     = 2'b11;
      end
      CSR_FRM: begin
        c_frm[t] = w[2:0];
        c_fs[t]  = 2'b11;
      end
      CSR_FCSR: begin
        c_fflags[t] = w[4:0];
        c_frm[t]    = w[7:5];
        c_fs[t]     = 2'b11;
      end
      CSR_MSTATUS: begin
        c_mie[t]  = w[3];
        c_mpie[t] = w[7];
        c_fs[t]   = HAS_FP ? w[14:13] : 2'b00;
      end
      CSR_MIE:      c_irqen[t] = {w[11], w[3], w[7]};
      CSR_MTVEC:    c_mtvec[t] = {w[63:2], 2'b00};
      CSR_MSCRATCH: c_mscratch[t] = w;
      CSR_MEPC:     c_mepc[t] = {w[63:1], 1'b0};
      CSR_MCAUSE:   c_mcause[t] = w;
      CSR_MTVAL:    c_mtval[t] = w;
      CSR_MCYCLE: begin
        mcyc_val[t] = w;
        mcyc_at[t]  = cyc;
      end
      CSR_MINSTRET: c_minstret[t] = w;
      default:      ;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Reset of the model
  // ---------------------------------------------------------------------------
  task automatic model_reset();
    m_active        = '1;
    cfg_prev_target = '1;
    cfg             = '0;
    cfg.thread_en   = '1;
    for (int t = 0; t < NT; t++) begin
      robid_t base;
      robid_t mask;
      part_spec(m_active, t, base, mask);
      rob_q[t].delete();
      wlist[t].delete();
      drain_due[t].delete();
      killed_unrel[t] = 0;
      m_trapwalk[t]   = 1'b0;
      m_head[t]       = base;
      m_tail[t]       = base;
      m_stop[t]       = base;
      exp_rel_sq[t]   = 0;
      credits[t]      = int'(mask);
      for (int e = 0; e < NA; e++) begin
        spec_int[t][e] = preg_t'(t * NA + e);
        cmt_int[t][e]  = preg_t'(t * NA + e);
      end
      for (int e = 0; e < NUM_AREG_FP; e++) begin
        spec_fp[t][e] = HAS_FP ? preg_t'(t * NUM_AREG_FP + e) : '0;
        cmt_fp[t][e]  = HAS_FP ? preg_t'(t * NUM_AREG_FP + e) : '0;
      end
      c_mie[t]       = 1'b0;
      c_mpie[t]      = 1'b0;
      c_fs[t]        = 2'b00;
      c_mtvec[t]     = '0;
      c_mepc[t]      = '0;
      c_mcause[t]    = '0;
      c_mtval[t]     = '0;
      c_mscratch[t]  = '0;
      c_irqen[t]     = '0;
      c_fflags[t]    = '0;
      c_frm[t]       = '0;
      c_minstret[t]  = '0;
      mcyc_val[t]    = '0;
      mcyc_at[t]     = cyc;
      irq_prev[t]    = '0;
      outst[t]       = 0;
      next_pc[t]     = 64'h8000_0000 + (xlen_t'(t) << 20);
      last_commit[t] = int'(cyc);
      pred_offer[t]  = 0;
    end
    for (int i = 0; i < NPI; i++) free_int[i] = (i >= NT * NA);
    for (int i = 0; i < NPF; i++) free_fp[i] = HAS_FP && (i >= NT * NUM_AREG_FP);
    snap_int.delete();
    snap_fp.delete();
    adm_valid = 1'b0;
    adm_uops.delete();
    ds_valid = 1'b0;
    ds_ids.delete();
    pred_trap = T_NONE;
    rn1_sum   = '0;
    ds_uop    = '0;
    complete  = '0;
    refetch   = '0;
    br_ex     = '0;
    br_res    = '0;
    ex_id     = -1;
    pend_trap = T_NONE;
    st_ready  = '0;
    st_drain  = '0;
    irq       = '0;
    csr_req   = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Phase A: registered outputs of this cycle
  // ---------------------------------------------------------------------------
  task automatic observe();
    int got[NT];
    int stores[NT];
    int normal_sum;
    int offer_sum;
    int trap_slot;
    for (int t = 0; t < NT; t++) begin
      got[t]    = 0;
      stores[t] = 0;
    end
    normal_sum = 0;
    trap_slot  = (pred_trap inside {T_EXC, T_INT, T_MRET, T_FENCE_I}) ? 1 : 0;

    // Check the trap slot predicted last cycle
    if (trap_slot != 0) begin
      if (!commit[0].valid || (commit[0].tid != pred_tid) || (commit[0].robid != pred_head.robid) ||
          (commit[0].pc != pred_head.pc)) begin
        fail($sformatf(
             "trap slot of thread %0d robid %0d missing or wrong", pred_tid, pred_head.robid));
      end else if (pred_trap inside {T_EXC, T_INT}) begin
        if (!commit[0].trap || (commit[0].cause != pred_cause) || !cmt_valid[0] || !cmt[0].trap ||
            (cmt[0].cause != pred_cause) || (cmt[0].pc != pred_head.pc)) begin
          fail($sformatf("trap slot cause %0h, expected %0h", commit[0].cause, pred_cause));
        end
      end else if (commit[0].trap) begin
        fail("mret or fence.i reported as a trap instead of retiring");
      end
    end

    for (int s = 0; s < W; s++) begin
      int   t;
      uop_t u;
      if (cmt_valid[s] != commit[s].valid) fail("cmt_valid differs from commit valid");
      if (!commit[s].valid || commit[s].trap) begin
        if (commit[s].trap && (s != 0)) fail("trap outside slot 0");
        continue;
      end
      t = int'(commit[s].tid);
      if (rob_q[t].size() == 0) begin
        fail($sformatf("thread %0d retired robid %0d with nothing live", t, commit[s].robid));
        continue;
      end
      u = rob_q[t][0];
      if ((commit[s].robid != u.robid) || (commit[s].pc != u.pc) ||
          (commit[s].dst_valid != u.dst_valid) ||
          (u.dst_valid && ((commit[s].rclass != u.rclass) || (commit[s].areg != u.areg) ||
                           (commit[s].preg != u.preg) || (commit[s].preg_old != u.preg_old))) ||
          (commit[s].store != (u.kind == K_STORE)) ||
          (commit[s].load != (u.kind inside {K_LOAD, K_AMO})) ||
          (commit[s].serialize != u.serialize)) begin
        fail($sformatf(
             "slot %0d thread %0d retired robid %0d pc %0h, expected robid %0d pc %0h",
             s,
             t,
             commit[s].robid,
             commit[s].pc,
             u.robid,
             u.pc
             ));
      end
      if (!u.done || u.exc || !u.written)
        fail($sformatf("thread %0d retired an incomplete uop", t));
      if ((cmt[s].tid != commit[s].tid) || (cmt[s].pc != commit[s].pc) ||
          (cmt[s].preg != commit[s].preg) || (cmt[s].store != commit[s].store)) begin
        fail("commit trace differs from commit_o");
      end
      void'(rob_q[t].pop_front());
      m_head[t] = step(t, m_head[t], 1);
      got[t]++;
      if (!((s == 0) && (trap_slot != 0))) normal_sum++;
      last_commit[t] = int'(cyc);
      cov_commits++;

      // Apply the retirement to committed state
      if (u.dst_valid) begin
        if (u.rclass == RC_INT) cmt_int[t][int'(u.areg)-1] = u.preg;
        else cmt_fp[t][u.areg] = u.preg;
        pool_push(u.rclass, u.preg_old, "commit");
      end
      if (u.kind == K_STORE) stores[t]++;

      // Count the uop unless it wrote minstret, whose write replaces its own count
      if (!u.instret_write) c_minstret[t] = c_minstret[t] + 1;
      if (HAS_FP) begin
        if ((u.kind == K_FP) || (u.dst_valid && (u.rclass == RC_FP))) cov_fp_retired++;
        c_fflags[t] = c_fflags[t] | u.fflags;
        if ((u.dst_valid && (u.rclass == RC_FP)) || (u.fflags != '0)) c_fs[t] = 2'b11;
      end
    end

    // Check the slot sharing rule against the offers of last cycle
    offer_sum = 0;
    for (int t = 0; t < NT; t++) offer_sum += pred_offer[t];
    if (offer_sum + trap_slot <= W) begin
      for (int t = 0; t < NT; t++) begin
        int normal;
        normal = got[t] - (((trap_slot != 0) && (pred_tid == tid_t'(t)) &&
                            (pred_trap inside {T_MRET, T_FENCE_I})) ? 1 : 0);
        if (normal != pred_offer[t]) begin
          fail($sformatf(
               "thread %0d retired %0d, offered %0d with free slots", t, normal, pred_offer[t]));
        end
      end
    end else begin
      if (normal_sum + trap_slot != W)
        fail($sformatf("only %0d of %0d slots used", normal_sum + trap_slot, W));
      for (int t = 0; t < NT; t++) begin
        if (got[t] > pred_offer[t] + (((trap_slot != 0) && (pred_tid == tid_t'(t))) ? 1 : 0)) begin
          fail($sformatf("thread %0d retired more than it offered", t));
        end
      end
    end
    if (normal_sum + trap_slot == W) cov_full_commit++;

    // Note a thread that retired four uops last cycle for the minstret probe
    full_tid = -1;
    for (int t = 0; t < NT; t++) begin
      if (got[t] == W) full_tid = t;
    end

    // Check store releases and queue their drains
    for (int t = 0; t < NT; t++) begin
      if (int'(st_release[t]) != stores[t]) begin
        fail($sformatf("thread %0d st_release %0d, expected %0d", t, st_release[t], stores[t]));
      end
      for (int k = 0; k < stores[t]; k++) begin
        longint due;
        due = cyc + 1 + longint'($urandom_range(14));
        if ((drain_due[t].size() > 0) && (due <= drain_due[t][$])) due = drain_due[t][$] + 1;
        drain_due[t].push_back(due);
      end
      outst[t] += stores[t];
    end

    // Check releases, including walks that ended last cycle
    for (int t = 0; t < NT; t++) begin
      int exp;
      exp = got[t] + exp_rel_sq[t];
      exp_rel_sq[t] = 0;
      if (!walk_busy[t] && (killed_unrel[t] > 0)) begin
        if (wlist[t].size() != 0) begin
          fail($sformatf("thread %0d walk ended with %0d registers not freed", t, wlist[t].size()));
          wlist[t].delete();
        end
        exp += killed_unrel[t];
        m_tail[t] = m_trapwalk[t] ? m_head[t] : m_stop[t];
        killed_unrel[t] = 0;
        m_trapwalk[t] = 1'b0;
      end
      if (walk_busy[t] && (killed_unrel[t] == 0))
        fail($sformatf("thread %0d busy with no walk", t));
      if (int'(release_cnt[t]) != exp) begin
        fail($sformatf("thread %0d release %0d, expected %0d", t, release_cnt[t], exp));
      end
      credits[t] += int'(release_cnt[t]);
    end

    // Check repartition and drain
    if (active != m_active) begin
      cov_repartition++;
      if (active != eff_target(cfg_prev_target)) fail("active set differs from the request");
      for (int t = 0; t < NT; t++) begin
        if ((rob_q[t].size() != 0) || (killed_unrel[t] != 0)) fail("repartition with a busy ROB");
      end
      m_active = active;
      for (int t = 0; t < NT; t++) begin
        robid_t base;
        robid_t mask;
        part_spec(m_active, t, base, mask);
        m_head[t]  = base;
        m_tail[t]  = base;
        credits[t] = int'(mask);
      end
    end
    if (drain != (eff_target(cfg_prev_target) != active)) fail("drain_o wrong");

    for (int t = 0; t < NT; t++) begin
      robid_t base;
      robid_t mask;
      part_spec(m_active, t, base, mask);
      if ((part[t].mask != mask) || (m_active[t] && (part[t].base != base))) begin
        fail($sformatf(
             "thread %0d partition %0d/%0d, expected %0d/%0d",
             t,
             part[t].base,
             part[t].mask,
             base,
             mask
             ));
      end
      if (m_active[t] && ((head[t] != m_head[t]) || (tail[t] != m_tail[t]))) begin
        fail($sformatf(
             "thread %0d head/tail %0d/%0d, expected %0d/%0d",
             t,
             head[t],
             tail[t],
             m_head[t],
             m_tail[t]
             ));
      end
      if (rob_q[t].size() == 0) last_commit[t] = int'(cyc);
      if ((rob_q[t].size() > 0) && (int'(cyc) - last_commit[t] > STALL_LIMIT)) begin
        fail($sformatf("thread %0d made no progress for %0d cycles", t, STALL_LIMIT));
        last_commit[t] = int'(cyc);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Model trap candidate at a thread's head
  // ---------------------------------------------------------------------------
  function automatic trap_e trap_of(int t, output logic [5:0] cause);
    uop_t       u;
    logic [2:0] lines;
    cause = '0;
    if (!m_active[t] || (rob_q[t].size() == 0)) return T_NONE;
    u = rob_q[t][0];
    if (!u.written) return T_NONE;
    lines = irq_prev[t] & c_irqen[t] & {3{c_mie[t]}};
    if ((lines != '0) && !u.serialize) begin
      cause = lines[2] ? {1'b1, 5'(IRQ_EXTERNAL_M)} :
              (lines[1] ? {1'b1, 5'(IRQ_SOFTWARE_M)} : {1'b1, 5'(IRQ_TIMER_M)});
      return T_INT;
    end
    if ((lines != '0) && u.serialize) cov_irq_held++;
    if (u.done && u.exc) begin
      cause = {1'b0, u.cause};
      return T_EXC;
    end
    if (u.refetch) return T_REFETCH;
    if (u.done && (u.kind == K_MRET)) return T_MRET;
    if (u.done && (u.kind == K_FENCE_I)) begin
      if (outst[t] == 0) return T_FENCE_I;
      cov_fence_wait++;
    end
    return T_NONE;
  endfunction

  function automatic xlen_t tval_of(uop_t u);
    case (u.cause)
      EXC_ILLEGAL_INSN: return xlen_t'(u.insn);
      EXC_INSN_ACCESS, EXC_INSN_MISALIGNED, EXC_BREAKPOINT: return u.pc;
      EXC_LOAD_MISALIGNED, EXC_LOAD_ACCESS, EXC_STORE_MISALIGNED, EXC_STORE_ACCESS: return u.tval;
      default: return '0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus: branch resolution, completions and CSR accesses
  // ---------------------------------------------------------------------------
  int    br_id;
  int    ex_id;
  int    ex_tid;
  robid_t ex_head;
  robid_t br_head;
  bit    br_mp;
  int    cmp_id [NUM_PORTS];
  bit    csr_active;
  int    csr_tid;
  int    csr_id;
  xlen_t csr_exp;
  bit    csr_exp_illegal;
  xlen_t csr_wdata;
  int    ref_id;

  task automatic pick_branch(bit trap_due);
    int cand_t[$];
    int cand_i[$];
    for (int t = 0; t < NT; t++) begin
      for (int i = 0; i < rob_q[t].size(); i++) begin
        uop_t u;
        u = rob_q[t][i];
        if ((u.kind inside {K_BRANCH, K_JALR}) && u.written && !u.done && (u.sched <= cyc) &&
            (u.id != br_id)) begin
          cand_t.push_back(t);
          cand_i.push_back(i);
        end
      end
    end
    if (cand_t.size() == 0) return;
    begin
      int   k;
      int   t;
      uop_t u;
      k                = $urandom_range(cand_t.size() - 1);
      t                = cand_t[k];
      u                = rob_q[t][cand_i[k]];
      ex_id            = u.id;
      ex_tid           = t;
      ex_head          = m_head[t];
      br_mp            = pct(trap_due ? 70 : p_mispredict);
      br_ex.valid      = 1'b1;
      br_ex.tid        = tid_t'(t);
      br_ex.robid      = u.robid;
      br_ex.mispredict = br_mp;
      br_ex.target     = 64'h9000_0000 + (xlen_t'($urandom_range(4095)) << 2);
      br_ex.ckpt_valid = u.ckpt;
    end
  endtask

  task automatic drive_completions();
    bit used[NUM_PORTS];
    complete = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      used[p]   = 1'b0;
      cmp_id[p] = -1;
    end
    if (br_id >= 0) begin
      complete[PORT_ALU0_I].valid = 1'b1;
      complete[PORT_ALU0_I].tid   = br_res.tid;
      complete[PORT_ALU0_I].robid = br_res.robid;
      used[PORT_ALU0_I]           = 1'b1;
      cmp_id[PORT_ALU0_I]         = br_id;
    end
    for (int t = 0; t < NT; t++) begin
      for (int i = 0; i < rob_q[t].size(); i++) begin
        uop_t u;
        int   p;
        u = rob_q[t][i];
        if (!u.written || u.done || (u.sched < 0) || (u.sched > cyc)) continue;
        if (u.kind inside {K_BRANCH, K_JALR}) continue;
        case (u.kind)
          K_ALU:   p = $urandom_range(2);
          K_MUL:   p = PORT_ALU2_I;
          K_LOAD, K_AMO: p = PORT_LOAD_I;
          K_STORE: p = PORT_STORE_I;
          K_FP:    p = HAS_FP ? (PORT_FP0_I + $urandom_range(1)) : PORT_ALU1_I;
          default: p = PORT_ALU0_I;
        endcase
        if (used[p]) continue;
        used[p] = 1'b1;
        cmp_id[p] = u.id;
        complete[p].valid = 1'b1;
        complete[p].tid = tid_t'(t);
        complete[p].robid = u.robid;
        if ((u.kind == K_LOAD) && (u.force_exc || pct(p_exc))) begin
          complete[p].exc_valid = 1'b1;
          complete[p].exc_cause = pct(50) ? EXC_LOAD_MISALIGNED : EXC_LOAD_ACCESS;
          complete[p].tval      = {$urandom, $urandom};
        end else if ((u.kind == K_STORE) && pct(p_exc)) begin
          complete[p].exc_valid = 1'b1;
          complete[p].exc_cause = pct(50) ? EXC_STORE_MISALIGNED : EXC_STORE_ACCESS;
          complete[p].tval      = {$urandom, $urandom};
        end else if (u.kind == K_ECALL) begin
          complete[p].exc_valid = 1'b1;
          complete[p].exc_cause = EXC_ECALL_M;
        end else if (u.kind == K_EBREAK) begin
          complete[p].exc_valid = 1'b1;
          complete[p].exc_cause = EXC_BREAKPOINT;
          complete[p].tval      = u.pc;
        end else if ((u.kind == K_CSR) && u.csr_illegal) begin
          complete[p].exc_valid = 1'b1;
          complete[p].exc_cause = EXC_ILLEGAL_INSN;
        end
        if ((u.kind == K_FP) && HAS_FP)
          complete[p].fflags = 5'($urandom_range(31)) & 5'(pct(40) ? 5'h1f : 5'h0);
      end
    end
  endtask

  // Run one CSR uop in EX, or probe a random CSR with a read
  task automatic drive_csr();
    logic [11:0] addrs[18];
    addrs = '{
        CSR_FFLAGS,
        CSR_FRM,
        CSR_FCSR,
        CSR_MSTATUS,
        CSR_MISA,
        CSR_MIE,
        CSR_MTVEC,
        CSR_MSCRATCH,
        CSR_MEPC,
        CSR_MCAUSE,
        CSR_MTVAL,
        CSR_MIP,
        CSR_MCYCLE,
        CSR_MINSTRET,
        CSR_CYCLE,
        CSR_INSTRET,
        CSR_MHARTID,
        12'h7C0
    };
    csr_active = 1'b0;
    csr_req = '0;
    for (int t = 0; t < NT; t++) begin
      if ((rob_q[t].size() > 0) && (rob_q[t][0].kind == K_CSR) && rob_q[t][0].written &&
          !rob_q[t][0].done && (rob_q[t][0].sched == cyc + 1) && !csr_active) begin
        csr_active      = 1'b1;
        csr_tid         = t;
        csr_id          = rob_q[t][0].id;
        csr_req.valid   = 1'b1;
        csr_req.tid     = tid_t'(t);
        csr_req.addr    = rob_q[t][0].insn[31:20];
        csr_req.op      = csr_op_e'(rob_q[t][0].insn[13:12]);
        csr_req.operand = {$urandom, $urandom};
        if (csr_req.addr == CSR_MSTATUS) csr_req.operand[3] = pct(70);
        if (csr_req.addr == CSR_MIE) csr_req.operand = pct(70) ? '1 : '0;
        if (csr_req.addr == CSR_MSTATUS && HAS_FP) csr_req.operand[14:13] = pct(85) ? 2'b01 : 2'b00;
        csr_req.write = (csr_req.op == CSR_RW) || pct(80);
        if (directed) begin
          csr_req.operand = (csr_req.addr == CSR_MIE) ? '1 : 64'h6008;
          csr_req.write   = 1'b1;
          if (csr_req.addr == CSR_MINSTRET) csr_req.operand = {$urandom, $urandom};
          if (rob_q[t][0].csr_read) begin
            csr_req.operand = '0;
            csr_req.write   = 1'b0;
          end
        end
      end
    end
    if (!csr_active) begin
      csr_req.valid   = 1'b1;
      csr_req.tid     = tid_t'($urandom_range(NT - 1));
      csr_req.addr    = addrs[$urandom_range(17)];
      csr_req.op      = CSR_RS;
      csr_req.operand = '0;
      csr_req.write   = 1'b0;

      // Read the retire counter of a thread in the cycle after it retired
      // four uops, while that count is still pending in the DUT
      if (full_tid >= 0) begin
        csr_req.tid  = tid_t'(full_tid);
        csr_req.addr = cov_instret_after_full[0] ? CSR_INSTRET : CSR_MINSTRET;
        cov_instret_after_full++;
      end
    end
    csr_exp = csr_read(int'(csr_req.tid), csr_req.addr, csr_req.write, csr_exp_illegal);

    // Read the written value in the CSR uop right after a directed minstret write
    if (csr_active && dir_after_write) begin
      dir_after_write = 1'b0;
      if ((csr_req.addr inside {CSR_MINSTRET, CSR_INSTRET}) && !csr_req.write) begin
        dir_minstret_reads++;
        if (csr_exp != dir_written) begin
          fail($sformatf("model reads minstret %0h right after a write of %0h", csr_exp,
                         dir_written));
        end
      end
    end
    if (csr_req.op == CSR_RS) csr_wdata = csr_exp | csr_req.operand;
    else if (csr_req.op == CSR_RC) csr_wdata = csr_exp & ~csr_req.operand;
    else csr_wdata = csr_req.operand;
  endtask

  // ---------------------------------------------------------------------------
  // Phase C: squash prediction and check
  // ---------------------------------------------------------------------------
  // A trap is chosen from the heads one cycle before its squash, and a
  // mispredict in EX wins that cycle
  trap_e           cyc_trap;
  tid_t            cyc_trap_tid;
  logic      [5:0] cyc_cause;
  redirect_t       cyc_rd;
  bit              cyc_mp;
  trap_e           pend_trap;
  tid_t            pend_tid;
  logic      [5:0] pend_cause;
  redirect_t       pend_rd;
  robid_t          pend_head;
  bit              trap_due_at  [NT];

  // Choose the trap registered at the end of this cycle
  task automatic choose_trap();
    trap_e       cand;
    logic  [5:0] cause;
    pend_trap = T_NONE;
    for (int t = NT - 1; t >= 0; t--) begin
      trap_due_at[t] = 1'b0;
      if ((cyc_trap != T_NONE) && (cyc_trap_tid == tid_t'(t))) continue;
      cand = trap_of(t, cause);
      if (cand != T_NONE) begin
        uop_t u;
        trap_due_at[t] = 1'b1;
        u              = rob_q[t][0];
        pend_trap      = cand;
        pend_tid       = tid_t'(t);
        pend_cause     = cause;
        pend_head      = m_head[t];
        pend_rd        = '{valid: 1'b1, pc: c_mtvec[t], cause: RDR_TRAP};
        case (cand)
          T_MRET:    pend_rd = '{valid: 1'b1, pc: c_mepc[t], cause: RDR_TRAP_RET};
          T_FENCE_I: pend_rd = '{valid: 1'b1, pc: u.pc + (u.rvc ? 2 : 4), cause: RDR_FENCE_I};
          T_REFETCH: pend_rd = '{valid: 1'b1, pc: u.pc, cause: RDR_REFETCH};
          default:   ;
        endcase
      end
    end
  endtask

  task automatic check_squash();
    squash_t   exp_sq;
    redirect_t exp_rd [NT];
    exp_sq   = '0;
    cyc_trap = T_NONE;
    cyc_mp   = br_res.valid && br_res.mispredict;
    for (int t = 0; t < NT; t++) exp_rd[t] = '0;
    if (cyc_mp) begin
      int t;
      t = int'(br_res.tid);
      if (pend_trap != T_NONE) cov_mp_and_trap++;
      exp_sq = squash_make(
          br_res.ckpt_valid ? SQ_RESTORE : SQ_WALK,
          br_res.tid,
          1'b0,
          step(
              t, br_res.robid, 1
          ),
          br_head
      );
      exp_rd[t] = '{valid: 1'b1, pc: br_res.target, cause: RDR_MISPREDICT};
      if (walk_busy[t]) begin
        if (br_res.ckpt_valid) cov_restore_in_walk++;
        else cov_walk_extend++;
      end
      if (ds_valid && (ds_tid == br_res.tid)) cov_sq_ds[br_res.ckpt_valid?0 : 1]++;
      if (directed && ds_valid && adm_valid && (ds_tid == br_res.tid) && (adm_tid == br_res.tid)) begin
        dir_hits[br_res.ckpt_valid?0 : 1]++;
      end
      if (adm_valid && (adm_tid == br_res.tid)) cov_sq_rn1[br_res.ckpt_valid?0 : 1]++;
    end else if (pend_trap != T_NONE) begin
      int t;
      cyc_trap     = pend_trap;
      cyc_trap_tid = pend_tid;
      cyc_cause    = pend_cause;
      cyc_rd       = pend_rd;
      t            = int'(cyc_trap_tid);
      exp_sq       = squash_make(SQ_TRAP, cyc_trap_tid, 1'b1, pend_head, pend_head);
      exp_rd[t]    = pend_rd;
      if (rob_q[t].size() == 0 || m_head[t] != pend_head) fail("trap head moved before its squash");
      cov_traps[cyc_trap]++;
      foreach (wlist[t][j]) wlist[t][j].map_write = 1'b0;
      if (walk_busy[t]) cov_trap_in_walk++;
      if (ds_valid && (ds_tid == cyc_trap_tid)) cov_sq_ds[2]++;
      if (directed && ds_valid && adm_valid && (ds_tid == cyc_trap_tid) && (adm_tid == cyc_trap_tid)) begin
        dir_hits[2]++;
      end
      if (adm_valid && (adm_tid == cyc_trap_tid)) cov_sq_rn1[2]++;
    end

    if (squash != exp_sq) begin
      fail($sformatf("squash %p, expected %p", squash, exp_sq));
    end
    if (squash_thread != (tmask_t'(exp_sq.valid) << exp_sq.tid)) begin
      fail($sformatf(
           "squash thread mask %b, expected squash of thread %0d", squash_thread, exp_sq.tid));
    end
    for (int t = 0; t < NT; t++) begin
      if (redirect[t] != exp_rd[t])
        fail($sformatf("thread %0d redirect %p, expected %p", t, redirect[t], exp_rd[t]));
    end
    if (map_copy.valid != (cyc_trap != T_NONE)) fail("map_copy valid wrong");
    if (map_copy.valid) begin
      if ((map_copy.tid != cyc_trap_tid) || (map_copy.int_map != cmt_int[cyc_trap_tid]) ||
          (HAS_FP && (map_copy.fp_map != cmt_fp[cyc_trap_tid]))) begin
        fail("map_copy differs from the committed map");
      end
    end
    choose_trap();
  endtask

  // ---------------------------------------------------------------------------
  // Phase D: rename groups into RN1 and DS
  // ---------------------------------------------------------------------------
  task automatic drive_rename();
    rn1_sum = '0;
    ds_uop  = '0;

    // DS: the group renamed last cycle
    if (ds_valid) begin
      int k;
      k = 0;
      foreach (ds_ids[j]) begin
        int i;
        i = find_uop(int'(ds_tid), ds_ids[j]);
        if (i < 0) begin
          fail("DS uop lost from the model");
          continue;
        end
        begin
          uop_t u;
          u                    = rob_q[ds_tid][i];
          ds_uop[k].valid      = 1'b1;
          ds_uop[k].tid        = ds_tid;
          ds_uop[k].robid      = u.robid;
          ds_uop[k].pc         = u.pc;
          ds_uop[k].rvc        = u.rvc;
          ds_uop[k].insn       = u.insn;
          ds_uop[k].serialize  = u.serialize;
          ds_uop[k].pdst       = '{valid: u.dst_valid, rclass: u.rclass, preg: u.preg};
          ds_uop[k].pdst_old   = u.preg_old;
          ds_uop[k].adst       = '{valid: u.dst_valid, rclass: u.rclass, idx: u.areg};
          ds_uop[k].exc_valid  = u.fe_exc;
          ds_uop[k].exc_cause  = u.fe_cause;
          ds_uop[k].ckpt_valid = u.ckpt;
          ds_uop[k].ckpt_none  = !u.ckpt && (u.kind inside {K_BRANCH, K_JALR});
          case (u.kind)
            K_ALU:    ds_uop[k].uclass = UC_ALU;
            K_MUL:    ds_uop[k].uclass = UC_MUL;
            K_LOAD:   ds_uop[k].uclass = UC_LOAD;
            K_STORE:  ds_uop[k].uclass = UC_STORE;
            K_AMO:    ds_uop[k].uclass = UC_AMO;
            K_BRANCH: ds_uop[k].uclass = UC_BRANCH;
            K_JALR:   ds_uop[k].uclass = UC_JALR;
            K_FP:     ds_uop[k].uclass = UC_FP_FMA;
            K_CSR:    ds_uop[k].uclass = UC_CSR;
            K_NOP:    ds_uop[k].uclass = UC_NOP;
            default:  ds_uop[k].uclass = UC_SYSTEM;
          endcase
          case (u.kind)
            K_FENCE:   ds_uop[k].op = 5'(SYS_FENCE);
            K_FENCE_I: ds_uop[k].op = 5'(SYS_FENCE_I);
            K_MRET:    ds_uop[k].op = 5'(SYS_MRET);
            K_ECALL:   ds_uop[k].op = 5'(SYS_ECALL);
            K_EBREAK:  ds_uop[k].op = 5'(SYS_EBREAK);
            K_FP:      ds_uop[k].op = 5'(u.fop);
            default:   ds_uop[k].op = 5'(ALU_ADD);
          endcase
          ds_uop[k].rm = u.rm;
          k++;
        end
      end
    end

    // RN1: the group admitted last cycle, discarded when its thread is squashed
    if (adm_valid) begin
      bit discard;
      int t;
      t             = int'(adm_tid);
      discard       = squash.valid && (squash.tid == adm_tid);
      rn1_sum.valid = 1'b1;
      rn1_sum.tid   = adm_tid;
      rn1_sum.count = GRP_CNT_W'(adm_uops.size());
      if (discard) begin
        foreach (adm_uops[j]) begin
          if (adm_uops[j].dst_valid) pool_push(adm_uops[j].rclass, adm_uops[j].preg, "discard");
        end
        credits[t] += adm_uops.size();
      end else begin
        if (tail[t] != m_tail[t])
          fail($sformatf("thread %0d tail %0d at RN1, expected %0d", t, tail[t], m_tail[t]));
        foreach (adm_uops[j]) begin
          adm_uops[j].robid = m_tail[t];
          m_tail[t] = step(t, m_tail[t], 1);
          rob_q[t].push_back(adm_uops[j]);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Phase E: walk slots and CSR response
  // ---------------------------------------------------------------------------
  task automatic check_walk();
    int first_tid;
    first_tid = -1;
    for (int k = 0; k < WALK_WIDTH; k++) begin
      int     t;
      witem_t it;
      if (!walk[k].valid) continue;
      t = int'(walk[k].tid);
      cov_walk_slots++;
      if ((first_tid >= 0) && (first_tid != t)) fail("walk slots of two threads in one cycle");
      first_tid = t;
      if (cyc_mp && br_res.ckpt_valid && (br_res.tid == walk[k].tid)) begin
        fail("walk slot in the cycle of a restore of its thread");
        continue;
      end
      if (wlist[t].size() == 0) begin
        fail($sformatf("thread %0d walk slot with nothing to walk (p%0d)", t, walk[k].preg));
        continue;
      end
      it = wlist[t].pop_front();
      if ((walk[k].rclass != it.rclass) || (walk[k].areg != it.areg) ||
          (walk[k].preg != it.preg) || (walk[k].preg_old != it.preg_old) ||
          (walk[k].map_write != it.map_write)) begin
        fail($sformatf(
             "thread %0d walk slot %0d p%0d/old p%0d map %0d, expected p%0d/old p%0d map %0d",
             t,
             k,
             walk[k].preg,
             walk[k].preg_old,
             walk[k].map_write,
             it.preg,
             it.preg_old,
             it.map_write
             ));
      end
      pool_push(it.rclass, it.preg, "walk");
    end
    if (csr_req.valid && ((csr_rsp.illegal != csr_exp_illegal) ||
                          (!csr_exp_illegal && (csr_rsp.rdata != csr_exp)))) begin
      fail($sformatf(
           "thread %0d CSR %03h read %0h illegal %0d, expected %0h illegal %0d",
           csr_req.tid,
           csr_req.addr,
           csr_rsp.rdata,
           csr_rsp.illegal,
           csr_exp,
           csr_exp_illegal
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Phase F: offers for the commit check of the next cycle
  // ---------------------------------------------------------------------------
  task automatic predict_commit();
    pred_trap = T_NONE;
    if (cyc_trap != T_NONE) begin
      pred_trap  = cyc_trap;
      pred_tid   = cyc_trap_tid;
      pred_head  = rob_q[cyc_trap_tid][0];
      pred_cause = cyc_cause;
    end
    for (int t = 0; t < NT; t++) begin
      pred_offer[t] = 0;
      if (pred_trap != T_NONE && (pred_tid == tid_t'(t))) continue;
      if (trap_due_at[t]) continue;
      for (int k = 0; k < W && k < rob_q[t].size(); k++) begin
        uop_t u;
        bit   ok;
        u  = rob_q[t][k];
        ok = u.written && u.done && !u.exc && !u.refetch && !(u.kind inside {K_MRET, K_FENCE_I});
        if (ok && (u.kind == K_STORE) && !st_ready[t]) begin
          ok = 1'b0;
          cov_store_held++;
        end
        if (ok && (u.kind == K_FENCE) && ((k != 0) || (outst[t] != 0))) begin
          ok = 1'b0;
          cov_fence_wait++;
        end
        if (!ok) break;
        pred_offer[t]++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Phase G: model update at the end of the cycle
  // ---------------------------------------------------------------------------
  task automatic kill_after(int t, int keep, bit map_write, bit to_walk);
    // Entries at index keep and younger are killed, youngest first
    for (int i = rob_q[t].size() - 1; i >= keep; i--) begin
      uop_t u;
      u = rob_q[t][i];
      if (u.dst_valid) begin
        if (to_walk) begin
          wlist[t].push_back('{rclass: u.rclass, areg: u.areg, preg: u.preg,
                             preg_old: u.preg_old, map_write: map_write});
        end else begin
          pool_push(u.rclass, u.preg, "restore");
        end
      end
      if (to_walk) killed_unrel[t]++;
      else exp_rel_sq[t]++;
    end
    while (rob_q[t].size() > keep) void'(rob_q[t].pop_back());
  endtask

  task automatic model_update();
    // Squash
    if (cyc_mp) begin
      int t;
      int i;
      t = int'(br_res.tid);
      i = find_uop(t, br_id);
      if (i < 0) fail("resolved branch not in the model");
      else if (br_res.ckpt_valid) begin
        foreach (wlist[t][j]) pool_push(wlist[t][j].rclass, wlist[t][j].preg, "restore in walk");
        wlist[t].delete();
        exp_rel_sq[t] += killed_unrel[t];
        killed_unrel[t] = 0;
        m_trapwalk[t]   = 1'b0;
        kill_after(t, i + 1, 1'b1, 1'b0);
        m_tail[t] = step(t, rob_q[t][i].robid, 1);
      end else begin
        kill_after(t, i + 1, 1'b1, 1'b1);
        m_stop[t] = step(t, rob_q[t][i].robid, 1);
      end
      spec_int[t] = snap_int[br_id];
      spec_fp[t]  = snap_fp[br_id];
      next_pc[t]  = br_res.target;
    end else if (cyc_trap != T_NONE) begin
      int   t;
      uop_t u;
      t = int'(cyc_trap_tid);
      u = rob_q[t][0];
      if (cyc_trap inside {T_MRET, T_FENCE_I}) kill_after(t, 1, 1'b0, 1'b1);
      else kill_after(t, 0, 1'b0, 1'b1);
      if (killed_unrel[t] > 0) m_trapwalk[t] = 1'b1;
      case (cyc_trap)
        T_EXC, T_INT: begin
          c_mepc[t]   = {u.pc[63:1], 1'b0};
          c_mcause[t] = (cyc_trap == T_INT) ? {1'b1, 58'd0, cyc_cause[4:0]} : xlen_t'(u.cause);
          c_mtval[t]  = (cyc_trap == T_INT) ? '0 : tval_of(u);
          c_mpie[t]   = c_mie[t];
          c_mie[t]    = 1'b0;
        end
        T_MRET: begin
          c_mie[t]  = c_mpie[t];
          c_mpie[t] = 1'b1;
        end
        default: ;
      endcase
      next_pc[t]  = cyc_rd.pc;
      spec_int[t] = cmt_int[t];
      spec_fp[t]  = cmt_fp[t];
    end

    // Completions of uops that are still live
    for (int p = 0; p < NUM_PORTS; p++) begin
      int t;
      int i;
      if (cmp_id[p] < 0) continue;
      i = find_any(cmp_id[p], t);
      if (i < 0) continue;
      rob_q[t][i].done   = 1'b1;
      rob_q[t][i].exc    = complete[p].exc_valid;
      rob_q[t][i].cause  = complete[p].exc_cause;
      rob_q[t][i].tval   = complete[p].tval;
      rob_q[t][i].fflags = complete[p].fflags;
    end

    // Refetch mark
    if (ref_id >= 0) begin
      int t;
      int i;
      i = find_any(ref_id, t);
      if (i >= 0) rob_q[t][i].refetch = 1'b1;
    end

    // DS writes
    if (ds_valid) begin
      foreach (ds_ids[j]) begin
        int i;
        i = find_uop(int'(ds_tid), ds_ids[j]);
        if (i < 0) continue;
        rob_q[ds_tid][i].written = 1'b1;
        if (rob_q[ds_tid][i].fe_exc) begin
          rob_q[ds_tid][i].done  = 1'b1;
          rob_q[ds_tid][i].exc   = 1'b1;
          rob_q[ds_tid][i].cause = rob_q[ds_tid][i].fe_cause;
        end else if (fp_illegal_at_ds(int'(ds_tid), rob_q[ds_tid][i])) begin
          rob_q[ds_tid][i].done  = 1'b1;
          rob_q[ds_tid][i].exc   = 1'b1;
          rob_q[ds_tid][i].cause = EXC_ILLEGAL_INSN;
          cov_fp_illegal++;
          if (c_fs[ds_tid] != 2'b00) cov_fp_rm_illegal++;
        end else if (rob_q[ds_tid][i].kind == K_NOP) begin
          rob_q[ds_tid][i].done = 1'b1;
        end else if (rob_q[ds_tid][i].kind inside {K_BRANCH, K_JALR}) begin
          rob_q[ds_tid][i].sched = cyc + 1 + (directed ? longint'(rob_q[ds_tid][i].delay) :
                                               longint'($urandom_range(branch_delay)));
        end else if (!rob_q[ds_tid][i].serialize) begin
          rob_q[ds_tid][i].sched = cyc + 1 + (directed ? longint'(rob_q[ds_tid][i].delay) :
                                               longint'($urandom_range(pct(20) ? 30 : 8)));
        end
      end
    end

    // CSR side effect of the EX cycle
    if (csr_active) begin
      int i;
      i = find_uop(csr_tid, csr_id);
      if (i >= 0) rob_q[csr_tid][i].csr_illegal = csr_exp_illegal;
      if ((i >= 0) && !csr_exp_illegal && csr_req.write) begin
        csr_write(csr_tid, csr_req.addr, csr_wdata);
        if (csr_req.addr == CSR_MINSTRET) rob_q[csr_tid][i].instret_write = 1'b1;
        if (directed && (csr_req.addr == CSR_MINSTRET)) begin
          dir_after_write = 1'b1;
          dir_written     = csr_wdata;
        end
      end
    end

    // Serializing uops issue at their head
    for (int t = 0; t < NT; t++) begin
      if ((rob_q[t].size() > 0) && rob_q[t][0].serialize && rob_q[t][0].written &&
          !rob_q[t][0].done && (rob_q[t][0].sched < 0)) begin
        rob_q[t][0].sched = cyc + 2 + longint'($urandom_range(3));
      end
    end

    // Drains and interrupt lines seen by the DUT
    for (int t = 0; t < NT; t++) begin
      if (st_drain[t]) begin
        outst[t]--;
        void'(drain_due[t].pop_front());
      end
      irq_prev[t] = irq[t];
    end

    // Move the admitted group on to DS
    ds_valid = 1'b0;
    ds_ids.delete();
    if (adm_valid && !(squash.valid && (squash.tid == adm_tid))) begin
      ds_valid = 1'b1;
      ds_tid   = adm_tid;
      foreach (adm_uops[j]) ds_ids.push_back(adm_uops[j].id);
    end
    adm_valid = 1'b0;
    adm_uops.delete();
    admit();
  endtask

  // ---------------------------------------------------------------------------
  // RN0 admission for the next cycle
  // ---------------------------------------------------------------------------
  function automatic bit ser_in_flight(int t);
    foreach (rob_q[t][i]) if (rob_q[t][i].serialize) return 1'b1;
    if (ds_valid && (ds_tid == tid_t'(t))) begin
      foreach (ds_ids[j]) begin
        int i;
        i = find_uop(t, ds_ids[j]);
        if ((i >= 0) && rob_q[t][i].serialize) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic new_uop(int t, int forced, output uop_t u);
    int r;
    u = '{
        id: 0,
        kind: K_ALU,
        robid: '0,
        pc: '0,
        rvc: 0,
        insn: '0,
        serialize: 0,
        dst_valid: 0,
        rclass: RC_INT,
        areg: '0,
        preg: '0,
        preg_old: '0,
        fe_exc: 0,
        fe_cause: EXC_ILLEGAL_INSN,
        ckpt: 0,
        written: 0,
        done: 0,
        exc: 0,
        cause: EXC_ILLEGAL_INSN,
        tval: '0,
        fflags: '0,
        refetch: 0,
        sched: 0,
        csr_illegal: 0,
        csr_read: 0,
        instret_write: 0,
        force_exc: 0,
        delay: 0,
        fop: FP_ADD,
        rm: '0
    };
    u.id = next_id++;
    u.pc = next_pc[t];
    u.rvc = pct(25);
    next_pc[t] = next_pc[t] + (u.rvc ? 2 : 4);
    u.insn = $urandom;
    u.sched = -1;
    r = $urandom_range(999);
    if (r < p_branch * 10) u.kind = pct(80) ? K_BRANCH : K_JALR;
    else if (r < 450) u.kind = K_ALU;
    else if (r < 520) u.kind = K_MUL;
    else if (r < 650) u.kind = K_LOAD;
    else if (r < 760) u.kind = K_STORE;
    else if (r < 850) u.kind = HAS_FP ? K_FP : K_ALU;
    else if (r < 850 + p_csr * 10) u.kind = K_CSR;
    else if (r < 900) u.kind = K_NOP;
    else if (r < 912) u.kind = K_FENCE;
    else if (r < 918) u.kind = K_FENCE_I;
    else if (r < 928) u.kind = K_MRET;
    else if (r < 935) u.kind = K_ECALL;
    else if (r < 940) u.kind = K_EBREAK;
    else if (r < 948) u.kind = K_AMO;
    else u.kind = K_ALU;
    if (forced == FE_EXC) u.kind = K_ALU;
    else if (forced inside {SET_MIE, SET_IRQ_EN, MINSTRET_WRITE, MINSTRET_READ, INSTRET_READ})
      u.kind = K_CSR;
    else if (forced inside {BR_CK_LATE, BR_NOCK_LATE, BR_NOCK_SOON, BR_NOCK_LATER})
      u.kind = K_BRANCH;
    else if (forced == LD_EXC_LATE) u.kind = K_LOAD;
    else if (forced >= 0) u.kind = kind_e'(forced);
    u.serialize = u.kind inside {K_AMO, K_CSR, K_FENCE, K_FENCE_I, K_MRET, K_ECALL, K_EBREAK};
    u.ckpt      = (u.kind inside {K_BRANCH, K_JALR}) && pct(p_ckpt);
    if (forced == BR_CK_LATE) u.ckpt = 1'b1;
    if (forced inside {BR_NOCK_LATE, BR_NOCK_SOON, BR_NOCK_LATER}) u.ckpt = 1'b0;
    u.force_exc = (forced == LD_EXC_LATE);
    case (forced)
      BR_CK_LATE, BR_NOCK_LATER: u.delay = SMALL_PART ? 3 : 7;
      BR_NOCK_LATE:              u.delay = SMALL_PART ? 1 : 4;
      LD_EXC_LATE:               u.delay = SMALL_PART ? 3 : 5;
      BR_NOCK_SOON:              u.delay = SMALL_PART ? 1 : 2;
      default:                   u.delay = 0;
    endcase
    if (u.kind == K_CSR) begin
      logic [11:0] addrs[14];
      addrs = '{
          CSR_MSCRATCH,
          CSR_MSTATUS,
          CSR_MIE,
          CSR_MTVEC,
          CSR_MEPC,
          CSR_MCAUSE,
          CSR_MTVAL,
          CSR_FFLAGS,
          CSR_FRM,
          CSR_FCSR,
          CSR_MINSTRET,
          CSR_MHARTID,
          CSR_CYCLE,
          12'h7C0
      };
      u.insn[31:20] = pct(40) ? CSR_MSTATUS : addrs[$urandom_range(13)];
      u.insn[13:12] = 2'($urandom_range(1, 3));

      // Add mcycle writes and ignored misa and mip writes
      if (csr_counter_writes && pct(60)) begin
        u.insn[31:20] = pct(50) ? CSR_MCYCLE : (pct(50) ? CSR_MISA : CSR_MIP);
      end
      if (forced == SET_MIE || forced == SET_IRQ_EN) begin
        u.insn[31:20] = (forced == SET_MIE) ? CSR_MSTATUS : CSR_MIE;
        u.insn[13:12] = 2'(CSR_RS);
      end
      if (forced == MINSTRET_WRITE) begin
        u.insn[31:20] = CSR_MINSTRET;
        u.insn[13:12] = 2'(dir_csr_op);
      end
      if (forced inside {MINSTRET_READ, INSTRET_READ}) begin
        u.insn[31:20] = (forced == MINSTRET_READ) ? CSR_MINSTRET : CSR_INSTRET;
        u.insn[13:12] = 2'(CSR_RS);
        u.csr_read    = 1'b1;
      end
    end
    if ((pct(p_exc / 2) && !(u.kind inside {K_BRANCH, K_JALR, K_CSR})) || (forced == FE_EXC)) begin
      u.fe_exc   = 1'b1;
      u.fe_cause = pct(70) ? EXC_ILLEGAL_INSN : EXC_INSN_ACCESS;
    end
    if ((u.kind inside {K_ALU, K_MUL, K_LOAD, K_JALR, K_CSR, K_AMO}) && pct(92)) begin
      u.dst_valid = 1'b1;
      u.rclass    = RC_INT;
      u.areg      = areg_idx_t'($urandom_range(1, NA));
    end else if ((u.kind == K_FP) && pct(95)) begin
      u.dst_valid = 1'b1;
      u.rclass    = RC_FP;
      u.areg      = areg_idx_t'($urandom_range(NUM_AREG_FP - 1));
    end

    // FP loads, and the operation and rounding-mode field of FP uops
    if (HAS_FP && (u.kind == K_LOAD) && u.dst_valid && pct(15)) begin
      u.rclass = RC_FP;
      u.areg   = areg_idx_t'($urandom_range(NUM_AREG_FP - 1));
    end
    if (u.kind == K_FP) begin
      u.fop = pct(70) ? FP_ADD : FP_SGNJ;
      if (pct(5)) u.rm = 3'($urandom_range(5, 6));
      else if (pct(30)) u.rm = 3'd7;
      else u.rm = 3'($urandom_range(4));
    end
  endtask

  // FP instruction that the ROB marks illegal at DS, from the model's CSRs
  function automatic bit fp_illegal_at_ds(int t, uop_t u);
    bit fp;
    bit rm_bad;
    fp = (u.kind == K_FP) || (u.dst_valid && (u.rclass == RC_FP));
    rm_bad = (u.kind == K_FP) && (u.fop == FP_ADD) &&
             ((u.rm == 3'd5) || (u.rm == 3'd6) || ((u.rm == 3'd7) && (c_frm[t] > 3'd4)));
    return fp && ((c_fs[t] == 2'b00) || rm_bad);
  endfunction

  // Rename the next scripted group of thread 0, one group a cycle
  task automatic admit_script();
    if (!m_active[0] || walk_busy[0] || (squash.valid && (squash.tid == '0)) || ser_in_flight(
            0
        )) begin
      return;
    end
    begin
      int size;
      size = 0;
      while ((size < script.size()) && (script[size] != GROUP_END)) size++;
      if ((size > credits[0]) || (size > pool_count(RC_INT))) return;
    end
    while ((script.size() > 0) && (script[0] != GROUP_END)) begin
      uop_t u;
      new_uop(0, script.pop_front(), u);
      if (u.dst_valid) begin
        int p;
        p = pool_pop(u.rclass);
        if (p < 0) begin
          fail("directed group found no free register");
          continue;
        end
        u.preg                      = preg_t'(p);
        u.preg_old                  = spec_int[0][int'(u.areg)-1];
        spec_int[0][int'(u.areg)-1] = u.preg;
      end
      if (u.kind inside {K_BRANCH, K_JALR}) begin
        snap_int[u.id] = spec_int[0];
        snap_fp[u.id]  = spec_fp[0];
      end
      adm_uops.push_back(u);
    end
    if (script.size() > 0) void'(script.pop_front());
    adm_valid = (adm_uops.size() > 0);
    adm_tid   = '0;
    credits[0] -= adm_uops.size();
  endtask

  task automatic admit();
    int cand[$];
    int t;
    int n;
    if (!admit_en || in_reset || drain) return;
    if (directed) begin
      if (script.size() > 0) admit_script();
      return;
    end
    for (int u = 0; u < NT; u++) begin
      if (!m_active[u] || walk_busy[u] || (squash.valid && (squash.tid == tid_t'(u))) ||
          ser_in_flight(
              u
          ) || (credits[u] < 1))
        continue;
      cand.push_back(u);
    end
    if (cand.size() == 0) return;
    t = cand[$urandom_range(cand.size()-1)];
    foreach (cand[j]) if ((cand[j] == int'(last_tid)) && pct(60)) t = cand[j];
    n = $urandom_range(1, RENAME_WIDTH);
    if (n > credits[t]) n = credits[t];
    for (int k = 0; k < n; k++) begin
      uop_t u;
      int   stores;
      new_uop(t, -1, u);

      // Keep stores in flight within the thread's SQ, as admission does
      stores = outst[t];
      foreach (rob_q[t][i]) stores += int'(rob_q[t][i].kind == K_STORE);
      foreach (adm_uops[i]) stores += int'(adm_uops[i].kind == K_STORE);
      if ((u.kind == K_STORE) && (stores >= SQ_PER_THREAD - 1)) u.kind = K_ALU;
      if (u.dst_valid) begin
        int p;
        p = pool_pop(u.rclass);
        if (p < 0) begin
          next_pc[t] = u.pc;
          break;
        end
        u.preg = preg_t'(p);
        if (u.rclass == RC_INT) begin
          u.preg_old = spec_int[t][int'(u.areg)-1];
          spec_int[t][int'(u.areg)-1] = u.preg;
        end else begin
          u.preg_old = spec_fp[t][u.areg];
          spec_fp[t][u.areg] = u.preg;
        end
      end
      if (u.kind inside {K_BRANCH, K_JALR}) begin
        snap_int[u.id] = spec_int[t];
        snap_fp[u.id]  = spec_fp[t];
      end
      adm_uops.push_back(u);
      if (u.serialize) break;
    end
    if (adm_uops.size() == 0) return;
    adm_valid = 1'b1;
    adm_tid   = tid_t'(t);
    last_tid  = tid_t'(t);
    credits[t] -= adm_uops.size();
  endtask

  // ---------------------------------------------------------------------------
  // Inputs driven before the squash is known
  // ---------------------------------------------------------------------------
  task automatic drive_early();
    bit         trap_due;
    logic [5:0] cause;
    trap_due = 1'b0;
    for (int t = 0; t < NT; t++) if (trap_of(t, cause) != T_NONE) trap_due = 1'b1;

    // Resolve last cycle's EX branch unless the squash of that cycle killed it
    br_id  = -1;
    br_res = '0;
    if ((ex_id >= 0) && (find_uop(ex_tid, ex_id) >= 0)) begin
      br_id   = ex_id;
      br_res  = br_ex;
      br_head = ex_head;
    end else if ((ex_id >= 0) && br_ex.mispredict) begin
      cov_ex_killed++;
    end
    ex_id = -1;
    br_ex = '0;
    if (directed || pct(trap_due ? 60 : 50)) pick_branch(trap_due);
    for (int t = 0; t < NT; t++) begin
      st_ready[t] = pct(p_st_ready);
      st_drain[t] = (drain_due[t].size() > 0) && (drain_due[t][0] <= cyc);
      if (pct(p_irq_change)) irq[t] = pct(30) ? 3'($urandom_range(7)) : 3'b000;
    end
    ref_id  = -1;
    refetch = '0;
    if (!directed && pct(3)) begin
      int t;
      t = $urandom_range(NT - 1);
      foreach (rob_q[t][i]) begin
        if ((rob_q[t][i].kind == K_LOAD) && rob_q[t][i].written && pct(30)) begin
          ref_id        = rob_q[t][i].id;
          refetch.valid = 1'b1;
          refetch.tid   = tid_t'(t);
          refetch.robid = rob_q[t][i].robid;
          break;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // One cycle of the testbench
  // ---------------------------------------------------------------------------
  task automatic run_cycle();
    cfg_prev_target = cfg.thread_en;
    @(posedge clk);
    #1;
    cycle_body();
  endtask

  task automatic trace_cycle();
    if (cyc < trace_from || cyc > trace_to) return;
    $display(
        "TRACE %0d sq v%0d k%0d t%0d f%0d h%0d br v%0d t%0d r%0d mp%0d ck%0d rn1 v%0d t%0d n%0d busy %b",
        cyc, squash.valid, squash.kind, squash.tid, squash.first, squash.stop, br_res.valid,
        br_res.tid, br_res.robid, br_res.mispredict, br_res.ckpt_valid, rn1_sum.valid, rn1_sum.tid,
        rn1_sum.count, walk_busy);
    for (int t = 0; t < NT; t++) begin
      $display("TRACE   t%0d head %0d tail %0d model %0d/%0d live %0d killed %0d wl %0d", t,
               head[t], tail[t], m_head[t], m_tail[t], rob_q[t].size(), killed_unrel[t],
               wlist[t].size());
    end
    for (int k = 0; k < WALK_WIDTH; k++) begin
      if (walk[k].valid) $display("TRACE   walk %0d t%0d p%0d", k, walk[k].tid, walk[k].preg);
    end
    for (int s = 0; s < W; s++) begin
      if (commit[s].valid)
        $display(
            "TRACE   commit %0d t%0d r%0d trap %0d",
            s,
            commit[s].tid,
            commit[s].robid,
            commit[s].trap
        );
    end
  endtask

  // FP state seen by DS and the FP ports, against the model's CSRs
  task automatic check_fp_csr();
    for (int t = 0; t < NT; t++) begin
      if ((fp_csr[t].off !== (c_fs[t] == 2'b00)) || (fp_csr[t].frm !== c_frm[t])) begin
        fail($sformatf(
             "thread %0d fp_csr_o off %0d frm %0d, expected FS %0d frm %0d",
             t,
             fp_csr[t].off,
             fp_csr[t].frm,
             c_fs[t],
             c_frm[t]
             ));
      end
    end
  endtask

  task automatic cycle_body();
    cyc++;
    observe();
    check_fp_csr();
    drive_early();
    #1;
    check_squash();
    drive_rename();
    drive_completions();
    drive_csr();
    #1;
    check_walk();
    trace_cycle();
    predict_commit();
    model_update();
  endtask

  task automatic do_reset(int cycles);
    in_reset = 1'b1;
    rst_n    = 1'b0;
    // Neighbours are reset together with the ROB, so their outputs drop too
    rn1_sum  = '0;
    ds_uop   = '0;
    complete = '0;
    refetch  = '0;
    br_ex    = '0;
    br_res   = '0;
    st_ready = '0;
    st_drain = '0;
    csr_req  = '0;
    repeat (cycles) begin
      @(posedge clk);
      #1;
      cyc++;
      if ((commit != '0) || (redirect != '0) || (st_release != '0)) fail("outputs active in reset");
    end
    model_reset();
    in_reset = 1'b0;
    admit();
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    cfg_prev_target = cfg.thread_en;
    for (int t = 0; t < NT; t++) mcyc_at[t] = cyc;
    cycle_body();
  endtask

  task automatic set_phase(string name, int branch, int mispredict, int ckpt, int exc, int irqc,
                           int csr, int ready);
    p_branch     = branch;
    p_mispredict = mispredict;
    p_ckpt       = ckpt;
    p_exc        = exc;
    p_irq_change = irqc;
    p_csr        = csr;
    p_st_ready   = ready;
    $display("INFO cycle %0d: phase %s", cyc, name);
  endtask

  // Wait until every thread is empty and every walk has ended
  task automatic quiesce(int limit);
    bit busy;
    admit_en = 1'b0;
    for (int k = 0; k < limit; k++) begin
      run_cycle();
      busy = 1'b0;
      for (int t = 0; t < NT; t++) begin
        if ((rob_q[t].size() != 0) || (killed_unrel[t] != 0) || (outst[t] != 0)) busy = 1'b1;
      end
      if (!busy && !adm_valid && !ds_valid && (walk_busy == '0)) break;
    end
    if (busy) fail("threads did not drain at the end of a phase");
    admit_en = 1'b1;
  endtask

  // Change interrupt lines between cycles, after this cycle's model update,
  // so the registered copy in the DUT takes the new value at the next edge
  task automatic set_irq(int t, logic [2:0] lines);
    irq[t]      = lines;
    irq_prev[t] = lines;
  endtask

  // Thread 0 renames a branch or an excepting uop at an empty head, then two
  // more groups in back-to-back cycles, so that the squash finds one group in
  // DS and one in RN1. Uops that complete at DS sit right behind the branch.
  // The three groups fit the smallest partition of any build.
  task automatic run_directed();
    quiesce(400);
    directed     = 1'b1;
    branch_delay = 0;
    for (int k = 0; k < 24; k++) begin
      int lead;
      p_ckpt = (k % 3 == 0) ? 100 : 0;
      lead = (k % 3 == 2) ? FE_EXC : int'(K_BRANCH);
      script = '{
          lead,
          GROUP_END,
          K_NOP,
          K_NOP,
          K_LOAD,
          GROUP_END,
          K_ALU,
          K_NOP,
          GROUP_END,
          K_ALU,
          K_NOP,
          GROUP_END
      };
      repeat (12) run_cycle();
      quiesce(400);
      script.delete();
    end

    // Hold a pending interrupt while a fence sits at the head, then take it
    // at the next head
    set_irq(0, 3'b111);
    for (int k = 0; k < 6; k++) begin
      script = '{
          SET_MIE,
          GROUP_END,
          SET_IRQ_EN,
          GROUP_END,
          K_FENCE,
          GROUP_END,
          K_ALU,
          K_ALU,
          GROUP_END
      };
      repeat (60) run_cycle();
      quiesce(400);
      script.delete();
    end
    set_irq(0, 3'b000);
    if (cov_irq_held == 0) fail("directed interrupt was not held at a serializing head");

    // Resolve an older branch with and without a checkpoint while the walk of
    // a younger uncheckpointed one runs, and trap at the head while a walk runs
    begin
      int restores;
      int traps;
      int stop_moves;
      restores = cov_restore_in_walk;
      traps    = cov_trap_in_walk;
      stop_moves  = cov_walk_extend;
      for (int k = 0; k < 12; k++) begin
        script.delete();
        case (k % 3)
          0:       script.push_back(BR_CK_LATE);
          1:       script.push_back(LD_EXC_LATE);
          default: script.push_back(BR_NOCK_LATER);
        endcase
        script.push_back(GROUP_END);
        script.push_back((k % 3 == 1) ? BR_NOCK_SOON : BR_NOCK_LATE);
        script.push_back(GROUP_END);
        for (int g = 0; g < (SMALL_PART ? 2 : 3); g++) begin
          for (int n = 0; n < ((SMALL_PART && (g == 1)) ? 1 : 4); n++) script.push_back(K_ALU);
          script.push_back(GROUP_END);
        end
        repeat (20) run_cycle();
        quiesce(400);
        script.delete();
      end
      $display("INFO directed restore during a walk %0d, trap during a walk %0d, stop moved %0d",
               cov_restore_in_walk - restores, cov_trap_in_walk - traps,
               cov_walk_extend - stop_moves);
      if (cov_walk_extend - stop_moves < 4)
        fail("directed older mispredict during a walk not reached");
      if (cov_restore_in_walk - restores < 4) fail("directed restore during a walk not reached");
      if (cov_trap_in_walk - traps < 4) fail("directed trap during a walk not reached");
    end
    directed     = 1'b0;
    branch_delay = 10;
    $display("INFO directed squashes with groups in RN1 and DS (restore/walk/trap) %0d/%0d/%0d",
             dir_hits[0], dir_hits[1], dir_hits[2]);
    for (int k = 0; k < 3; k++) begin
      if (dir_hits[k] < 4)
        fail($sformatf("directed squash kind %0d reached %0d times", k, dir_hits[k]));
    end
    check_conservation();
  endtask

  // Thread 0 writes minstret right behind a group of four, so that their
  // count is still pending at the write, and reads it back with minstret and
  // instret, then again after four more uops
  task automatic run_directed_minstret();
    int reads;
    quiesce(400);
    directed = 1'b1;
    reads    = dir_minstret_reads;
    for (int k = 0; k < 12; k++) begin
      dir_csr_op = (k % 3 == 0) ? CSR_RW : ((k % 3 == 1) ? CSR_RS : CSR_RC);
      script = '{
          K_ALU,
          K_ALU,
          K_ALU,
          K_ALU,
          GROUP_END,
          MINSTRET_WRITE,
          GROUP_END,
          MINSTRET_READ,
          GROUP_END,
          INSTRET_READ,
          GROUP_END,
          K_ALU,
          K_ALU,
          K_NOP,
          K_ALU,
          GROUP_END,
          MINSTRET_READ,
          GROUP_END
      };
      repeat (60) run_cycle();
      quiesce(400);
      script.delete();
    end
    directed = 1'b0;
    $display("INFO directed minstret reads right after a write %0d", dir_minstret_reads - reads);
    if (dir_minstret_reads - reads < 12) fail("directed minstret read after a write not reached");
    check_conservation();
  endtask

  // Every register is exactly one of free or committed when nothing is in flight
  task automatic check_conservation();
    int owner_int[NPI];
    int owner_fp [NPF];
    for (int i = 0; i < NPI; i++) owner_int[i] = int'(free_int[i]);
    for (int i = 0; i < NPF; i++) owner_fp[i] = int'(free_fp[i]);
    for (int t = 0; t < NT; t++) begin
      for (int e = 0; e < NA; e++) owner_int[cmt_int[t][e]]++;
      for (int e = 0; e < NAF; e++) owner_fp[cmt_fp[t][e]]++;
    end
    for (int i = 0; i < NPI; i++)
      if (owner_int[i] != 1) fail($sformatf("integer p%0d owned %0d times", i, owner_int[i]));
    for (int i = 0; i < NPF && HAS_FP; i++)
      if (owner_fp[i] != 1) fail($sformatf("FP p%0d owned %0d times", i, owner_fp[i]));
    for (int t = 0; t < NT; t++) begin
      robid_t base;
      robid_t mask;
      part_spec(m_active, t, base, mask);
      if (m_active[t] && (credits[t] != int'(mask))) begin
        fail($sformatf("thread %0d holds %0d ROB credits, expected %0d", t, credits[t], int'(mask)
             ));
      end
    end
    $display("INFO cycle %0d: conservation checked, %0d integer and %0d FP registers free", cyc,
             pool_count(RC_INT), HAS_FP ? pool_count(RC_FP) : 0);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    cyc    = 0;
    errors = 0;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -1;
    next_id  = 0;
    last_tid = '0;
    dir_after_write    = 1'b0;
    dir_minstret_reads = 0;
    admit_en = 1'b1;
    branch_delay = 10;
    rst_n    = 1'b0;
    model_reset();
    do_reset(3);

    set_phase("squash with groups in RN1 and DS", 0, 100, 0, 0, 0, 0, 100);
    run_directed();

    set_phase("minstret write followed by reads", 0, 0, 0, 0, 0, 0, 100);
    run_directed_minstret();

    set_phase("mixed traffic", 12, 25, 50, 3, 2, 3, 75);
    repeat (4000) run_cycle();
    quiesce(3000);
    check_conservation();

    set_phase("walks under traffic", 25, 45, 25, 2, 1, 1, 80);
    branch_delay = 30;
    repeat (4000) run_cycle();
    branch_delay = 10;
    quiesce(3000);
    check_conservation();

    set_phase("store backpressure and fences", 8, 20, 50, 2, 2, 3, 25);
    repeat (2500) run_cycle();
    quiesce(3000);
    check_conservation();

    set_phase("repartition while running", 12, 25, 50, 2, 2, 3, 75);
    for (int k = 0; k < 12; k++) begin
      tmask_t en;
      repeat (150 + $urandom_range(200)) run_cycle();
      en = tmask_t'($urandom_range((1 << NT) - 1));
      for (int t = 0; t < NT; t++) begin
        if (m_active[t] && !eff_target(en) [t] && (rob_q[t].size() > 0)) cov_park_busy++;
      end
      cfg.thread_en = en;
      $display("INFO cycle %0d: thread enable %b", cyc, en);
    end
    repeat (300) run_cycle();
    cfg.thread_en = '1;
    quiesce(3000);
    check_conservation();

    set_phase("reset under traffic", 12, 25, 50, 3, 2, 3, 75);
    for (int k = 0; k < 3; k++) begin
      repeat (300 + $urandom_range(300)) run_cycle();
      $display("INFO cycle %0d: reset in mid-traffic", cyc);
      cov_reset++;
      do_reset(2 + k);
    end
    repeat (800) run_cycle();
    quiesce(3000);
    check_conservation();

    set_phase("counter and ignored CSR writes", 12, 25, 50, 3, 2, 5, 75);
    csr_counter_writes = 1'b1;
    repeat (2000) run_cycle();
    csr_counter_writes = 1'b0;
    quiesce(3000);
    check_conservation();

    $display("INFO commits %0d, walk slots %0d, full commit cycles %0d", cov_commits,
             cov_walk_slots, cov_full_commit);
    $display("INFO minstret and instret reads right after a four-wide retirement %0d",
             cov_instret_after_full);
    $display("INFO traps: exception %0d, interrupt %0d, mret %0d, fence.i %0d, refetch %0d",
             cov_traps[T_EXC], cov_traps[T_INT], cov_traps[T_MRET], cov_traps[T_FENCE_I],
             cov_traps[T_REFETCH]);
    $display("INFO restore during walk %0d, walk stop moved %0d, trap during walk %0d",
             cov_restore_in_walk, cov_walk_extend, cov_trap_in_walk);
    $display("INFO mispredict with a trap due %0d, killed mispredict in EX %0d", cov_mp_and_trap,
             cov_ex_killed);
    $display("INFO squash with a DS group (restore/walk/trap) %0d/%0d/%0d", cov_sq_ds[0],
             cov_sq_ds[1], cov_sq_ds[2]);
    $display("INFO squash with an RN1 group (restore/walk/trap) %0d/%0d/%0d", cov_sq_rn1[0],
             cov_sq_rn1[1], cov_sq_rn1[2]);
    $display("INFO fence waits %0d, interrupts held at a serializing head %0d, stores held %0d",
             cov_fence_wait, cov_irq_held, cov_store_held);
    $display("INFO repartitions %0d, busy thread parked %0d, resets %0d", cov_repartition,
             cov_park_busy, cov_reset);

    $display("INFO FP uops retired %0d, illegal at DS %0d, of them by rounding mode %0d",
             cov_fp_retired, cov_fp_illegal, cov_fp_rm_illegal);

    // Every listed scenario must have happened
    if (HAS_FP && ((cov_fp_retired == 0) || (cov_fp_illegal == 0) || (cov_fp_rm_illegal == 0)))
      fail("scenario not reached: FP uop retired, FP illegal at DS, or reserved rounding mode");
    if (cov_restore_in_walk == 0) fail("scenario not reached: restore during a walk");
    if (cov_walk_extend == 0) fail("scenario not reached: older mispredict during a walk");
    if (cov_trap_in_walk == 0) fail("scenario not reached: trap during a walk");
    if (cov_mp_and_trap == 0) fail("scenario not reached: mispredict and trap in one cycle");
    if (cov_ex_killed == 0) fail("scenario not reached: mispredict in EX killed by the squash");
    for (int k = 0; k < 3; k++) begin
      if (cov_sq_ds[k] == 0)
        fail($sformatf("scenario not reached: squash kind %0d with a DS group", k));
      if (cov_sq_rn1[k] == 0)
        fail($sformatf("scenario not reached: squash kind %0d with an RN1 group", k));
    end
    if (cov_instret_after_full < 20)
      fail("scenario not reached: minstret read right after a four-wide retirement");
    if (cov_fence_wait == 0) fail("scenario not reached: fence waiting for drains");
    if (cov_irq_held == 0) fail("scenario not reached: interrupt held at a serializing head");
    if (cov_store_held == 0) fail("scenario not reached: store release backpressure");
    if (cov_park_busy == 0) fail("scenario not reached: thread parked mid-run");
    for (int k = T_EXC; k <= T_REFETCH; k++) begin
      if (cov_traps[k] == 0) fail($sformatf("scenario not reached: trap kind %0d", k));
    end

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  // Stop a hung run
  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("ERROR watchdog: %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
