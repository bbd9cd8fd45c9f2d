// Register file unit testbench

`include "rks_defines.svh"

module tb_rks_prf;
  import rks_pkg::*;
  import tb_rks_prf_model::*;
  import tb_rks_read_arb::*;

  localparam longint WATCHDOG_CYCLES = 40000;
  localparam int RUN_CYCLES = 12000;
  localparam int SB_BASE_INT = (NUM_PREG_INT * 2) / 3;
  localparam int SB_BASE_FP = 128;
  localparam int PART_SIZE = 32;
  localparam int TRAFFIC_SLOTS = 4;
  localparam int TR_LOAD_INT = 3;
  localparam int TR_FP1_INT = 4;
  localparam int TR_FP0 = NUM_INT_WR;
  localparam int TR_FP1 = NUM_INT_WR + 1;
  localparam int TR_LOAD_FP = NUM_INT_WR + 2;
  localparam int OUT_HIT = 0;
  localparam int OUT_MISS = 1;
  localparam int OUT_EXC_HIT = 2;
  localparam int OUT_EXC_MISS = 3;

  // ---------------------------------------------------------------------------
  // Transactions
  // ---------------------------------------------------------------------------
  class tb_store;
    tid_t       tid;
    robid_t     robid;
    sq_idx_t    sq_idx;
    bit         addr_issued;
    bit         data_issued;
    bit         addr_done;
    longint     addr_cyc;
    bit         data_done;
    longint     data_cyc;
    bit         exc;
    exc_cause_e cause;
    xlen_t      tval;
    bit         completed;
  endclass

  class tb_uop;
    int            id;
    int            port;
    issue_t        iss;
    longint        sel;
    bit            killed;
    longint        kill_cyc;
    bit            finished;
    int            dst_key;
    xlen_t         value;
    longint        wb_cyc;
    int            outcome;
    xlen_t         data;
    int            slot;
    longint        port_cyc;
    bit            amo;
    bit            fill_sent;
    bit            in_live;
    tb_store       st;
    int            lat;
    logic    [4:0] fflags;
    int            refusals;
    bit            retried;
  endclass

  typedef struct {
    longint cycle;
    int     idx;
    preg_t  preg;
    xlen_t  data;
  } exp_wr_t;

  typedef struct {
    longint    cycle;
    int        idx;
    complete_t cmp;
  } exp_cmp_t;

  typedef struct {
    longint  cycle;
    int      idx;
    wakeup_t wake;
  } exp_wake_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                    clk;
  logic                                    rst_n;
  squash_t                                 squash;
  rn_uop_t    [     RENAME_WIDTH-1:0]      ds_uop;
  src_rdy_t   [     RENAME_WIDTH-1:0][2:0] ds_rdy;
  wakeup_t    [         NUM_WAKE-1:0]      wakeup;
  wakeup_t    [    NUM_LATE_WAKE-1:0]      late_wakeup;
  ldvec_t                                  ld_clear;
  ldvec_t                                  ld_cancel;
  issue_t     [        NUM_PORTS-1:0]      iss;
  issue_t     [          NUM_ALU-1:0]      ex_uop;
  operands_t  [          NUM_ALU-1:0]      ex_opnd;
  wb_t        [          NUM_ALU-1:0]      exu_wb;
  logic                                    ld_valid;
  load_req_t                               ld_req;
  logic                                    ld_rsp_valid;
  load_rsp_t                               ld_rsp;
  logic                                    ld_viol_valid;
  load_viol_t                              ld_viol;
  logic                                    st_valid;
  store_req_t                              st_req;
  logic                                    st_rsp_valid;
  store_rsp_t                              st_rsp;
  fp_csr_t    [      NUM_THREADS-1:0]      fp_csr;
  fp_csr_t    [      NUM_THREADS-1:0]      fp_csr_prev;
  logic       [                  1:0]      fp_valid;
  fp_req_t    [                  1:0]      fp_req;
  logic       [                  1:0]      fp_rsp_valid;
  fp_rsp_t    [                  1:0]      fp_rsp;
  complete_t  [NUM_PORTS-NUM_ALU-1:0]      complete;
  refetch_t                                refetch;
  wb_t        [     NUM_WB_TRACE-1:0]      wb_trace;

  rks_prf dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .squash_i       (squash),
      .ds_uop_i       (ds_uop),
      .ds_rdy_o       (ds_rdy),
      .wakeup_i       (wakeup),
      .late_wakeup_o  (late_wakeup),
      .ld_clear_i     (ld_clear),
      .ld_cancel_i    (ld_cancel),
      .iss_i          (iss),
      .ex_uop_o       (ex_uop),
      .ex_opnd_o      (ex_opnd),
      .exu_wb_i       (exu_wb),
      .ld_valid_o     (ld_valid),
      .ld_req_o       (ld_req),
      .ld_rsp_valid_i (ld_rsp_valid),
      .ld_rsp_i       (ld_rsp),
      .ld_viol_valid_i(ld_viol_valid),
      .ld_viol_i      (ld_viol),
      .st_valid_o     (st_valid),
      .st_req_o       (st_req),
      .st_rsp_valid_i (st_rsp_valid),
      .st_rsp_i       (st_rsp),
`ifdef RKS_FP
      .fp_csr_i       (fp_csr),
      .fp_valid_o     (fp_valid),
      .fp_req_o       (fp_req),
      .fp_rsp_valid_i (fp_rsp_valid),
      .fp_rsp_i       (fp_rsp),
`endif
      .complete_o     (complete),
      .refetch_o      (refetch),
      .wb_trace_o     (wb_trace)
  );

`ifndef RKS_FP
  assign fp_valid = '0;
  assign fp_req   = '0;
`endif

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  sb_model    sb;
  arb_model   arb;
  value_model vm;

  longint     cyc;
  int         errors;
  int         checks;
  int         next_id;
  string      phase;

  tb_uop      live           [        $];
  tb_uop      retry          [NUM_PORTS] [$];
  tb_uop      cur_rr         [NUM_PORTS];
  tb_uop      next_rr        [NUM_PORTS];
  tb_uop      ex_now         [NUM_PORTS];
  tb_uop      ex_next        [NUM_PORTS];
  tb_uop      port_now       [NUM_PORTS];
  tb_uop      port_next      [NUM_PORTS];
  tb_store    stores         [        $];
  tb_store    squashed_stores[        $];

  int         free_int       [        $];
  int         free_fp        [        $];
  int         recent         [        $];
  typedef struct {
    longint at;
    int     key;
  } ret_t;
  ret_t      returns          [            $];

  int        rob_next         [  NUM_THREADS];
  bit        lq_busy          [  NUM_THREADS] [LQ_PER_THREAD];
  bit        sq_busy          [  NUM_THREADS] [SQ_PER_THREAD];
  bit        lq_known         [  NUM_THREADS] [LQ_PER_THREAD];
  robid_t    lq_robid         [  NUM_THREADS] [LQ_PER_THREAD];

  bit        alu2_wb_busy     [longint];
  bit        fp1_res_busy     [longint];
  bit        resp_busy        [longint];
  longint    fpdiv_free_at;
  int        slot_owner       [TRAFFIC_SLOTS];
  wakeup_t   wake_hist        [longint]       [     NUM_WAKE];
  tb_uop     fills            [            $];
  longint    trap_at          [  NUM_THREADS];

  exp_wr_t   exp_wr           [            $];
  exp_cmp_t  exp_cmp          [            $];
  exp_wake_t exp_wake         [            $];

  int        cnt_stolen;
  int        max_refusals;
  int        cnt_refused;
  int        cnt_retry_grants;
  int        cnt_throttle;
  int        cnt_frm_dyn;
  int        cnt_byp1;
  int        cnt_byp2;
  int        cnt_loads;
  int        cnt_fills;
  int        cnt_stores;
  int        cnt_fp_done;
  int        cnt_fp_killed;
  int        cnt_squash;
  int        cnt_cancel;
  int        cnt_refetch;
  int        cnt_ds_race;
  int        cnt_checked_opnd;
  bit        trace;
  bit        hog_now;
  bit        prev_viol_expect;
  robid_t    prev_viol_robid;
  tid_t      prev_viol_tid;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int urand(int n);
    return (n <= 1) ? 0 : int'($urandom % n);
  endfunction

  function automatic bit chance(int percent);
    return urand(100) < percent;
  endfunction

  function automatic xlen_t rand64();
    return {$urandom, $urandom};
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("FAIL cycle %0d (%s): %s", cyc, phase, msg);
    if (errors > 20) begin
      $display("ERROR too many failures, stopping");
      $finish;
    end
  endtask

  function automatic squash_t no_squash();
    squash_t s;
    s = '0;
    return s;
  endfunction

  // Oldest unfinished ROB id of a thread
  function automatic robid_t thread_head(int t);
    int     best_age;
    robid_t best;
    best     = robid_t'(rob_next[t]);
    best_age = 0;
    foreach (live[i]) begin
      int age;
      if (live[i].killed || (int'(live[i].iss.tid) != t)) continue;
      age = (rob_next[t] - int'(live[i].iss.robid)) & (PART_SIZE - 1);
      if (age > best_age) begin
        best_age = age;
        best     = live[i].iss.robid;
      end
    end
    foreach (stores[i]) begin
      int age;
      if (int'(stores[i].tid) != t) continue;
      age = (rob_next[t] - int'(stores[i].robid)) & (PART_SIZE - 1);
      if (age > best_age) begin
        best_age = age;
        best     = stores[i].robid;
      end
    end
    return best;
  endfunction

  function automatic int thread_span(int t);
    return (rob_next[t] - int'(thread_head(t))) & (PART_SIZE - 1);
  endfunction

  function automatic int pick_thread();
    for (int tries = 0; tries < 8; tries++) begin
      int t;
      t = urand(NUM_THREADS);
      if (trap_at[t] != 0) continue;
      if (thread_span(t) < PART_SIZE - 6) return t;
    end
    return -1;
  endfunction

  function automatic robid_t alloc_robid(int t);
    robid_t r;
    r = robid_t'(rob_next[t] & (PART_SIZE - 1));
    rob_next[t] = (rob_next[t] + 1) & (PART_SIZE - 1);
    return r;
  endfunction

  function automatic int alloc_reg(reg_class_e rclass);
    int preg;
    if (rclass == RC_FP) begin
      if (free_fp.size() < 8) return -1;
      preg = free_fp.pop_front();
    end else begin
      if (free_int.size() < 8) return -1;
      preg = free_int.pop_front();
    end
    recent.push_back(reg_key(rclass, preg));
    if (recent.size() > 40) void'(recent.pop_front());
    return preg;
  endfunction

  function automatic void release_reg(int key, longint at);
    ret_t r;
    r.at  = at;
    r.key = key;
    if (trace) $display("TRACE %0d release key %0d at %0d", cyc, key, at);
    returns.push_back(r);
  endfunction

  // Source register a uop selected now may read
  function automatic pr_t pick_src(reg_class_e rclass, bit confirmed, bit old_only);
    pr_t src;
    src        = '0;
    src.rclass = rclass;
    for (int tries = 0; tries < 12; tries++) begin
      int key;
      int preg;
      if ((recent.size() > 0) && chance(80)) begin
        key = recent[urand(recent.size())];
        if ((key >= 1024) != (rclass == RC_FP)) continue;
        preg = key % 1024;
      end else begin
        preg = (rclass == RC_FP) ? urand(SB_BASE_FP) : 1 + urand(SB_BASE_INT - 1);
        key  = reg_key(rclass, preg);
      end
      if (!vm.readable(key, cyc, confirmed)) continue;
      if (old_only && vm.vers.exists(
              key
          ) && (vm.vers[key].size() > 0) && (vm.vers[key][$].wb >= cyc))
        continue;
      src.valid = 1'b1;
      src.preg  = preg_t'(preg);
      return src;
    end
    return src;
  endfunction

  function automatic issue_t base_issue(int port, int t);
    issue_t i;
    i          = '0;
    i.valid    = 1'b1;
    i.tid      = tid_t'(t);
    i.robid    = alloc_robid(t);
    i.port     = port_e'(port);
    i.imm      = $urandom;
    i.pc       = rand64();
    i.pred_npc = rand64();
    i.rm       = 3'(urand(8));
    return i;
  endfunction

  function automatic tb_uop new_uop(int port, issue_t i);
    tb_uop u;
    u          = new();
    u.id       = next_id++;
    u.port     = port;
    u.iss      = i;
    u.dst_key  = -1;
    u.slot     = -1;
    u.kill_cyc = NEVER;
    u.wb_cyc   = NEVER;
    u.port_cyc = NEVER;
    return u;
  endfunction

  // Destination register and its version
  function automatic void give_dst(tb_uop u, reg_class_e rclass, longint wb, longint rdy,
                                   longint rdy_conf, xlen_t val, bit known);
    int       preg;
    version_t v;
    preg = alloc_reg(rclass);
    if (preg < 0) return;
    u.iss.pdst.valid  = 1'b1;
    u.iss.pdst.rclass = rclass;
    u.iss.pdst.preg   = preg_t'(preg);
    u.dst_key         = reg_key(rclass, preg);
    if (trace)
      $display(
          "TRACE %0d alloc key %0d to uop %0d port %0d tid %0d robid %0d",
          cyc,
          u.dst_key,
          u.id,
          u.port,
          u.iss.tid,
          u.iss.robid
      );
    v.wb       = wb;
    v.rdy      = rdy;
    v.rdy_conf = rdy_conf;
    v.val      = val;
    v.known    = known;
    v.owner    = u.id;
    u.value    = val;
    vm.add(u.dst_key, v);
  endfunction

  function automatic void kill_uop(tb_uop u, longint at);
    if (u.killed) return;
    u.killed   = 1'b1;
    u.kill_cyc = at;
    if (u.dst_key >= 0) vm.kill_owner(u.dst_key, u.id);
  endfunction

  // ---------------------------------------------------------------------------
  // Select: uops presented in RR next cycle
  // ---------------------------------------------------------------------------
  function automatic tb_uop make_alu(int k, bit hog);
    int     t;
    issue_t i;
    tb_uop  u;
    int     lat;
    t = pick_thread();
    if (t < 0) return null;
    lat = ((k == 2) && chance(25)) ? MUL_LATENCY : 1;
    if ((k == 2) && alu2_wb_busy.exists(cyc + 2 + lat)) begin
      if (lat == 1 || alu2_wb_busy.exists(cyc + 3)) return null;
      lat = 1;
    end
    i        = base_issue(k, t);
    i.uclass = (lat == 1) ? UC_ALU : UC_MUL;
    i.op     = 5'(urand(10));
    if (hog) begin
      // Leave zero to three read ports idle
      i.psrc1 = pick_src(RC_INT, 1'b0, 1'b1);
      if (chance(80)) i.psrc2 = pick_src(RC_INT, 1'b0, 1'b1);
    end else begin
      if (chance(85)) i.psrc1 = pick_src(RC_INT, 1'b0, 1'b0);
      i.imm_valid = chance(40);
      if (!i.imm_valid && chance(80)) i.psrc2 = pick_src(RC_INT, 1'b0, 1'b0);
    end
    u     = new_uop(k, i);
    u.lat = lat;
    if (chance(85)) begin
      give_dst(u, RC_INT, cyc + 2 + lat, cyc + lat, cyc + lat, rand64(), 1'b1);
    end
    u.wb_cyc = cyc + 2 + lat;
    if (k == 2) alu2_wb_busy[u.wb_cyc] = 1'b1;
    return u;
  endfunction

  // A leaf uop that reads a speculatively woken load result
  function automatic tb_uop make_load_consumer(int k);
    foreach (live[j]) begin
      tb_uop l;
      l = live[j];
      if ((l.port == int'(PORT_LOAD)) && !l.killed && (l.slot >= 0) &&
          (l.iss.pdst.rclass == RC_INT) &&
          ((cyc == l.sel + 6) || (cyc == l.sel + 7)) && chance(
              60
          )) begin
        int     t;
        issue_t i;
        tb_uop  u;
        // Same thread and younger, so a squash of the load also kills it
        t = int'(l.iss.tid);
        if ((trap_at[t] != 0) || (thread_span(t) >= PART_SIZE - 6)) return null;
        if ((k == 2) && alu2_wb_busy.exists(cyc + 3)) return null;
        i           = base_issue(k, t);
        i.uclass    = UC_ALU;
        i.psrc1     = l.iss.pdst;
        i.imm_valid = 1'b1;
        i.ldvec     = ldvec_t'(1) << l.slot;
        u           = new_uop(k, i);
        u.lat       = 1;
        u.wb_cyc    = cyc + 3;
        if (k == 2) alu2_wb_busy[u.wb_cyc] = 1'b1;
        return u;
      end
    end
    return null;
  endfunction

  // Register value of a load: a single-precision FP load is NaN-boxed
  function automatic xlen_t load_value(reg_class_e rclass, mem_size_e size, xlen_t data);
    if ((rclass == RC_FP) && (size == MEM_W)) return {32'hFFFF_FFFF, data[31:0]};
    return data;
  endfunction

  function automatic tb_uop make_load();
    int     t;
    int     idx;
    issue_t i;
    tb_uop  u;
    t = pick_thread();
    if (t < 0) return null;
    idx = -1;
    for (int e = 0; e < LQ_PER_THREAD; e++) begin
      if (!lq_busy[t][e]) begin
        idx = e;
        break;
      end
    end
    if (idx < 0) return null;
    i        = base_issue(PORT_LOAD, t);
    i.lq_idx = lq_idx_t'(idx);
    i.sq_idx = sq_idx_t'(urand(SQ_PER_THREAD));
    i.sq_any = chance(50);
    i.size   = mem_size_e'(urand(4));
    i.usign  = chance(30);
    i.psrc1  = pick_src(RC_INT, 1'b1, 1'b0);
    u        = new_uop(PORT_LOAD, i);
    u.amo    = chance(hog_now ? 50 : 12);
    if (u.amo) begin
      u.iss.uclass = UC_AMO;
      u.iss.op     = 5'(urand(11));
      u.iss.psrc2  = pick_src(RC_INT, 1'b1, 1'b0);
      u.outcome    = chance(70) ? OUT_HIT : OUT_MISS;
    end else begin
      u.iss.uclass = UC_LOAD;
      case (urand(
          20
      ))
        0:          u.outcome = OUT_EXC_HIT;
        1:          u.outcome = OUT_EXC_MISS;
        2, 3, 4, 5: u.outcome = OUT_MISS;
        default:    u.outcome = OUT_HIT;
      endcase
    end
    u.data = rand64();
    lq_busy[t][idx] = 1'b1;
    if (chance(85)) begin
      reg_class_e rclass;
      rclass = (HAS_FP && !u.amo && chance(25)) ? RC_FP : RC_INT;
      give_dst(u, rclass, NEVER, NEVER, NEVER, load_value(rclass, u.iss.size, u.data), 1'b0);
    end
    return u;
  endfunction

  function automatic tb_uop make_store_part();
    tb_store s;
    tb_uop   u;
    issue_t  i;
    int      t;
    int      idx;
    s = null;
    if ((stores.size() > 0) && chance(60)) begin
      int j;
      j = urand(stores.size());
      if (!stores[j].addr_issued || !stores[j].data_issued) s = stores[j];
    end
    if (s == null) begin
      t = pick_thread();
      if (t < 0) return null;
      idx = -1;
      for (int e = 0; e < SQ_PER_THREAD; e++) begin
        if (!sq_busy[t][e]) begin
          idx = e;
          break;
        end
      end
      if (idx < 0) return null;
      s               = new();
      s.tid           = tid_t'(t);
      s.robid         = alloc_robid(t);
      s.sq_idx        = sq_idx_t'(idx);
      sq_busy[t][idx] = 1'b1;
      stores.push_back(s);
      cnt_stores++;
    end
    i        = '0;
    i.valid  = 1'b1;
    i.tid    = s.tid;
    i.robid  = s.robid;
    i.port   = PORT_STORE;
    i.uclass = UC_STORE;
    i.sq_idx = s.sq_idx;
    i.imm    = $urandom;
    i.size   = mem_size_e'(urand(4));
    if (!s.addr_issued && (s.data_issued || chance(50))) begin
      i.store_data  = 1'b0;
      i.psrc1       = pick_src(RC_INT, 1'b1, 1'b0);
      s.addr_issued = 1'b1;
    end else begin
      i.store_data  = 1'b1;
      i.psrc2       = pick_src((HAS_FP && chance(30)) ? RC_FP : RC_INT, 1'b1, 1'b0);
      s.data_issued = 1'b1;
    end
    u    = new_uop(PORT_STORE, i);
    u.st = s;
    return u;
  endfunction

  function automatic tb_uop make_fp(int p, bit heavy);
    int         t;
    issue_t     i;
    tb_uop      u;
    int         lat;
    int         kind;
    reg_class_e dst_class;
    t = pick_thread();
    if (t < 0) return null;
    i = base_issue(p, t);
    i.word = chance(50);
    i.size = chance(50) ? MEM_W : MEM_D;
    i.usign = chance(50);
    dst_class = RC_FP;
    if (p == int'(PORT_FP0)) begin
      lat      = FP0_LATENCY;
      i.uclass = UC_FP_FMA;
      i.op     = 5'(urand(7));
      i.psrc1  = pick_src(RC_FP, 1'b1, 1'b0);
      i.psrc2  = pick_src(RC_FP, 1'b1, 1'b0);
      if (heavy || (i.op >= 5'(FP_MADD))) i.psrc3 = pick_src(RC_FP, 1'b1, 1'b0);
    end else begin
      kind = heavy ? 0 : urand(6);
      if ((kind == 5) && (fpdiv_free_at <= cyc)) begin
        lat      = FPDIV_LATENCY;
        i.uclass = UC_FP_DIV;
        i.op     = chance(50) ? 5'(FP_DIV) : 5'(FP_SQRT);
        i.psrc1  = pick_src(RC_FP, 1'b1, 1'b0);
        if (i.op == 5'(FP_DIV)) i.psrc2 = pick_src(RC_FP, 1'b1, 1'b0);
      end else begin
        lat      = FP1_LATENCY;
        i.uclass = UC_FP_MISC;
        case (kind)
          1: begin
            i.op      = 5'(FP_EQ + urand(3));
            i.psrc1   = pick_src(RC_FP, 1'b1, 1'b0);
            i.psrc2   = pick_src(RC_FP, 1'b1, 1'b0);
            dst_class = RC_INT;
          end
          2: begin
            i.op      = chance(50) ? 5'(FP_MV_X_F) : 5'(FP_CVT_X_F);
            i.psrc1   = pick_src(RC_FP, 1'b1, 1'b0);
            dst_class = RC_INT;
          end
          3, 4: begin
            i.op    = chance(50) ? 5'(FP_MV_F_X) : 5'(FP_CVT_F_X);
            i.psrc1 = pick_src(RC_INT, 1'b1, 1'b0);
          end
          default: begin
            i.op    = 5'(FP_SGNJ + urand(5));
            i.psrc1 = pick_src(RC_FP, 1'b1, 1'b0);
            i.psrc2 = pick_src(RC_FP, 1'b1, 1'b0);
          end
        endcase
      end
      if (fp1_res_busy.exists(cyc + 3 + lat)) return null;
    end
    u        = new_uop(p, i);
    u.lat    = lat;
    u.data   = rand64();
    u.fflags = 5'(urand(32));
    give_dst(u, dst_class, NEVER, NEVER, NEVER, u.data, 1'b1);
    if (p == int'(PORT_FP1)) begin
      fp1_res_busy[cyc+3+lat] = 1'b1;
      if (lat == FPDIV_LATENCY) fpdiv_free_at = cyc + lat + 4;
    end
    return u;
  endfunction

  // Put back what a dropped presentation reserved
  function automatic void unreserve(tb_uop u);
    if (u.port == int'(PORT_FP1)) begin
      fp1_res_busy.delete(u.sel + 3 + u.lat);
      if (u.lat == FPDIV_LATENCY) fpdiv_free_at = cyc;
    end
  endfunction

  task automatic plan_select(bit hog, bit fp_heavy);
    hog_now = hog;
    for (int p = 0; p < NUM_PORTS; p++) next_rr[p] = null;

    // ALU ports; one whose read port is lent away selects nothing, as rks_iq
    // selects no uop that reads a lent port
    for (int k = 0; k < NUM_ALU; k++) begin
      tb_uop u;
      u = null;
      if (arb.lent(2 * k) || arb.lent(2 * k + 1)) begin
        cnt_throttle++;
        continue;
      end
      if (hog) u = make_alu(k, 1'b1);
      else if (chance(40)) u = make_load_consumer(k);
      if ((u == null) && !hog && chance(fp_heavy ? 20 : 65)) u = make_alu(k, 1'b0);
      next_rr[k] = u;
    end

    // Load, store and FP ports, waiting uops first
    for (int p = NUM_ALU; p < NUM_PORTS; p++) begin
      tb_uop u;
      bit    waiting;
      u = null;
      waiting = 1'b0;
      while ((retry[p].size() > 0) && (u == null)) begin
        tb_uop r;
        r = retry[p].pop_front();
        if (r.killed) continue;
        if (!src_still_readable(r)) begin
          drop_uop(r);
          continue;
        end
        u = r;
        if (p == int'(PORT_FP1)) begin
          if (fp1_res_busy.exists(
                  cyc + 3 + u.lat
              ) || ((u.lat == FPDIV_LATENCY) && (fpdiv_free_at > cyc))) begin
            // Not requesting in this cycle, which ends its count
            u.refusals = 0;
            retry[p].push_front(u);
            u = null;
            waiting = 1'b1;
            break;
          end
          fp1_res_busy[cyc+3+u.lat] = 1'b1;
          if (u.lat == FPDIV_LATENCY) fpdiv_free_at = cyc + u.lat + 4;
        end
      end
      if ((u == null) && !waiting) begin
        if (p == int'(PORT_LOAD) && chance(fp_heavy ? 10 : 45)) u = make_load();
        if (p == int'(PORT_STORE) && chance(fp_heavy ? 70 : 35)) u = make_store_part();
        if (HAS_FP && (p >= int'(PORT_FP0)) && chance(fp_heavy ? 95 : 30)) u = make_fp(p, fp_heavy);
      end
      next_rr[p] = u;
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (next_rr[p] != null) begin
        next_rr[p].sel = cyc;
        if (!next_rr[p].in_live) live.push_back(next_rr[p]);
        next_rr[p].in_live = 1'b1;
      end
    end
    give_read_ports();
  endtask

  // Sources that need a read port, as rks_iq judges them at select: every
  // used source except one woken in the previous cycle, which is sure to
  // come from bypass level 1 in RR
  function automatic bit port_need(tb_uop u, int j);
    pr_t s[3];
    s[0] = u.iss.psrc1;
    s[1] = u.iss.psrc2;
    s[2] = u.iss.psrc3;
    if (!s[j].valid) return 1'b0;
    if ((u.port == int'(PORT_STORE)) && ((j == 1) != u.iss.store_data)) return 1'b0;
    if ((u.port < int'(PORT_FP0)) && (j == 2)) return 1'b0;
    if (wake_hist.exists(cyc - 1)) begin
      for (int w = 0; w < NUM_WAKE; w++) begin
        if (wake_hist[cyc-1][w].valid && (wake_hist[cyc-1][w].rclass == s[j].rclass) &&
            (wake_hist[cyc-1][w].preg == s[j].preg))
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Read ports of this cycle's selects from the loans of rks_iq. A part that
  // does not fit its loan is not selected and waits, and its sources set the
  // demand for the next cycle's loans.
  task automatic give_read_ports();
    bit need   [    NUM_PORTS] [3];
    int dem_int[      NUM_REQ];
    int dem_fp [      NUM_REQ];
    bit busy   [NUM_IQ_INT_RD];

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int j = 0; j < 3; j++) need[p][j] = (next_rr[p] != null) && port_need(next_rr[p], j);
      if (next_rr[p] != null) next_rr[p].iss.rd = '0;
    end
    for (int j = 0; j < NUM_IQ_INT_RD; j++) begin
      busy[j] = need[j/2][j%2];
      if (!need[j/2][j%2] && (next_rr[j/2] != null) &&
          (j % 2 == 0 ? next_rr[j/2].iss.psrc1.valid : next_rr[j/2].iss.psrc2.valid))
        cnt_stolen++;
    end
    for (int k = 0; k < NUM_ALU; k++) begin
      for (int j = 0; j < 2; j++) begin
        if (need[k][j]) begin
          next_rr[k].iss.rd[j].valid = 1'b1;
          next_rr[k].iss.rd[j].idx   = 3'(2 * k + j);
        end
      end
    end

    for (int q = 0; q < NUM_REQ; q++) begin
      int    p;
      int    n_int;
      int    n_fp;
      int    ri;
      int    rf;
      tb_uop u;
      pr_t   s [3];
      p = NUM_ALU + q;
      u = next_rr[p];
      if (u == null) continue;
      s[0]  = u.iss.psrc1;
      s[1]  = u.iss.psrc2;
      s[2]  = u.iss.psrc3;
      n_int = 0;
      n_fp  = 0;
      for (int j = 0; j < 3; j++) begin
        if (!need[p][j]) continue;
        if (s[j].rclass == RC_INT) n_int++;
        else n_fp++;
      end
      if (arb.fits(q, n_int, n_fp)) begin
        if (u.retried) cnt_retry_grants++;
        ri = 0;
        rf = 0;
        for (int j = 0; j < 3; j++) begin
          if (!need[p][j]) continue;
          u.iss.rd[j].valid = 1'b1;
          if (s[j].rclass == RC_INT) u.iss.rd[j].idx = 3'(arb.int_port(q, ri++));
          else u.iss.rd[j].idx = 3'(arb.fp_port(q, rf++));
        end
        continue;
      end

      // Passed over: count it against the bound and keep it waiting
      cnt_refused++;
      u.refusals++;
      if (u.refusals > max_refusals) max_refusals = u.refusals;
      if (!u.killed && (u.refusals > RR_REFUSE_MAX)) begin
        fail($sformatf(
             "uop %0d on port %0d passed over %0d times, bound %0d",
             u.id,
             p,
             u.refusals,
             RR_REFUSE_MAX
             ));
      end
      unreserve(u);
      u.retried = 1'b1;
      retry[p].push_back(u);
      next_rr[p] = null;
    end

    // Demand of the waiting parts, counting every source they read
    for (int q = 0; q < NUM_REQ; q++) begin
      int p;
      p = NUM_ALU + q;
      dem_int[q] = 0;
      dem_fp[q] = 0;
      foreach (retry[p][i]) begin
        tb_uop u;
        pr_t   s [3];
        int    n_int;
        int    n_fp;
        u = retry[p][i];
        if (u.killed) continue;
        s[0]  = u.iss.psrc1;
        s[1]  = u.iss.psrc2;
        s[2]  = u.iss.psrc3;
        n_int = 0;
        n_fp  = 0;
        for (int j = 0; j < 3; j++) begin
          if (!s[j].valid) continue;
          if ((p == int'(PORT_STORE)) && ((j == 1) != u.iss.store_data)) continue;
          if ((p < int'(PORT_FP0)) && (p != int'(PORT_STORE)) && (j == 2)) continue;
          if (s[j].rclass == RC_INT) n_int++;
          else n_fp++;
        end
        if (n_int > dem_int[q]) dem_int[q] = n_int;
        if (n_fp > dem_fp[q]) dem_fp[q] = n_fp;
      end
    end
    arb.decide(dem_int, dem_fp, busy);
  endtask

  // A refused uop keeps its sources only while they stay readable
  function automatic bit src_still_readable(tb_uop u);
    pr_t s[3];
    s[0] = u.iss.psrc1;
    s[1] = u.iss.psrc2;
    s[2] = u.iss.psrc3;
    foreach (s[j]) begin
      if (s[j].valid && !vm.readable(reg_key(s[j].rclass, int'(s[j].preg)), cyc, 1'b1)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Registers and LQ entries of a dropped uop come back when it retires
  function automatic void drop_uop(tb_uop u);
    kill_uop(u, cyc);
    if (u.port == int'(PORT_STORE)) begin
      if (u.iss.store_data) u.st.data_issued = 1'b0;
      else u.st.addr_issued = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Squash and replay masks of the cycle
  // ---------------------------------------------------------------------------
  function automatic squash_t make_squash(bit enable);
    squash_t s;
    int      t;
    s = '0;
    for (int tt = 0; tt < NUM_THREADS; tt++) begin
      if ((trap_at[tt] != 0) && (trap_at[tt] <= cyc)) begin
        trap_at[tt] = 0;
        return squash_make(SQ_TRAP, tid_t'(tt), 1'b1, thread_head(tt), thread_head(tt));
      end
    end
    if (!enable || !chance(3)) return s;
    // The first killed entry follows a branch, so it is never the head
    t = urand(NUM_THREADS);
    return squash_make(
        squash_kind_e'(urand(
            3
        )),
        tid_t'(t),
        chance(
            25
        ) || (thread_span(
            t
        ) == 0),
        robid_t'((int'(thread_head(
            t
        )) + 1 + urand(
            thread_span(t)
        )) & (PART_SIZE - 1)),
        thread_head(
            t)
    );
  endfunction

  function automatic void apply_squash(squash_t s);
    if (!s.valid) return;
    cnt_squash++;
    foreach (live[i]) begin
      if (!live[i].killed && squash_hit(s, live[i].iss.tid, live[i].iss.robid)) begin
        kill_uop(live[i], cyc);
      end
    end
    for (int j = stores.size() - 1; j >= 0; j--) begin
      if (squash_hit(s, stores[j].tid, stores[j].robid)) begin
        sq_busy[stores[j].tid][stores[j].sq_idx] = 1'b0;
        squashed_stores.push_back(stores[j]);
        stores.delete(j);
      end
    end
    for (int e = 0; e < LQ_PER_THREAD; e++) begin
      if (lq_known[s.tid][e] && squash_hit(s, s.tid, lq_robid[s.tid][e])) begin
        lq_known[s.tid][e] = 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Random scoreboard stimulus on registers the traffic never reads
  // ---------------------------------------------------------------------------
  function automatic pr_t sb_reg(bit traffic_ok);
    pr_t r;
    r        = '0;
    r.valid  = 1'b1;
    r.rclass = (HAS_FP && chance(30)) ? RC_FP : RC_INT;
    if (traffic_ok && chance(30)) begin
      r.preg = preg_t'((r.rclass == RC_FP) ? urand(SB_BASE_FP) : urand(SB_BASE_INT));
    end else if (r.rclass == RC_FP) begin
      r.preg = preg_t'(SB_BASE_FP + urand(8));
    end else begin
      r.preg = preg_t'(SB_BASE_INT + urand(8));
    end
    return r;
  endfunction

  function automatic ldvec_t sb_vec();
    ldvec_t v;
    v = '0;
    for (int s = TRAFFIC_SLOTS; s < NUM_SHADOW; s++) begin
      if (chance(20)) v[s] = 1'b1;
    end
    return v;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------
  task automatic step(bit traffic, bit hog, bit fp_heavy, bit squashes);
    squash_t    sq;
    ldvec_t     t_clear;
    ldvec_t     t_cancel;
    ldvec_t     r_clear;
    ldvec_t     r_cancel;
    bit         wake_used   [NUM_WAKE];
    load_rsp_t  lrsp;
    bit         lrsp_valid;
    tb_uop      lrsp_uop;
    store_rsp_t srsp;
    bit         srsp_valid;
    tb_uop      srsp_uop;
    bit         viol_expect;
    robid_t     viol_robid;
    tid_t       viol_tid;

    cyc++;

    // Change a thread's frm now and then; requests registered at the last edge
    // saw the previous value
    fp_csr_prev = fp_csr;
    if (chance(2)) fp_csr[urand(NUM_THREADS)].frm = 3'(urand(5));

    // Squash of the cycle
    sq = make_squash(squashes);
    apply_squash(sq);
    if (trace && sq.valid)
      $display(
          "TRACE %0d squash tid %0d all %0d first %0d stop %0d",
          cyc,
          sq.tid,
          sq.all,
          sq.first,
          sq.stop
      );

    // Replay masks of the traffic loads resolving now
    t_clear  = '0;
    t_cancel = '0;
    foreach (live[i]) begin
      tb_uop l;
      l = live[i];
      if ((l.port != int'(PORT_LOAD)) || (l.slot < 0)) continue;
      if (l.killed && (l.kill_cyc <= cyc) && (l.sel + 8 > cyc)) begin
        t_clear[l.slot] = 1'b1;
        slot_owner[l.slot] = -1;
        l.slot = -1;
      end else if (l.sel + 8 == cyc) begin
        if ((l.outcome == OUT_HIT) || (l.outcome == OUT_EXC_HIT)) t_clear[l.slot] = 1'b1;
        else t_cancel[l.slot] = 1'b1;
        slot_owner[l.slot] = -1;
        l.slot = -1;
      end
    end
    r_clear  = sb_vec();
    r_cancel = sb_vec() & ~r_clear;
    ld_clear  <= t_clear | r_clear;
    ld_cancel <= t_cancel | r_cancel;
    if ((t_cancel | r_cancel) != '0) cnt_cancel++;

    // Kill uops in RR and EX carrying a cancelled slot
    for (int p = 0; p < NUM_PORTS; p++) begin
      if ((cur_rr[p] != null) && ((cur_rr[p].iss.ldvec & (t_cancel | r_cancel)) != '0))
        kill_uop(cur_rr[p], cyc);
      if ((ex_now[p] != null) && ((ex_now[p].iss.ldvec & (t_cancel | r_cancel)) != '0))
        kill_uop(ex_now[p], cyc);
    end

    // Selects of this cycle and their wakeups
    if (traffic) plan_select(hog, fp_heavy);
    else for (int p = 0; p < NUM_PORTS; p++) next_rr[p] = null;

    for (int w = 0; w < NUM_WAKE; w++) begin
      wake_used[w] = 1'b0;
      wake_hist[cyc][w] = '0;
    end
    for (int k = 0; k < NUM_ALU; k++) begin
      if ((next_rr[k] != null) && next_rr[k].iss.pdst.valid && (next_rr[k].lat == 1)) begin
        wake_hist[cyc][k].valid = 1'b1;
        wake_hist[cyc][k].rclass = RC_INT;
        wake_hist[cyc][k].preg = next_rr[k].iss.pdst.preg;
        wake_used[k] = 1'b1;
      end
    end
    foreach (live[i]) begin
      tb_uop u;
      u = live[i];
      if ((u.port == 2) && (u.lat == MUL_LATENCY) && (u.sel + 2 == cyc) && !u.killed &&
          u.iss.pdst.valid) begin
        wake_hist[cyc][2].valid = 1'b1;
        wake_hist[cyc][2].rclass = RC_INT;
        wake_hist[cyc][2].preg = u.iss.pdst.preg;
        wake_used[2] = 1'b1;
      end
      if ((u.port == int'(PORT_LOAD)) && (u.sel + 5 == cyc) && !u.killed && u.iss.pdst.valid &&
          !u.amo && (u.port_cyc != NEVER)) begin
        for (int s = 0; s < TRAFFIC_SLOTS; s++) begin
          if (slot_owner[s] < 0) begin
            slot_owner[s] = u.id;
            u.slot = s;
            break;
          end
        end
        if (u.slot < 0) fail("no free shadow slot");
        wake_hist[cyc][3].valid = 1'b1;
        wake_hist[cyc][3].rclass = u.iss.pdst.rclass;
        wake_hist[cyc][3].preg = u.iss.pdst.preg;
        wake_hist[cyc][3].ldvec = ldvec_t'(1) << u.slot;
        wake_used[3] = 1'b1;
      end
    end
    for (int w = 0; w < NUM_WAKE; w++) begin
      if (!wake_used[w] && chance(30)) begin
        pr_t r;
        r = sb_reg(1'b0);
        wake_hist[cyc][w].valid = 1'b1;
        wake_hist[cyc][w].rclass = r.rclass;
        wake_hist[cyc][w].preg = r.preg;
        wake_hist[cyc][w].ldvec = chance(50) ? sb_vec() : '0;
      end
      wakeup[w] <= wake_hist[cyc][w];
    end
    if (wake_hist.exists(cyc - 8)) wake_hist.delete(cyc - 8);

    // Squash and DS stimulus
    squash <= sq;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      rn_uop_t d;
      d = '0;
      d.valid = chance(70);
      if (chance(80)) d.psrc1 = sb_reg(1'b1);
      if (chance(60)) d.psrc2 = sb_reg(1'b1);
      if (chance(20)) d.psrc3 = sb_reg(1'b1);
      d.src_in_group = 3'(urand(8)) & {chance(15), chance(15), chance(15)};
      if (chance(50)) d.pdst = sb_reg(1'b0);
      ds_uop[k] <= d;
    end

    // RR inputs
    for (int p = 0; p < NUM_PORTS; p++) begin
      issue_t i;
      i = '0;
      if (cur_rr[p] != null) i = cur_rr[p].iss;
      iss[p] <= i;
    end

    // ALU write-back flops
    for (int k = 0; k < NUM_ALU; k++) begin
      wb_t w;
      w = '0;
      foreach (live[i]) begin
        tb_uop u;
        u = live[i];
        if ((u.port == k) && (u.wb_cyc == cyc) && (!u.killed || (u.kill_cyc > u.sel + 1 + u.lat)) &&
            u.iss.pdst.valid) begin
          w.valid  = 1'b1;
          w.rclass = RC_INT;
          w.preg   = u.iss.pdst.preg;
          w.data   = u.value;
        end
      end
      exu_wb[k] <= w;
    end

    // Load result port: a hit or miss due now, else a pending fill
    lrsp       = '0;
    lrsp_valid = 1'b0;
    lrsp_uop   = null;
    foreach (live[i]) begin
      tb_uop l;
      l = live[i];
      if ((l.port == int'(PORT_LOAD)) && (l.port_cyc != NEVER) && (l.port_cyc + 4 == cyc)) begin
        if (l.killed && ((l.kill_cyc + 1 < cyc) || chance(50))) continue;
        lrsp_uop       = l;
        lrsp_valid     = 1'b1;
        lrsp.tid       = l.iss.tid;
        lrsp.lq_idx    = l.iss.lq_idx;
        lrsp.kind      = ((l.outcome == OUT_HIT) || (l.outcome == OUT_EXC_HIT)) ? LD_HIT : LD_MISS;
        lrsp.data      = l.data;
        lrsp.exc_valid = (l.outcome == OUT_EXC_HIT) || (l.outcome == OUT_EXC_MISS);
        lrsp.exc_cause = chance(50) ? EXC_LOAD_MISALIGNED : EXC_LOAD_ACCESS;
        lrsp.tval      = rand64();
      end
    end
    if (!lrsp_valid && !resp_busy.exists(cyc) && (fills.size() > 0) && chance(40)) begin
      int j;
      j = urand(fills.size());
      if (fills[j].port_cyc + 4 >= cyc) begin
        // miss response not yet returned
      end else if (!fills[j].killed || ((fills[j].kill_cyc == cyc) && chance(50))) begin
        lrsp_uop           = fills[j];
        lrsp_valid         = 1'b1;
        lrsp.tid           = fills[j].iss.tid;
        lrsp.lq_idx        = fills[j].iss.lq_idx;
        lrsp.kind          = LD_FILL;
        lrsp.data          = fills[j].data;
        fills[j].fill_sent = 1'b1;
        fills.delete(j);
      end else if (fills[j].killed) begin
        fills.delete(j);
      end
    end
    if (resp_busy.exists(cyc - 1)) resp_busy.delete(cyc - 1);
    ld_rsp_valid <= lrsp_valid;
    ld_rsp       <= lrsp;

    // Store address responses
    srsp       = '0;
    srsp_valid = 1'b0;
    srsp_uop   = null;
    foreach (live[i]) begin
      tb_uop u;
      u = live[i];
      if ((u.port == int'(PORT_STORE)) && !u.iss.store_data && (u.port_cyc != NEVER) &&
          (u.port_cyc + 4 == cyc)) begin
        if (u.killed && ((u.kill_cyc + 1 < cyc) || chance(50))) continue;
        srsp_uop       = u;
        srsp_valid     = 1'b1;
        srsp.tid       = u.iss.tid;
        srsp.sq_idx    = u.iss.sq_idx;
        srsp.exc_valid = chance(4);
        srsp.exc_cause = EXC_STORE_ACCESS;
        srsp.tval      = rand64();
      end
    end
    if (trace && srsp_valid)
      $display(
          "TRACE %0d store rsp tid %0d sq %0d exc %0d", cyc, srsp.tid, srsp.sq_idx, srsp.exc_valid
      );
    if (trace && complete[1].valid)
      $display(
          "TRACE %0d store complete tid %0d robid %0d", cyc - 1, complete[1].tid, complete[1].robid
      );
    st_rsp_valid <= srsp_valid;
    st_rsp       <= srsp;

    // FP results at the fixed latency, squashed or not
    for (int p = 0; p < 2; p++) begin
      fp_rsp_t r;
      bit      v;
      r = '0;
      v = 1'b0;
      foreach (live[i]) begin
        tb_uop u;
        u = live[i];
        if ((u.port == int'(PORT_FP0) + p) && (u.port_cyc != NEVER) &&
            (u.port_cyc + u.lat == cyc)) begin
          v = 1'b1;
          r.data = u.data;
          r.fflags = u.fflags;
          if (!u.killed || (u.kill_cyc > cyc)) begin
            push_wb(cyc + 1,
                    (p == 0) ? TR_FP0 : ((u.iss.pdst.rclass == RC_INT) ? TR_FP1_INT : TR_FP1), u,
                    u.data, 1'b1, p == 0 ? 2 : 3, 1 + p, 1'b0, EXC_INSN_MISALIGNED, '0);
            cnt_fp_done++;
          end else begin
            cnt_fp_killed++;
          end
        end
      end
      fp_rsp_valid[p] <= v;
      fp_rsp[p]       <= r;
    end

    // Memory-order violation
    viol_expect = 1'b0;
    viol_robid  = '0;
    viol_tid    = '0;
    ld_viol_valid <= 1'b0;
    if (chance(4)) begin
      load_viol_t v;
      v.tid    = tid_t'(urand(NUM_THREADS));
      v.lq_idx = lq_idx_t'(urand(LQ_PER_THREAD));
      viol_expect = lq_known[v.tid][v.lq_idx];
      viol_robid  = lq_robid[v.tid][v.lq_idx];
      viol_tid    = v.tid;
      ld_viol_valid <= 1'b1;
      ld_viol       <= v;
      if (trace)
        $display(
            "TRACE %0d viol tid %0d lq %0d expect %0d robid %0d",
            cyc,
            v.tid,
            v.lq_idx,
            viol_expect,
            viol_robid
        );
    end

    #1;

    // -------------------------------------------------------------------------
    // Checks
    // -------------------------------------------------------------------------
    check_ds();
    check_rr();
    check_ex();
    check_ports();
    check_results(lrsp_valid, lrsp, lrsp_uop, srsp_valid, srsp, srsp_uop);

    if (refetch.valid != prev_viol_expect) begin
      fail($sformatf("refetch valid %0d, expected %0d", refetch.valid, prev_viol_expect));
    end else if (refetch.valid) begin
      cnt_refetch++;
      if ((refetch.robid != prev_viol_robid) || (refetch.tid != prev_viol_tid)) begin
        fail("refetch names the wrong load");
      end
    end
    prev_viol_expect = viol_expect;
    prev_viol_robid  = viol_robid;
    prev_viol_tid    = viol_tid;

    // -------------------------------------------------------------------------
    // End-of-cycle model updates
    // -------------------------------------------------------------------------
    begin
      wakeup_t wl[$];
      pr_t     dl[$];
      for (int w = 0; w < NUM_WAKE; w++) wl.push_back(wakeup[w]);
      for (int w = 0; w < NUM_LATE_WAKE; w++) wl.push_back(late_wakeup[w]);
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        pr_t d;
        d = ds_uop[k].pdst;
        d.valid = ds_uop[k].valid && ds_uop[k].pdst.valid;
        dl.push_back(d);
      end
      sb.update(wl, dl, ld_clear, ld_cancel);
    end

    retire_finished();

    for (int p = 0; p < NUM_PORTS; p++) begin
      ex_now[p] = ex_next[p];
      ex_next[p] = null;
      port_now[p] = port_next[p];
      port_next[p] = null;
      cur_rr[p] = next_rr[p];
    end
  endtask

  function automatic void push_wb(longint at, int trace_idx, tb_uop u, xlen_t data, bit complete,
                                  int cmp_idx, int wake_idx, bit exc, exc_cause_e cause,
                                  xlen_t tval);
    exp_cmp_t c;
    if (u.iss.pdst.valid) begin
      exp_wr_t w;
      w.cycle = at;
      w.idx   = trace_idx;
      w.preg  = u.iss.pdst.preg;
      w.data  = data;
      exp_wr.push_back(w);
      if (wake_idx >= 0) begin
        exp_wake_t k;
        k.cycle       = at;
        k.idx         = wake_idx;
        k.wake        = '0;
        k.wake.valid  = 1'b1;
        k.wake.rclass = u.iss.pdst.rclass;
        k.wake.preg   = u.iss.pdst.preg;
        exp_wake.push_back(k);
      end
    end
    if (complete) begin
      c.cycle         = at;
      c.idx           = cmp_idx;
      c.cmp           = '0;
      c.cmp.valid     = 1'b1;
      c.cmp.tid       = u.iss.tid;
      c.cmp.robid     = u.iss.robid;
      c.cmp.exc_valid = exc;
      c.cmp.exc_cause = cause;
      c.cmp.tval      = tval;
      c.cmp.fflags    = (cmp_idx >= 2) ? u.fflags : '0;
      exp_cmp.push_back(c);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Check: scoreboard at DS
  // ---------------------------------------------------------------------------
  task automatic check_ds();
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      pr_t s[3];
      s[0] = ds_uop[k].psrc1;
      s[1] = ds_uop[k].psrc2;
      s[2] = ds_uop[k].psrc3;
      for (int j = 0; j < 3; j++) begin
        src_rdy_t e;
        e = sb.read(s[j], ds_uop[k].src_in_group[j], ld_clear, ld_cancel);
        checks++;
        if (ds_rdy[k][j] !== e) begin
          fail($sformatf(
               "ds_rdy[%0d][%0d] preg %0d class %0d: got ready %0d vec %02h, expected %0d %02h",
               k,
               j,
               s[j].preg,
               s[j].rclass,
               ds_rdy[k][j].ready,
               ds_rdy[k][j].ldvec,
               e.ready,
               e.ldvec
               ));
        end
        if (s[j].valid) begin
          foreach (wakeup[w]) begin
            if (wakeup[w].valid && (wakeup[w].preg == s[j].preg) &&
                (wakeup[w].rclass == s[j].rclass))
              cnt_ds_race++;
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Check: RR arbitration
  // ---------------------------------------------------------------------------
  function automatic bit byp_hit(pr_t s);
    for (int w = 0; w < NUM_WAKE; w++) begin
      if (wake_hist.exists(
              cyc - 2
          ) && wake_hist[cyc-2][w].valid && (wake_hist[cyc-2][w].rclass == s.rclass) &&
              (wake_hist[cyc-2][w].preg == s.preg)) begin
        cnt_byp1++;
        return 1'b1;
      end
    end
    for (int j = 0; j < NUM_WB_TRACE; j++) begin
      if (wb_trace[j].valid && (wb_trace[j].preg == s.preg) &&
          ((j < NUM_INT_WR) == (s.rclass == RC_INT))) begin
        cnt_byp2++;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Every part in RR reached it with its read ports, so it moves on to EX
  task automatic check_rr();
    for (int p = 0; p < NUM_PORTS; p++) begin
      tb_uop u;
      pr_t   s [3];
      u = cur_rr[p];
      if (u == null) continue;

      // Count the bypass matches of the sources read
      s[0] = u.iss.psrc1;
      s[1] = u.iss.psrc2;
      s[2] = u.iss.psrc3;
      for (int j = 0; j < 3; j++) begin
        if (!s[j].valid || ((p < int'(PORT_FP0)) && (j == 2))) continue;
        if ((p == int'(PORT_STORE)) && ((j == 1) != u.iss.store_data)) continue;
        void'(byp_hit(s[j]));
      end
      if (u.killed && (u.kill_cyc <= cyc)) continue;
      ex_next[p] = u;
      if (p == int'(PORT_LOAD)) resp_busy[u.sel+7] = 1'b1;
      if (p >= NUM_ALU) time_result(u);
    end
  endtask

  // A granted uop fixes the timing of its result
  function automatic void time_result(tb_uop u);
    bit hit;
    if (u.dst_key < 0) return;
    hit = (u.outcome == OUT_HIT);
    if (u.port >= int'(PORT_FP0)) begin
      vm.set_owner(u.dst_key, u.id, u.sel + 4 + u.lat, u.sel + 5 + u.lat, u.sel + 5 + u.lat, u.data,
                   1'b1);
    end else if (u.amo) begin
      vm.set_owner(u.dst_key, u.id, hit ? u.sel + 8 : NEVER, hit ? u.sel + 9 : NEVER,
                   hit ? u.sel + 9 : NEVER, u.data, hit);
    end else if (hit) begin
      vm.set_owner(u.dst_key, u.id, u.sel + 8, u.sel + 8, u.sel + 8, load_value(
                   u.iss.pdst.rclass, u.iss.size, u.data), 1'b1);
    end else if (u.outcome != OUT_MISS) begin
      vm.set_owner(u.dst_key, u.id, u.sel + 8, NEVER, NEVER, load_value(
                   u.iss.pdst.rclass, u.iss.size, u.data), 1'b1);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Check: ALU operands in EX
  // ---------------------------------------------------------------------------
  function automatic bit opnd_ok(pr_t s, xlen_t got, longint ex_cycle, string what,
                                 output string msg);
    xlen_t e;
    msg = "";
    if (!s.valid) begin
      if (got !== '0) begin
        msg = $sformatf("%s: no source, got %h", what, got);
        return 1'b0;
      end
      return 1'b1;
    end
    if (!vm.expect_value(reg_key(s.rclass, int'(s.preg)), ex_cycle, e)) return 1'b1;
    cnt_checked_opnd++;
    if (got !== e) begin
      msg = $sformatf("%s: preg %0d class %0d got %h, expected %h", what, s.preg, s.rclass, got, e);
      foreach (vm.vers[reg_key(
          s.rclass, int'(s.preg)
      )][i]) begin
        version_t v;
        v = vm.vers[reg_key(s.rclass, int'(s.preg))][i];
        msg = {
          msg,
          $sformatf(
              "\n  version owner %0d wb %0d rdy %0d conf %0d known %0d val %h",
              v.owner,
              v.wb,
              v.rdy,
              v.rdy_conf,
              v.known,
              v.val
          )
        };
      end
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_ex();
    for (int k = 0; k < NUM_ALU; k++) begin
      tb_uop u;
      string msg;
      u = ex_now[k];
      checks++;
      if (ex_uop[k].valid !== (u != null)) begin
        fail($sformatf("ex_uop[%0d] valid %0d, expected %0d", k, ex_uop[k].valid, u != null));
        continue;
      end
      if (u == null) continue;
      if ((ex_uop[k].robid != u.iss.robid) || (ex_uop[k].tid != u.iss.tid) ||
          (ex_uop[k].pdst != u.iss.pdst)) begin
        fail($sformatf("ex_uop[%0d] carries the wrong uop", k));
      end
      if (ex_opnd[k].c !== {{32{u.iss.imm[31]}}, u.iss.imm}) fail("operand c is not the immediate");
      if (trace)
        $display(
            "TRACE %0d EX%0d uop %0d sel %0d src1 %0d/%0d ldvec %02h",
            cyc,
            k,
            u.id,
            u.sel,
            u.iss.psrc1.valid,
            u.iss.psrc1.preg,
            u.iss.ldvec
        );
      if (u.killed && (u.kill_cyc <= cyc)) continue;
      if (!opnd_ok(u.iss.psrc1, ex_opnd[k].a, cyc, $sformatf("ALU%0d a", k), msg)) fail(msg);
      if (!opnd_ok(u.iss.psrc2, ex_opnd[k].b, cyc, $sformatf("ALU%0d b", k), msg)) fail(msg);
    end

    // Memory and FP uops go to their port unless killed in EX
    for (int p = NUM_ALU; p < NUM_PORTS; p++) begin
      tb_uop u;
      u = ex_now[p];
      if (u == null) continue;
      if (u.killed && (u.kill_cyc <= cyc)) continue;
      port_next[p] = u;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Check: load, store and FP port requests
  // ---------------------------------------------------------------------------
  task automatic check_ports();
    tb_uop u;
    string msg;

    u = port_now[PORT_LOAD];
    checks++;
    if (ld_valid !== (u != null)) begin
      fail($sformatf("ld_valid %0d, expected %0d", ld_valid, u != null));
    end else if (u != null) begin
      cnt_loads++;
      u.port_cyc = cyc;
      if (trace)
        $display(
            "TRACE %0d load port tid %0d lq %0d robid %0d pdst %0d/%0d/%0d outcome %0d killed %0d@%0d",
            cyc,
            u.iss.tid,
            u.iss.lq_idx,
            u.iss.robid,
            u.iss.pdst.valid,
            u.iss.pdst.rclass,
            u.iss.pdst.preg,
            u.outcome,
            u.killed,
            u.kill_cyc
        );
      if ((ld_req.tid != u.iss.tid) || (ld_req.robid != u.iss.robid) ||
          (ld_req.lq_idx != u.iss.lq_idx) || (ld_req.sq_idx != u.iss.sq_idx - 1'b1) ||
          (ld_req.sq_any != u.iss.sq_any) || (ld_req.imm != u.iss.imm) ||
          (ld_req.size != u.iss.size) || (ld_req.usign != u.iss.usign) ||
          (ld_req.amo != u.amo) || (ld_req.pdst != u.iss.pdst)) begin
        fail("load request fields differ");
      end
      if (!opnd_ok(u.iss.psrc1, ld_req.base, cyc - 1, "load base", msg)) fail(msg);
      if (u.amo && !opnd_ok(u.iss.psrc2, ld_req.amo_operand, cyc - 1, "AMO operand", msg))
        fail(msg);
      // The LSU entry of a squashed load is gone, the request still went out
      lq_known[u.iss.tid][u.iss.lq_idx] = !(u.killed && (u.kill_cyc <= cyc));
      lq_robid[u.iss.tid][u.iss.lq_idx] = u.iss.robid;
      if ((u.outcome == OUT_MISS) && !u.killed) fills.push_back(u);
    end

    u = port_now[PORT_STORE];
    checks++;
    if (st_valid !== (u != null)) begin
      fail($sformatf("st_valid %0d, expected %0d", st_valid, u != null));
    end else if (u != null) begin
      u.port_cyc = cyc;
      if (trace)
        $display(
            "TRACE %0d store port tid %0d robid %0d sq %0d data %0d killed %0d@%0d",
            cyc,
            u.iss.tid,
            u.iss.robid,
            u.iss.sq_idx,
            u.iss.store_data,
            u.killed,
            u.kill_cyc
        );
      if ((st_req.tid != u.iss.tid) || (st_req.robid != u.iss.robid) ||
          (st_req.sq_idx != u.iss.sq_idx) || (st_req.data_part != u.iss.store_data)) begin
        fail("store request fields differ");
      end
      if (u.iss.store_data) begin
        if (!opnd_ok(u.iss.psrc2, st_req.data, cyc - 1, "store data", msg)) fail(msg);
        if (!u.killed) begin
          u.st.data_done = 1'b1;
          u.st.data_cyc  = cyc;
        end
      end else begin
        if (st_req.imm != u.iss.imm) fail("store immediate differs");
        if (!opnd_ok(u.iss.psrc1, st_req.base, cyc - 1, "store base", msg)) fail(msg);
      end
    end

    for (int p = 0; p < 2; p++) begin
      bit v;
      u = port_now[int'(PORT_FP0)+p];
      v = HAS_FP ? fp_valid[p] : 1'b0;
      checks++;
      if (v !== (u != null)) begin
        fail($sformatf("fp_valid[%0d] %0d, expected %0d", p, v, u != null));
      end else if (u != null) begin
        u.port_cyc = cyc;
        if (u.iss.rm == 3'd7) cnt_frm_dyn++;
        if ((fp_req[p].tid != u.iss.tid) || (fp_req[p].robid != u.iss.robid) ||
            (fp_req[p].op != fp_op_e'(u.iss.op)) || (fp_req[p].dbl != u.iss.word) ||
            (fp_req[p].rm != fp_rm(
                u.iss.rm, fp_csr_prev[u.iss.tid].frm
            )) || (fp_req[p].pdst != u.iss.pdst) || (fp_req[p].word != (u.iss.size == MEM_W))) begin
          fail($sformatf("FP%0d request fields differ", p));
        end
        if (!opnd_ok(u.iss.psrc1, fp_req[p].a, cyc - 1, "FP a", msg)) fail(msg);
        if (!opnd_ok(u.iss.psrc2, fp_req[p].b, cyc - 1, "FP b", msg)) fail(msg);
        if (!opnd_ok(u.iss.psrc3, fp_req[p].c, cyc - 1, "FP c", msg)) fail(msg);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Check: writes, completions and late wakeups
  // ---------------------------------------------------------------------------
  task automatic check_results(bit lrsp_valid, load_rsp_t lrsp, tb_uop lu, bit srsp_valid,
                               store_rsp_t srsp, tb_uop su);
    wb_t       exp_trace   [ NUM_WB_TRACE];
    complete_t exp_complete[      NUM_REQ];
    wakeup_t   exp_late    [NUM_LATE_WAKE];

    foreach (exp_trace[j]) exp_trace[j] = '0;
    foreach (exp_complete[j]) exp_complete[j] = '0;
    foreach (exp_late[j]) exp_late[j] = '0;
    for (int k = 0; k < NUM_ALU; k++) exp_trace[k] = exu_wb[k];

    for (int i = exp_wr.size() - 1; i >= 0; i--) begin
      if (exp_wr[i].cycle == cyc) begin
        exp_trace[exp_wr[i].idx].valid  = 1'b1;
        exp_trace[exp_wr[i].idx].rclass = (exp_wr[i].idx < NUM_INT_WR) ? RC_INT : RC_FP;
        exp_trace[exp_wr[i].idx].preg   = exp_wr[i].preg;
        exp_trace[exp_wr[i].idx].data   = exp_wr[i].data;
        exp_wr.delete(i);
      end
    end
    for (int i = exp_cmp.size() - 1; i >= 0; i--) begin
      if (exp_cmp[i].cycle == cyc) begin
        exp_complete[exp_cmp[i].idx] = exp_cmp[i].cmp;
        exp_cmp.delete(i);
      end
    end
    for (int i = exp_wake.size() - 1; i >= 0; i--) begin
      if (exp_wake[i].cycle == cyc) begin
        exp_late[exp_wake[i].idx] = exp_wake[i].wake;
        exp_wake.delete(i);
      end
    end

    for (int j = 0; j < NUM_WB_TRACE; j++) begin
      checks++;
      if (wb_trace[j].valid !== exp_trace[j].valid) begin
        fail($sformatf(
             "wb_trace[%0d] valid %0d, expected %0d", j, wb_trace[j].valid, exp_trace[j].valid));
      end else if (exp_trace[j].valid &&
                   ((wb_trace[j].preg != exp_trace[j].preg) ||
                    (wb_trace[j].data !== exp_trace[j].data) ||
                    (wb_trace[j].rclass != exp_trace[j].rclass))) begin
        fail($sformatf(
             "wb_trace[%0d] writes preg %0d = %h, expected preg %0d = %h",
             j,
             wb_trace[j].preg,
             wb_trace[j].data,
             exp_trace[j].preg,
             exp_trace[j].data
             ));
      end
    end

    for (int j = 0; j < NUM_LATE_WAKE; j++) begin
      checks++;
      if ((late_wakeup[j].valid !== exp_late[j].valid) ||
          (exp_late[j].valid && (late_wakeup[j] !== exp_late[j]))) begin
        fail($sformatf(
             "late_wakeup[%0d] valid %0d preg %0d, expected %0d preg %0d",
             j,
             late_wakeup[j].valid,
             late_wakeup[j].preg,
             exp_late[j].valid,
             exp_late[j].preg
             ));
      end
    end

    for (int j = 0; j < NUM_REQ; j++) begin
      if (j == 1) continue;
      checks++;
      if (complete[j].valid !== exp_complete[j].valid) begin
        fail($sformatf(
             "complete[%0d] valid %0d, expected %0d", j, complete[j].valid, exp_complete[j].valid));
      end else if (exp_complete[j].valid && (complete[j] !== exp_complete[j])) begin
        fail($sformatf(
             "complete[%0d] robid %0d, expected %0d", j, complete[j].robid, exp_complete[j].robid));
      end
    end
    check_store_complete();

    // Load response taken in this cycle is written back in the next one
    if (lrsp_valid && (lu != null) && (!lu.killed || (lu.kill_cyc > cyc))) begin
      bit exc;
      exc = lrsp.exc_valid;
      if ((lrsp.kind != LD_MISS) || exc) begin
        push_wb(cyc + 1, (lu.iss.pdst.rclass == RC_FP) ? TR_LOAD_FP : TR_LOAD_INT, lu, load_value(
                lu.iss.pdst.rclass, lu.iss.size, lrsp.data), 1'b1, 0,
                (lu.amo || (lrsp.kind == LD_FILL)) ? 0 : -1, exc, lrsp.exc_cause, lrsp.tval);
        lu.finished = 1'b1;
        if (lrsp.kind == LD_FILL) begin
          cnt_fills++;
          if (lu.dst_key >= 0)
            vm.set_owner(lu.dst_key, lu.id, cyc + 1, cyc + 2, cyc + 2, load_value(
                         lu.iss.pdst.rclass, lu.iss.size, lu.data), 1'b1);
        end
      end
    end

    // Store address response taken in this cycle
    if (srsp_valid && (su != null) && (!su.killed || (su.kill_cyc > cyc))) begin
      su.st.addr_done = 1'b1;
      su.st.addr_cyc  = cyc;
      su.st.exc       = srsp.exc_valid;
      su.st.cause     = srsp.exc_cause;
      su.st.tval      = srsp.tval;
    end
  endtask

  // A store completes once, after both parts or at an address exception
  task automatic check_store_complete();
    bit matched;
    matched = 1'b0;
    foreach (stores[i]) begin
      tb_store s;
      bit      can;
      longint  due;
      s   = stores[i];
      can = s.addr_done && (s.addr_cyc < cyc) && (s.exc || (s.data_done && (s.data_cyc < cyc)));
      if (complete[1].valid && !matched && (complete[1].tid == s.tid) &&
          (complete[1].robid == s.robid) && !s.completed) begin
        matched = 1'b1;
        if (!can) fail($sformatf("store robid %0d completed early", s.robid));
        if (complete[1].exc_valid != s.exc) fail("store completion exception differs");
        if (s.exc && ((complete[1].tval !== s.tval) || (complete[1].exc_cause != s.cause))) begin
          fail("store exception fields differ");
        end
        s.completed = 1'b1;
        if (s.exc) trap_at[s.tid] = cyc + 2;
      end
      if (can && !s.completed) begin
        due = (s.exc || (s.data_cyc <= s.addr_cyc)) ? s.addr_cyc + 1 :
              ((s.addr_cyc > s.data_cyc ? s.addr_cyc : s.data_cyc) + 8);
        if (cyc > due) begin
          fail($sformatf("store robid %0d not completed by cycle %0d", s.robid, due));
          s.completed = 1'b1;
        end
      end
    end
    // A completion registered before this cycle's squash still goes out
    foreach (squashed_stores[i]) begin
      tb_store s;
      s = squashed_stores[i];
      if (complete[1].valid && !matched && (complete[1].tid == s.tid) &&
          (complete[1].robid == s.robid) && !s.completed && s.addr_done &&
          (s.addr_cyc < cyc) && (s.exc || (s.data_done && (s.data_cyc < cyc)))) begin
        matched = 1'b1;
      end
    end
    squashed_stores.delete();
    if (complete[1].valid && !matched) begin
      fail($sformatf(
           "unexpected store completion tid %0d robid %0d", complete[1].tid, complete[1].robid));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Retire bench records and return registers
  // ---------------------------------------------------------------------------
  function automatic void retire_finished();
    for (int i = live.size() - 1; i >= 0; i--) begin
      tb_uop  u;
      bit     done;
      longint free_at;
      u       = live[i];
      done    = 1'b0;
      free_at = cyc + 2;
      // A squashed FP uop still gets its result from the pipe
      if (u.killed && (u.kill_cyc + 12 < cyc) &&
          ((u.port < int'(PORT_FP0)) || (u.port_cyc == NEVER) || (u.port_cyc + u.lat + 2 < cyc))) begin
        done = 1'b1;
        if (u.dst_key >= 0) vm.set_owner(u.dst_key, u.id, NEVER, NEVER, NEVER, '0, 1'b0);
      end else if (!u.killed) begin
        if ((u.port < NUM_ALU) && (u.wb_cyc + 2 < cyc)) done = 1'b1;
        if ((u.port == int'(PORT_LOAD)) && u.finished && (u.port_cyc + 6 < cyc)) done = 1'b1;
        if ((u.port == int'(PORT_STORE)) && (u.port_cyc != NEVER) && (u.port_cyc + 6 < cyc)) begin
          done = 1'b1;
        end
        if ((u.port >= int'(PORT_FP0)) && (u.port_cyc != NEVER) && (u.port_cyc + u.lat + 3 < cyc)) begin
          done = 1'b1;
        end
      end
      if (!done) continue;
      if (u.killed && (u.dst_key >= 0))
        vm.set_owner(u.dst_key, u.id, NEVER, NEVER, NEVER, '0, 1'b0);
      if (u.dst_key >= 0) release_reg(u.dst_key, free_at);
      if (u.port == int'(PORT_LOAD)) lq_busy[u.iss.tid][u.iss.lq_idx] = 1'b0;
      if ((u.port < NUM_ALU) && (u.port == 2)) alu2_wb_busy.delete(u.wb_cyc);
      live.delete(i);
    end

    // Stores finish when completed and both parts have left the port
    for (int j = stores.size() - 1; j >= 0; j--) begin
      tb_store s;
      s = stores[j];
      if (s.completed && !s.exc && s.addr_issued && s.data_issued && s.data_done) begin
        sq_busy[s.tid][s.sq_idx] = 1'b0;
        stores.delete(j);
      end
    end

    for (int i = returns.size() - 1; i >= 0; i--) begin
      if (returns[i].at <= cyc) begin
        if (returns[i].key >= 1024) free_fp.push_back(returns[i].key - 1024);
        else free_int.push_back(returns[i].key);
        returns.delete(i);
      end
    end
    foreach (fp1_res_busy[k]) if (k < cyc - 2) fp1_res_busy.delete(k);
  endfunction

  // ---------------------------------------------------------------------------
  // Directed checks on the scoreboard races
  // ---------------------------------------------------------------------------
  // Drive one cycle of scoreboard inputs only and return ds_rdy of slot 0
  task automatic sb_cycle(wakeup_t w0, wakeup_t late_free, ldvec_t clear, ldvec_t cancel,
                          pr_t ds_src, pr_t ds_dst, output src_rdy_t got);
    rn_uop_t d;
    cyc++;
    d = '0;
    d.valid = 1'b1;
    d.psrc1 = ds_src;
    d.pdst = ds_dst;
    ds_uop        <= '0;
    ds_uop[0]     <= d;
    wakeup        <= '0;
    wakeup[0]     <= w0;
    ld_clear      <= clear;
    ld_cancel     <= cancel;
    squash        <= no_squash();
    iss           <= '0;
    exu_wb        <= '0;
    ld_rsp_valid  <= 1'b0;
    st_rsp_valid  <= 1'b0;
    fp_rsp_valid  <= '0;
    ld_viol_valid <= 1'b0;
    #1;
    got = ds_rdy[0][0];
    check_ds();
    begin
      wakeup_t wl[$];
      pr_t     dl[$];
      wl.push_back(w0);
      for (int w = 0; w < NUM_LATE_WAKE; w++) wl.push_back(late_wakeup[w]);
      dl.push_back(ds_dst);
      sb.update(wl, dl, clear, cancel);
    end
  endtask

  task automatic directed_scoreboard();
    pr_t      r;
    pr_t      none;
    wakeup_t  w;
    wakeup_t  nw;
    src_rdy_t got;
    ldvec_t   bit5;

    phase = "scoreboard races";
    $display("INFO directed scoreboard races (same-cycle wakeup, clear, cancel, DS)");
    none = '0;
    nw = '0;
    bit5 = ldvec_t'(1) << 5;
    r = '0;
    r.valid = 1'b1;
    r.rclass = RC_INT;
    r.preg = preg_t'(SB_BASE_INT + 20);
    w = '0;
    w.valid = 1'b1;
    w.rclass = RC_INT;
    w.preg = r.preg;

    // DS clears, a speculative wakeup sets the slot bit
    @(negedge clk);
    sb_cycle(nw, nw, '0, '0, none, r, got);
    @(negedge clk);
    sb_cycle(nw, nw, '0, '0, r, none, got);
    if (got.ready) fail("destination cleared at DS still reads ready");
    w.ldvec = bit5;
    @(negedge clk);
    sb_cycle(w, nw, '0, '0, r, none, got);
    if (got.ready) fail("same-cycle wakeup must not show in ds_rdy");
    @(negedge clk);
    sb_cycle(nw, nw, '0, '0, r, none, got);
    if (!got.ready || (got.ldvec != bit5)) fail("speculative wakeup not recorded with its slot");

    // Clear in the DS cycle drops the bit from the read
    @(negedge clk);
    sb_cycle(nw, nw, bit5, '0, r, none, got);
    if (!got.ready || (got.ldvec != '0)) fail("clear of the cycle not applied to ds_rdy");

    // Wakeup carrying a bit cancelled in the same cycle leaves the entry not ready
    @(negedge clk);
    sb_cycle(nw, nw, '0, '0, none, r, got);
    @(negedge clk);
    sb_cycle(w, nw, '0, bit5, r, none, got);
    @(negedge clk);
    sb_cycle(nw, nw, '0, '0, r, none, got);
    if (got.ready) fail("wakeup with a cancelled slot left the register ready");

    // Cancel in the DS cycle reads not ready
    @(negedge clk);
    sb_cycle(w, nw, '0, '0, none, none, got);
    @(negedge clk);
    sb_cycle(nw, nw, '0, bit5, r, none, got);
    if (got.ready) fail("cancel of the cycle not applied to ds_rdy");
    @(negedge clk);
    sb_cycle(nw, nw, '0, '0, r, none, got);
    if (got.ready) fail("cancelled entry still ready");

    // Wakeup and clear of its bit in one cycle record an empty vector
    @(negedge clk);
    sb_cycle(w, nw, bit5, '0, none, none, got);
    @(negedge clk);
    sb_cycle(nw, nw, '0, '0, r, none, got);
    if (!got.ready || (got.ldvec != '0)) fail("wakeup and clear in one cycle kept the bit");

    // DS destination and wakeup of the same register: DS wins
    @(negedge clk);
    sb_cycle(w, nw, '0, '0, none, r, got);
    @(negedge clk);
    sb_cycle(nw, nw, '0, '0, r, none, got);
    if (got.ready) fail("DS destination did not win over a same-cycle wakeup");

    // Group-internal source reads not ready, invalid source ready
    @(negedge clk);
    sb_cycle(nw, nw, '0, '0, none, none, got);
    if (!got.ready) fail("invalid source not ready");
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic
  // ---------------------------------------------------------------------------
  // Register data survives the reset, so known values stay known. Everything in
  // flight is dropped by the bench and must leave no trace in the unit.
  task automatic reset_mid_traffic();
    phase = "reset in traffic";
    $display("INFO cycle %0d: reset asserted with traffic in flight", cyc);
    @(negedge clk);
    rst_n = 1'b0;
    ds_uop        <= '0;
    wakeup        <= '0;
    ld_clear      <= '0;
    ld_cancel     <= '0;
    squash        <= '0;
    iss           <= '0;
    exu_wb        <= '0;
    ld_rsp_valid  <= 1'b0;
    ld_viol_valid <= 1'b0;
    st_rsp_valid  <= 1'b0;
    fp_rsp_valid  <= '0;
    for (int i = 0; i < 3; i++) begin
      #1;
      checks++;
      if (ld_valid || st_valid || (fp_valid != '0) || refetch.valid) begin
        fail("port valid during reset");
      end
      foreach (complete[j]) if (complete[j].valid) fail("completion during reset");
      foreach (late_wakeup[j]) if (late_wakeup[j].valid) fail("late wakeup during reset");
      foreach (wb_trace[j]) if (wb_trace[j].valid) fail("register write during reset");
      foreach (ex_uop[j]) if (ex_uop[j].valid) fail("EX uop during reset");
      @(negedge clk);
      cyc++;
    end

    // Drop the bench's in-flight work
    foreach (live[i]) kill_uop(live[i], cyc);
    vm.drop_after(cyc - 3);
    live.delete();
    stores.delete();
    squashed_stores.delete();
    fills.delete();
    returns.delete();
    exp_wr.delete();
    exp_cmp.delete();
    exp_wake.delete();
    alu2_wb_busy.delete();
    fp1_res_busy.delete();
    resp_busy.delete();
    fpdiv_free_at = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      retry[p].delete();
      cur_rr[p]    = null;
      next_rr[p]   = null;
      ex_now[p]    = null;
      ex_next[p]   = null;
      port_now[p]  = null;
      port_next[p] = null;
    end
    foreach (slot_owner[i]) slot_owner[i] = -1;
    foreach (trap_at[t]) trap_at[t] = 0;
    foreach (lq_busy[t, e]) lq_busy[t][e] = 1'b0;
    foreach (sq_busy[t, e]) sq_busy[t][e] = 1'b0;
    foreach (lq_known[t, e]) lq_known[t][e] = 1'b0;
    prev_viol_expect = 1'b0;
    free_int.delete();
    free_fp.delete();
    for (int r = 1; r < SB_BASE_INT; r++) free_int.push_back(r);
    for (int r = 0; r < SB_BASE_FP; r++) if (HAS_FP) free_fp.push_back(r);
    sb = new();
    arb = new();
    rst_n = 1'b1;
    $display("INFO cycle %0d: reset released, scoreboard read in the first cycle", cyc);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("INFO rks_prf testbench, %0d threads, %0d integer and %0d FP registers, seed %0d",
             NUM_THREADS, NUM_PREG_INT, NUM_PREG_FP, seed);

    sb            = new();
    arb           = new();
    vm            = new();
    errors        = 0;
    checks        = 0;
    next_id       = 0;
    cyc           = 0;
    phase         = "reset";
    fpdiv_free_at = 0;
    for (int r = 1; r < SB_BASE_INT; r++) free_int.push_back(r);
    for (int r = 0; r < SB_BASE_FP; r++) if (HAS_FP) free_fp.push_back(r);
    foreach (slot_owner[s]) slot_owner[s] = -1;
    foreach (trap_at[t]) trap_at[t] = 0;
    foreach (rob_next[t]) rob_next[t] = 0;
    foreach (fp_csr[t]) fp_csr[t] = '{off: 1'b0, frm: 3'(t)};
    fp_csr_prev = fp_csr;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cur_rr[p] = null;
      ex_now[p] = null;
      ex_next[p] = null;
      port_now[p] = null;
      port_next[p] = null;
    end

    rst_n         = 1'b0;
    squash        = '0;
    ds_uop        = '0;
    wakeup        = '0;
    ld_clear      = '0;
    ld_cancel     = '0;
    iss           = '0;
    exu_wb        = '0;
    ld_rsp_valid  = 1'b0;
    ld_rsp        = '0;
    ld_viol_valid = 1'b0;
    ld_viol       = '0;
    st_rsp_valid  = 1'b0;
    st_rsp        = '0;
    fp_rsp_valid  = '0;
    fp_rsp        = '0;
    repeat (4) @(negedge clk);
    #1;
    if (ld_valid || st_valid || (fp_valid != '0) || refetch.valid) fail("valid output in reset");
    rst_n = 1'b1;

    directed_scoreboard();

    phase = "random traffic";
    $display("INFO random traffic: ALU, load, store and FP ports with squashes and replays");
    for (int i = 0; i < RUN_CYCLES; i++) begin
      bit hog;
      bit fp_heavy;
      hog      = ((i % 1000) >= 300) && ((i % 1000) < 340);
      fp_heavy = ((i % 1000) >= 600) && ((i % 1000) < 700);
      if ((i % 1000) == 300) $display("INFO cycle %0d: ALU uops hold every integer read port", cyc);
      if ((i % 1000) == 600) $display("INFO cycle %0d: FP read ports oversubscribed", cyc);
      @(negedge clk);
      step(1'b1, hog, fp_heavy, 1'b1);
      if ((i % 2000) == 1999) begin
        $display("INFO cycle %0d: %0d checks, %0d loads, %0d fills, %0d stores, %0d FP results",
                 cyc, checks, cnt_loads, cnt_fills, cnt_stores, cnt_fp_done);
      end
    end

    reset_mid_traffic();

    phase = "traffic after reset";
    for (int i = 0; i < 1500; i++) begin
      @(negedge clk);
      step(1'b1, 1'b0, 1'b0, 1'b1);
    end

    // Drain
    phase = "drain";
    for (int i = 0; i < 60; i++) begin
      @(negedge clk);
      step(1'b0, 1'b0, 1'b0, 1'b0);
    end

    $display("INFO %0d operands checked, level-1 matches %0d, level-2 matches %0d",
             cnt_checked_opnd, cnt_byp1, cnt_byp2);
    $display(
        "INFO %0d parts passed over, at most %0d in a row (bound %0d), %0d waiting parts selected",
        cnt_refused, max_refusals, RR_REFUSE_MAX, cnt_retry_grants);
    $display("INFO %0d ALU selects skipped for a lent port, %0d FP requests with the dynamic mode",
             cnt_throttle, cnt_frm_dyn);
    $display("INFO %0d ALU read ports left idle by a source sure to come from the bypass",
             cnt_stolen);
    $display(
        "INFO %0d squashes, %0d cancel cycles, %0d FP results dropped, %0d refetches, %0d DS races",
        cnt_squash, cnt_cancel, cnt_fp_killed, cnt_refetch, cnt_ds_race);
    if (max_refusals > RR_REFUSE_MAX) fail("read-port wait exceeds its bound");
    if (cnt_fills == 0 || (HAS_FP && (cnt_fp_killed == 0)) || cnt_refused == 0 || cnt_byp1 == 0 ||
        cnt_byp2 == 0 || cnt_refetch == 0 || cnt_stolen == 0 || cnt_retry_grants == 0 ||
        (HAS_FP && (cnt_frm_dyn == 0))) begin
      fail("a planned case did not occur");
    end
    foreach (stores[i]) begin
      if (stores[i].addr_done && stores[i].data_done && !stores[i].completed && !stores[i].exc) begin
        fail($sformatf("store robid %0d never completed", stores[i].robid));
      end
    end
    if (errors == 0) $display("PASS");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("ERROR watchdog expired at cycle %0d", cyc);
    $finish;
  end

endmodule
