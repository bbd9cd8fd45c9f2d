// Rakvere-SMT top-level testbench

`include "rks_defines.svh"

module tb_top;
  import rks_pkg::*;

  // ---------------------------------------------------------------------------
  // Models in C
  // ---------------------------------------------------------------------------
  import "DPI-C" function void tb_defaults();
  import "DPI-C" function void tb_config(input string key, input longint value);
  import "DPI-C" function void tb_program(input int tid, input string path);
  import "DPI-C" function int tb_reset();
  import "DPI-C" function void tb_credit(input int tid, input int count);
  import "DPI-C" function void tb_redirect(input int tid, input int valid, input longint pc,
                                           input int cause);
  import "DPI-C" function void tb_writeback(input int port, input int valid, input int rclass,
                                            input int preg, input longint data);
  import "DPI-C" function void tb_commit(input int valid, input int tid, input int robid,
                                         input longint pc, input int dst_valid,
                                         input int rclass, input int areg, input int preg,
                                         input int store, input int trap, input int cause);
  import "DPI-C" function void tb_release(input int tid, input int count);
  import "DPI-C" function void tb_load_issue(input int valid, input int tid, input int robid,
                                             input int lq_idx, input int sq_idx,
                                             input int sq_any, input longint base,
                                             input int imm, input int size, input int usign,
                                             input int amo, input int amo_op,
                                             input longint amo_operand);
  import "DPI-C" function void tb_store_issue(input int valid, input int data_part,
                                              input int tid, input int robid,
                                              input int sq_idx, input longint base,
                                              input int imm, input int size,
                                              input longint data);
  import "DPI-C" function void tb_lsu_squash(input int valid, input int tid, input int lq_tail,
                                             input int lq_none, input int sq_tail,
                                             input int sq_none);
  import "DPI-C" function void tb_rename(input int valid, input int tid, input int count);
  import "DPI-C" function void tb_cycle_end();
  import "DPI-C" function int tb_slot_valid(input int s);
  import "DPI-C" function void tb_slot(input int s, output int tid, output longint pc,
                                       output int rvc, output int insn, output int uclass,
                                       output int op, output int word, output int size,
                                       output int usign, output int rm, output int src1,
                                       output int src2, output int src3, output int dst,
                                       output int imm_valid, output int imm,
                                       output longint pred_npc, output int exc_valid,
                                       output int exc_cause, output int serialize,
                                       output int ckpt_req);
  import "DPI-C" function void tb_ld_rsp(output int valid, output int tid, output int lq_idx,
                                         output int kind, output longint data,
                                         output int exc_valid, output int exc_cause,
                                         output longint tval);
  import "DPI-C" function int tb_fill_pending();
  import "DPI-C" function void tb_viol(output int valid, output int tid, output int lq_idx);
  import "DPI-C" function void tb_st_rsp(output int valid, output int tid, output int sq_idx,
                                         output int exc_valid, output int exc_cause,
                                         output longint tval);
  import "DPI-C" function int tb_release_ready(input int tid);
  import "DPI-C" function int tb_drain(input int tid);
  import "DPI-C" function int tb_irq(input int tid);
  import "DPI-C" function longint tb_since_commit();
  import "DPI-C" function int tb_done();
  import "DPI-C" function int tb_errors();
  import "DPI-C" function void tb_report();
  import "DPI-C" function real tb_ipc(input int tid);
  import "DPI-C" function int tb_recoveries_over(input int limit);
  import "DPI-C" function int tb_loss_failed();
  import "DPI-C" function int tb_violations();
  import "DPI-C" function int tb_refetches();
  import "DPI-C" function longint tb_now();
  import "DPI-C" function int tb_status_due();
  import "DPI-C" function void tb_apb_read(input int addr, input int data, input longint setup);
  import "DPI-C" function int tb_coincidences(input int offset);
  import "DPI-C" function int tb_suspensions();
  import "DPI-C" function void tb_fp_issue(input int port, input int valid, input int tid,
                                           input int robid, input int op, input int dbl,
                                           input int rm, input int usign, input int word,
                                           input longint a, input longint b, input longint c,
                                           input int pdst_valid, input int pdst_rclass,
                                           input int pdst_preg);
  import "DPI-C" function void tb_fp_rsp(input int port, output int valid, output longint data,
                                         output int fflags);
  import "DPI-C" function int rks_fpu_dpi(input int op, input int dbl, input int rm,
                                          input int word, input int usign, input longint a,
                                          input longint b, input longint c,
                                          output longint result);

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                                      clk;
  logic                                      rst_n;
  logic        [RENAME_WIDTH-1:0]            dec_valid;
  dec_uop_t    [RENAME_WIDTH-1:0]            dec_uop;
  logic        [NUM_THREADS-1:0][RB_CNT_W-1:0] dec_credit;
  redirect_t   [NUM_THREADS-1:0]             redirect;
  lsu_squash_t                               lsu_squash;
  logic                                      ld_valid;
  load_req_t                                 ld_req;
  logic                                      ld_rsp_valid;
  load_rsp_t                                 ld_rsp;
  logic                                      ld_fill_pending;
  logic                                      ld_viol_valid;
  load_viol_t                                ld_viol;
  logic                                      st_valid;
  store_req_t                                st_req;
  logic                                      st_rsp_valid;
  store_rsp_t                                st_rsp;
  logic        [NUM_THREADS-1:0][2:0]        st_release;
  logic        [NUM_THREADS-1:0]             st_release_ready;
  logic        [NUM_THREADS-1:0]             st_drain;
  logic        [NUM_THREADS-1:0][2:0]        irq;
  logic        [11:0]                        paddr;
  logic                                      psel;
  logic                                      penable;
  logic                                      pwrite;
  logic        [31:0]                        pwdata;
  logic        [3:0]                         pstrb;
  logic        [31:0]                        prdata;
  logic                                      pready;
  logic                                      pslverr;
  logic        [COMMIT_WIDTH-1:0]            cmt_valid;
  commit_trace_t [COMMIT_WIDTH-1:0]          cmt;
  wb_t         [NUM_WB_TRACE-1:0]            wb_trace;
  rn1_sum_t                                  rename_trace;
`ifdef RKS_FP
  logic        [1:0]                         fp_valid;
  fp_req_t     [1:0]                         fp_req;
  logic        [1:0]                         fp_rsp_valid;
  fp_rsp_t     [1:0]                         fp_rsp;
`endif

  rks_top u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .dec_valid_i        (dec_valid),
    .dec_uop_i          (dec_uop),
    .dec_credit_o       (dec_credit),
    .redirect_o         (redirect),
    .lsu_squash_o       (lsu_squash),
    .ld_valid_o         (ld_valid),
    .ld_req_o           (ld_req),
    .ld_rsp_valid_i     (ld_rsp_valid),
    .ld_rsp_i           (ld_rsp),
    .ld_fill_pending_i  (ld_fill_pending),
    .ld_viol_valid_i    (ld_viol_valid),
    .ld_viol_i          (ld_viol),
    .st_valid_o         (st_valid),
    .st_req_o           (st_req),
    .st_rsp_valid_i     (st_rsp_valid),
    .st_rsp_i           (st_rsp),
    .st_release_o       (st_release),
    .st_release_ready_i (st_release_ready),
    .st_drain_i         (st_drain),
`ifdef RKS_FP
    .fp_valid_o         (fp_valid),
    .fp_req_o           (fp_req),
    .fp_rsp_valid_i     (fp_rsp_valid),
    .fp_rsp_i           (fp_rsp),
`endif
    .irq_i              (irq),
    .paddr_i            (paddr),
    .psel_i             (psel),
    .penable_i          (penable),
    .pwrite_i           (pwrite),
    .pwdata_i           (pwdata),
    .pstrb_i            (pstrb),
    .pprot_i            (3'b000),
    .prdata_o           (prdata),
    .pready_o           (pready),
    .pslverr_o          (pslverr),
    .cmt_valid_o        (cmt_valid),
    .cmt_o              (cmt),
    .wb_trace_o         (wb_trace),
    .rename_trace_o     (rename_trace)
  );

  // ---------------------------------------------------------------------------
  // Clock and run control
  // ---------------------------------------------------------------------------
  initial clk = 1'b0;
  always #1 clk = ~clk;

  string  test_name;
  longint cycle;
  longint reset_cycles;
  longint idle_cycles;
  int     watchdog;
  longint max_cycles;
  longint reset_at;
  bit     finished;
  bit     timed_out;

  // Register map: CTRL with suspension and ICOUNT off, THREAD_EN, ID by build
  localparam int REG_ID = 'h000;
  localparam int REG_CTRL = 'h004;
  localparam int REG_THREAD_EN = 'h008;
  localparam int REG_WINDOW = 'h00C;
  localparam int REG_TH_O = 'h010;
  localparam int REG_TH_IH = 'h014;
  localparam int REG_STATUS = 'h018;
  localparam int REG_FREE = 'h01C;
  localparam int REG_CYCLE_LO = 'h030;
  localparam int CTRL_ICOUNT_OFF = 'h0;
  localparam logic [31:0] ID_VALUE = HAS_FP ? 32'h524B_0104 : 32'h524B_0002;

  // APB requests from the test sequence, served by the cycle process
  typedef struct {
    logic [11:0] addr;
    logic        write;
    logic [31:0] data;
  } apb_op_t;

  apb_op_t apb_queue[$];
  apb_op_t apb_cur;
  longint  apb_setup;
  bit      apb_busy;
  int      apb_phase;
  int      apb_errors;
  bit      watch_quiet;
  bit      free_quiet;

  task automatic drive_idle();
    dec_valid        = '0;
    dec_uop          = '0;
    ld_rsp_valid     = 1'b0;
    ld_rsp           = '0;
    ld_fill_pending  = 1'b0;
    ld_viol_valid    = 1'b0;
    ld_viol          = '0;
    st_rsp_valid     = 1'b0;
    st_rsp           = '0;
    st_release_ready = '0;
    st_drain         = '0;
    irq              = '0;
`ifdef RKS_FP
    fp_rsp_valid     = '0;
    fp_rsp           = '0;
`endif
  endtask

  // Apply the inputs the C models chose for the next cycle
  task automatic drive_inputs();
    int     valid;
    int     tid;
    int     lq_idx;
    int     sq_idx;
    int     kind;
    int     exc_valid;
    int     exc_cause;
    longint data;
    longint tval;
    int     rvc;
    int     insn;
    int     uclass;
    int     op;
    int     word;
    int     size;
    int     usign;
    int     rm;
    int     src1;
    int     src2;
    int     src3;
    int     dst;
    int     imm_valid;
    int     imm;
    longint pc;
    longint pred_npc;
    int     serialize;
    int     ckpt_req;

    // Decode slots
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      dec_valid[s] = tb_slot_valid(s) != 0;
      dec_uop[s] = '0;
      if (dec_valid[s]) begin
        tb_slot(s, tid, pc, rvc, insn, uclass, op, word, size, usign, rm, src1, src2, src3, dst,
                imm_valid, imm, pred_npc, exc_valid, exc_cause, serialize, ckpt_req);
        dec_uop[s].tid       = tid_t'(tid);
        dec_uop[s].pc        = pc;
        dec_uop[s].rvc       = rvc[0];
        dec_uop[s].insn      = insn;
        dec_uop[s].uclass    = uop_class_e'(uclass);
        dec_uop[s].op        = op[4:0];
        dec_uop[s].word      = word[0];
        dec_uop[s].size      = mem_size_e'(size);
        dec_uop[s].usign     = usign[0];
        dec_uop[s].rm        = rm[2:0];
        dec_uop[s].src1      = areg_t'(src1[6:0]);
        dec_uop[s].src2      = areg_t'(src2[6:0]);
        dec_uop[s].src3      = areg_t'(src3[6:0]);
        dec_uop[s].dst       = areg_t'(dst[6:0]);
        dec_uop[s].imm_valid = imm_valid[0];
        dec_uop[s].imm       = imm;
        dec_uop[s].pred_npc  = pred_npc;
        dec_uop[s].exc_valid = exc_valid[0];
        dec_uop[s].exc_cause = exc_cause_e'(exc_cause);
        dec_uop[s].serialize = serialize[0];
        dec_uop[s].ckpt_req  = ckpt_req[0];
      end
    end

    // Load results, fill pending and violations
    tb_ld_rsp(valid, tid, lq_idx, kind, data, exc_valid, exc_cause, tval);
    ld_rsp_valid        = valid != 0;
    ld_rsp              = '0;
    ld_rsp.tid          = tid_t'(tid);
    ld_rsp.lq_idx       = lq_idx_t'(lq_idx);
    ld_rsp.kind         = load_kind_e'(kind);
    ld_rsp.data         = data;
    ld_rsp.exc_valid    = exc_valid[0];
    ld_rsp.exc_cause    = exc_cause_e'(exc_cause);
    ld_rsp.tval         = tval;
    ld_fill_pending     = tb_fill_pending() != 0;
    tb_viol(valid, tid, lq_idx);
    ld_viol_valid       = valid != 0;
    ld_viol.tid         = tid_t'(tid);
    ld_viol.lq_idx      = lq_idx_t'(lq_idx);

    // Store responses, release ready, drains and interrupt lines
    tb_st_rsp(valid, tid, sq_idx, exc_valid, exc_cause, tval);
    st_rsp_valid        = valid != 0;
    st_rsp              = '0;
    st_rsp.tid          = tid_t'(tid);
    st_rsp.sq_idx       = sq_idx_t'(sq_idx);
    st_rsp.exc_valid    = exc_valid[0];
    st_rsp.exc_cause    = exc_cause_e'(exc_cause);
    st_rsp.tval         = tval;
    for (int t = 0; t < NUM_THREADS; t++) begin
      st_release_ready[t] = tb_release_ready(t) != 0;
      st_drain[t]         = tb_drain(t) != 0;
      irq[t]              = 3'(tb_irq(t));
    end

    // FP results at the ports' fixed latencies
`ifdef RKS_FP
    for (int p = 0; p < 2; p++) begin
      int fflags;
      tb_fp_rsp(p, valid, data, fflags);
      fp_rsp_valid[p]   = valid != 0;
      fp_rsp[p].data   = data;
      fp_rsp[p].fflags = fflags[4:0];
    end
`endif
  endtask

  // Hand the outputs of this cycle to the C models
  task automatic sample_outputs();
    for (int t = 0; t < NUM_THREADS; t++) begin
      tb_credit(t, int'(dec_credit[t]));
      tb_redirect(t, int'(redirect[t].valid), redirect[t].pc, int'(redirect[t].cause));
    end
    tb_rename(int'(rename_trace.valid), int'(rename_trace.tid), int'(rename_trace.count));
    for (int p = 0; p < NUM_WB_TRACE; p++) begin
      tb_writeback(p, int'(wb_trace[p].valid), int'(wb_trace[p].rclass),
                   int'(wb_trace[p].preg), wb_trace[p].data);
    end
    for (int s = 0; s < COMMIT_WIDTH; s++) begin
      tb_commit(int'(cmt_valid[s]), int'(cmt[s].tid), int'(cmt[s].robid), cmt[s].pc,
                int'(cmt[s].dst_valid), int'(cmt[s].rclass), int'(cmt[s].areg),
                int'(cmt[s].preg), int'(cmt[s].store), int'(cmt[s].trap), int'(cmt[s].cause));
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      tb_release(t, int'(st_release[t]));
    end
    tb_load_issue(int'(ld_valid), int'(ld_req.tid), int'(ld_req.robid), int'(ld_req.lq_idx),
                  int'(ld_req.sq_idx), int'(ld_req.sq_any), ld_req.base, int'(ld_req.imm),
                  int'(ld_req.size), int'(ld_req.usign), int'(ld_req.amo), int'(ld_req.amo_op),
                  ld_req.amo_operand);
    tb_store_issue(int'(st_valid), int'(st_req.data_part), int'(st_req.tid), int'(st_req.robid),
                   int'(st_req.sq_idx), st_req.base, int'(st_req.imm), int'(st_req.size),
                   st_req.data);
    tb_lsu_squash(int'(lsu_squash.valid), int'(lsu_squash.tid), int'(lsu_squash.lq_tail),
                  int'(lsu_squash.lq_none), int'(lsu_squash.sq_tail), int'(lsu_squash.sq_none));
`ifdef RKS_FP
    for (int p = 0; p < 2; p++) begin
      tb_fp_issue(p, int'(fp_valid[p]), int'(fp_req[p].tid), int'(fp_req[p].robid),
                  int'(fp_req[p].op), int'(fp_req[p].dbl), int'(fp_req[p].rm),
                  int'(fp_req[p].usign), int'(fp_req[p].word), fp_req[p].a, fp_req[p].b,
                  fp_req[p].c, int'(fp_req[p].pdst.valid), int'(fp_req[p].pdst.rclass),
                  int'(fp_req[p].pdst.preg));
    end
`endif
  endtask

  // Check that reset holds every valid output low
  task automatic check_reset_outputs();
    bit bad;
    bad = ld_valid || st_valid || lsu_squash.valid || (|cmt_valid) || pready || pslverr ||
          rename_trace.valid;
    for (int t = 0; t < NUM_THREADS; t++) begin
      bad |= redirect[t].valid || (st_release[t] != '0) || (dec_credit[t] != '0);
    end
    for (int p = 0; p < NUM_WB_TRACE; p++) begin
      bad |= wb_trace[p].valid;
    end
`ifdef RKS_FP
    bad |= |fp_valid;
`endif
    if (bad) begin
      $display("ERROR: cycle %0d: a valid output is high during reset", cycle);
      apb_errors++;
    end
  endtask

  // Serve one APB transfer at a time
  task automatic apb_step();
    string note;
    if (!apb_busy) begin
      psel    = 1'b0;
      penable = 1'b0;
      if (apb_queue.size() > 0) begin
        apb_cur  = apb_queue.pop_front();
        apb_busy = 1'b1;
        apb_setup = tb_now();
        psel     = 1'b1;
        paddr    = apb_cur.addr;
        pwrite   = apb_cur.write;
        pwdata   = apb_cur.data;
        pstrb    = 4'hf;
      end
    end else if (!penable) begin
      penable = 1'b1;
    end else if (pready) begin
      note = pslverr ? " refused" : "";
      if (apb_cur.write) begin
        $display("INFO: cycle %0d: APB write 0x%03h = 0x%08h%s", cycle, apb_cur.addr,
                 apb_cur.data, note);
      end else if ((apb_cur.addr == 12'(REG_STATUS) && watch_quiet) ||
                   (apb_cur.addr == 12'(REG_FREE) && free_quiet)) begin
        tb_apb_read(int'(apb_cur.addr), int'(prdata), apb_setup);
      end else begin
        $display("INFO: cycle %0d: APB read 0x%03h = 0x%08h%s", cycle, apb_cur.addr, prdata,
                 note);
        tb_apb_read(int'(apb_cur.addr), int'(prdata), apb_setup);
        if (apb_cur.addr == 12'(REG_ID) && prdata != ID_VALUE) begin
          $display("ERROR: cycle %0d: ID reads 0x%08h, expected 0x%08h", cycle, prdata,
                   ID_VALUE);
          apb_errors++;
        end
      end
      if (apb_cur.write && pslverr) begin
        $display("ERROR: cycle %0d: APB write refused", cycle);
        apb_errors++;
      end
      apb_busy = 1'b0;
      psel     = 1'b0;
      penable  = 1'b0;
      if (apb_queue.size() > 0) begin
        apb_cur  = apb_queue.pop_front();
        apb_busy = 1'b1;
        apb_setup = tb_now();
        psel     = 1'b1;
        paddr    = apb_cur.addr;
        pwrite   = apb_cur.write;
        pwdata   = apb_cur.data;
      end
    end
  endtask

  // Cycle process: outputs to the models, then the next inputs
  always @(negedge clk) begin
    if (!finished) begin
      if (reset_cycles > 0) begin
        // Check outputs only once the reset asserted at an earlier edge has taken effect
        if (!rst_n) begin
          check_reset_outputs();
        end
        rst_n = 1'b0;
        drive_idle();
        if (reset_cycles == 1) begin
          void'(tb_reset());
          tb_cycle_end();
          drive_inputs();
          rst_n = 1'b1;
        end
        reset_cycles--;
      end else begin
        sample_outputs();
        tb_cycle_end();
        drive_inputs();
        cycle++;
      end

      // Start APB transfers only outside reset, the first one in the first cycle after it
      if (rst_n) begin
        apb_step();
      end else begin
        psel    = 1'b0;
        penable = 1'b0;
        apb_busy = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port assertions
  // ---------------------------------------------------------------------------
  logic [NUM_THREADS-1:0] redirect_valid;
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      redirect_valid[t] = redirect[t].valid;
    end
  end

  a_one_redirect: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(redirect_valid))
    else $error("more than one redirect in a cycle");
`ifdef RKS_FP
  a_no_x_fp_valid: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fp_valid))
    else $error("unknown FP issue valid");
`endif

  a_no_x_valid: assert property (@(posedge clk) disable iff (!rst_n)
                                 !$isunknown({ld_valid, st_valid, cmt_valid, redirect_valid,
                                              lsu_squash.valid}))
    else $error("unknown valid output");

  // ---------------------------------------------------------------------------
  // Cover points at the ports
  // ---------------------------------------------------------------------------
  logic [2:0] commit_count;
  logic [2:0] release_count_max;
  always_comb begin
    commit_count = '0;
    for (int s = 0; s < COMMIT_WIDTH; s++) begin
      commit_count = commit_count + 3'(cmt_valid[s]);
    end
    release_count_max = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (st_release[t] > release_count_max) release_count_max = st_release[t];
    end
  end

  c_commit_four: cover property (@(posedge clk) disable iff (!rst_n) commit_count == 3'd4);
  c_rename_four: cover property (@(posedge clk) disable iff (!rst_n)
                                 rename_trace.valid && rename_trace.count == 3'd4);
  c_release_two: cover property (@(posedge clk) disable iff (!rst_n) release_count_max >= 3'd2);
  c_release_blocked: cover property (@(posedge clk) disable iff (!rst_n)
                                     (st_release_ready != '1) && (release_count_max != '0));
  c_fill_after_pending: cover property (@(posedge clk) disable iff (!rst_n)
                                        ld_fill_pending ##[1:8] (ld_rsp_valid &&
                                                                 ld_rsp.kind == LD_FILL));
  c_squash_sq: cover property (@(posedge clk) disable iff (!rst_n)
                               lsu_squash.valid && !lsu_squash.sq_none);
  c_squash_lq: cover property (@(posedge clk) disable iff (!rst_n)
                               lsu_squash.valid && !lsu_squash.lq_none);
  c_viol: cover property (@(posedge clk) disable iff (!rst_n) ld_viol_valid);
  c_load_exception: cover property (@(posedge clk) disable iff (!rst_n)
                                    ld_rsp_valid && ld_rsp.exc_valid);
  c_store_exception: cover property (@(posedge clk) disable iff (!rst_n)
                                     st_rsp_valid && st_rsp.exc_valid);
  c_status_suspended: cover property (@(posedge clk) disable iff (!rst_n)
                                      psel && penable && pready && !pwrite &&
                                      paddr == 12'(REG_STATUS) && prdata[0]);

  for (genvar cause = 0; cause < 5; cause++) begin : g_cover_redirect
    logic hit;
    always_comb begin
      hit = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        hit |= redirect[t].valid && (redirect[t].cause == redirect_cause_e'(cause));
      end
    end
    c_redirect: cover property (@(posedge clk) disable iff (!rst_n) hit);
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_cover_thread
    logic interrupt_taken;
    always_comb begin
      interrupt_taken = 1'b0;
      for (int s = 0; s < COMMIT_WIDTH; s++) begin
        interrupt_taken |= cmt_valid[s] && cmt[s].tid == tid_t'(t) && cmt[s].trap &&
                           cmt[s].cause[5];
      end
    end
    c_interrupt: cover property (@(posedge clk) disable iff (!rst_n) interrupt_taken);

    // Another thread renames in each of the four cycles after a mispredict redirect
    logic other_renamed;
    assign other_renamed = rename_trace.valid && rename_trace.tid != tid_t'(t);
    c_recovery_covered: cover property (@(posedge clk) disable iff (!rst_n)
      (redirect[t].valid && redirect[t].cause == RDR_MISPREDICT && other_renamed) ##1
      other_renamed ##1 other_renamed ##1 other_renamed);
    c_mispredict_then_rename: cover property (@(posedge clk) disable iff (!rst_n)
      (redirect[t].valid && redirect[t].cause == RDR_MISPREDICT) ##1
      (rename_trace.valid && rename_trace.tid != tid_t'(t)));
  end

  // Call the FP arithmetic once over DPI: 1.0 + 2.0 in double
  initial begin
    longint sum;
    int     fflags;
    fflags = rks_fpu_dpi(int'(FP_ADD), 1, 0, 0, 0, 64'h3FF0_0000_0000_0000,
                         64'h4000_0000_0000_0000, 0, sum);
    if (sum != 64'h4008_0000_0000_0000 || fflags != 0) begin
      $error("FP arithmetic over DPI: 1.0 + 2.0 gives 0x%016h with fflags 0x%02h", sum, fflags);
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  string keys[$] = '{"seed", "mispredict", "jal_mispredict", "turnaround", "slot_empty",
                     "starve", "starve_length", "miss", "miss_latency", "release_block",
                     "drain_delay", "mtime_divider", "ext_irq", "x0_valid", "viol", "fill_gap",
                     "measure_from", "measure_cycles", "mispredict_threads", "hold_wrong_path",
                     "loss_check", "min_recoveries"};

  initial begin
    string  path;
    longint value;
    real    target_ipc;
    int     target_recovery;
    int     park_addr;
    int     park_mask;
    longint park_at;
    longint unpark_at;
    int     apb_after_reset;
    int     icount_off;
    int     thread_en;
    int     ctrl_addr;
    int     ctrl_value;
    int     failed;
    bit     failed_setup;
    string  build_name;
    int     ctrl_write;
    int     window;
    int     th_o;
    int     th_ih;
    int     susp_watch;
    int     min_coincidences;
    int     progress_bound;
    int     progress_check;
    int     poll_addr;
    int     poll_every;
    int     free_every;

    tb_defaults();
    tb_config("threads", NUM_THREADS);
    tb_config("rb_depth", RB_DEPTH);
    tb_config("has_fp", HAS_FP);
    foreach (keys[i]) begin
      if ($value$plusargs({keys[i], "=%d"}, value)) tb_config(keys[i], value);
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if ($value$plusargs($sformatf("prog%0d=%%s", t), path)) tb_program(t, path);
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 20000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("target_ipc=%f", target_ipc)) target_ipc = 0.0;
    if (!$value$plusargs("target_recovery=%d", target_recovery)) target_recovery = -1;
    if (!$value$plusargs("park_at=%d", park_at)) park_at = -1;
    if (!$value$plusargs("unpark_at=%d", unpark_at)) unpark_at = -1;
    if (!$value$plusargs("apb_after_reset=%h", apb_after_reset)) apb_after_reset = -1;
    // Park the odd threads unless told otherwise
    park_mask = 0;
    for (int t = 0; t < NUM_THREADS; t += 2) park_mask |= 1 << t;
    void'($value$plusargs("park_mask=%h", park_mask));
    if (!$value$plusargs("thread_en_addr=%h", park_addr)) park_addr = REG_THREAD_EN;
    if (!$value$plusargs("icount_off=%d", icount_off)) icount_off = 0;
    if (!$value$plusargs("thread_en=%h", thread_en)) thread_en = -1;
    if (!$value$plusargs("ctrl_addr=%h", ctrl_addr)) ctrl_addr = REG_CTRL;
    if (!$value$plusargs("ctrl_value=%h", ctrl_value)) ctrl_value = CTRL_ICOUNT_OFF;
    if (!$value$plusargs("ctrl=%d", ctrl_write)) ctrl_write = -1;
    if (!$value$plusargs("window=%d", window)) window = -1;
    if (!$value$plusargs("th_o=%d", th_o)) th_o = -1;
    if (!$value$plusargs("th_ih=%d", th_ih)) th_ih = -1;
    if (!$value$plusargs("susp_watch=%d", susp_watch)) susp_watch = 0;
    if (!$value$plusargs("min_coincidences=%d", min_coincidences)) min_coincidences = -1;
    if (!$value$plusargs("poll=%h", poll_addr)) poll_addr = -1;
    if (!$value$plusargs("poll_every=%d", poll_every)) poll_every = 1024;
    if (!$value$plusargs("free_sample=%d", free_every)) free_every = 0;
    tb_config("free_sample", free_every > 0);
    free_quiet = free_every > 0;

    // Sizes the rename-loss check needs, with every thread active
    tb_config("rob_part", ROB_SIZE / NUM_THREADS);
    tb_config("shared_regs", NUM_PREG_INT - NUM_THREADS * NUM_AREG_INT);
    tb_config("queue_cap", QUEUE_CAP_RESET);
    tb_config("iq_size", IQ_SIZE);
    tb_config("lq_size", LQ_PER_THREAD);
    tb_config("sq_size", SQ_PER_THREAD);
    tb_config("ckpt_per_thread", CKPT_PER_THREAD);
    tb_config("num_ckpt", NUM_CKPT);
    tb_config("window_reset", WINDOW_RESET);
    tb_config("window", window > 0 ? window : WINDOW_RESET);
    tb_config("susp_watch", susp_watch);
    watch_quiet = susp_watch != 0;
    // Check rename progress against the specification's bound
    if (!$value$plusargs("progress_check=%d", progress_check)) progress_check = 0;
    progress_bound = progress_check != 0 ? WINDOW_MAX + 4 * STARVE_LIMIT : 0;
    tb_config("progress_bound", progress_bound);
    failed_setup = 1'b0;
    if ((susp_watch != 0 || progress_bound > 0) && (park_at >= 0 || reset_at >= 0)) begin
      $display("ERROR: the suspension watch and the progress check need a run without %s",
               "parking or reset");
      failed_setup = 1'b1;
    end

    build_name = HAS_FP ? "full" : "management";
    $display("INFO: test %s, %0d threads, %s build", test_name, NUM_THREADS, build_name);

    // Reset from random state
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    rst_n = 1'b0;
    drive_idle();
    cycle = 0;
    reset_cycles = 6;
    if (apb_after_reset >= 0) apb_queue.push_back('{addr: 12'(apb_after_reset), write: 1'b0,
                                                    data: '0});

    // Set the thread-enable mask in the first cycles and hold the front end
    // until the drain it starts has ended, so that no drain falls in a measurement
    if (thread_en >= 0) begin
      tb_config("fe_start", 8);
      apb_queue.push_back('{addr: 12'(park_addr), write: 1'b1, data: 32'(thread_en)});
    end

    // Switch ICOUNT off through the control register in the first cycle
    failed = failed_setup;
    if (icount_off != 0) begin
      apb_queue.push_back('{addr: 12'(ctrl_addr), write: 1'b1, data: 32'(ctrl_value)});
    end

    // Calibrate the window count, then set the policy registers in the first window
    if (susp_watch != 0) begin
      apb_queue.push_back('{addr: 12'(REG_CYCLE_LO), write: 1'b0, data: '0});
    end
    if (window > 0) apb_queue.push_back('{addr: 12'(REG_WINDOW), write: 1'b1, data: 32'(window)});
    if (th_o >= 0) apb_queue.push_back('{addr: 12'(REG_TH_O), write: 1'b1, data: 32'(th_o)});
    if (th_ih >= 0) apb_queue.push_back('{addr: 12'(REG_TH_IH), write: 1'b1, data: 32'(th_ih)});
    if (ctrl_write >= 0) begin
      apb_queue.push_back('{addr: 12'(REG_CTRL), write: 1'b1, data: 32'(ctrl_write)});
    end

    // Run until every program ended, with a watchdog on commits
    while (!finished) begin
      @(posedge clk);
      if (cycle == reset_at) begin
        $display("INFO: cycle %0d: reset in mid-traffic", cycle);
        reset_cycles = 4;
        reset_at = -1;
        if (apb_after_reset >= 0) apb_queue.push_back('{addr: 12'(apb_after_reset), write: 1'b0,
                                                        data: '0});
      end
      if (park_at >= 0 && cycle == park_at) begin
        apb_queue.push_back('{addr: 12'(park_addr), write: 1'b1, data: 32'(park_mask)});
      end
      if (unpark_at >= 0 && cycle == unpark_at) begin
        apb_queue.push_back('{addr: 12'(park_addr), write: 1'b1,
                              data: 32'((1 << NUM_THREADS) - 1)});
      end
      if (poll_addr >= 0 && cycle > 0 && cycle % poll_every == 0) begin
        apb_queue.push_back('{addr: 12'(poll_addr), write: 1'b0, data: '0});
      end
      if (free_every > 0 && cycle > 0 && cycle % free_every == 0) begin
        apb_queue.push_back('{addr: 12'(REG_FREE), write: 1'b0, data: '0});
      end
      if (tb_status_due() != 0) begin
        apb_queue.push_back('{addr: 12'(REG_STATUS), write: 1'b0, data: '0});
      end
      if (cycle > 0 && cycle % 20000 == 0) begin
        $display("INFO: cycle %0d, %0d cycles since the last commit", cycle, tb_since_commit());
      end
      if (tb_done() != 0) begin
        idle_cycles++;
        if (idle_cycles > 200) finished = 1;
      end
      if (reset_cycles == 0 && tb_since_commit() > watchdog && tb_done() == 0) begin
        $display("ERROR: cycle %0d: no commit for %0d cycles", cycle, watchdog);
        timed_out = 1;
        finished = 1;
      end
      if (cycle >= max_cycles) begin
        $display("ERROR: cycle %0d: cycle limit reached", cycle);
        timed_out = 1;
        finished = 1;
      end
      if (tb_errors() > 20) finished = 1;
    end

    // Report, then judge targets that the test names
    tb_report();
    if (target_ipc > 0.0) begin
      $display("INFO: target: thread 0 at %.3f commits a cycle, target %.2f", tb_ipc(0),
               target_ipc);
      if (tb_ipc(0) < target_ipc) begin
        $display("ERROR: throughput target missed");
        failed = 1;
      end
    end
    if (target_recovery >= 0 && tb_recoveries_over(target_recovery) > 0) begin
      $display("ERROR: %0d mispredict recoveries took more than %0d cycles",
               tb_recoveries_over(target_recovery), target_recovery);
      failed = 1;
    end
    if (tb_loss_failed() != 0) begin
      $display("ERROR: rename cycles lost or undecided during recoveries");
      failed = 1;
    end
    if (min_coincidences >= 0) begin
      $display("INFO: target: %0d suspensions, mispredicts of the suspended thread %s",
               tb_suspensions(), "resolved at the window boundary that suspends it:");
      $display("INFO: target: %0d in the last cycle before, %0d in the decision cycle, %0d %s %0d",
               tb_coincidences(-1), tb_coincidences(4), tb_coincidences(5),
               "in the first suspended cycle, required at least", min_coincidences);
      if (tb_coincidences(-1) < min_coincidences || tb_coincidences(4) < min_coincidences ||
          tb_coincidences(5) < min_coincidences) begin
        $display("ERROR: too few coincidences of mispredict, window boundary and suspension");
        failed = 1;
      end
    end
    if (tb_violations() > 0 && tb_refetches() == 0) begin
      $display("ERROR: %0d memory-order violations raised and no refetch redirect seen",
               tb_violations());
      failed = 1;
    end
    if (tb_errors() != 0 || timed_out || apb_errors != 0 || failed) begin
      $display("FAIL: %s (%0d errors)", test_name, tb_errors() + apb_errors);
    end else begin
      $display("PASS: %s", test_name);
    end
    $finish;
  end

endmodule
