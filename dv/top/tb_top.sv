// Rakvere-SMT top-level testbench

`include "rks_defines.svh"

module tb_top;
  import rks_pkg::*;
  import rks_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  rks_tb_sys_if sys_if (.clk(clk));
  rks_tb_fe_if fe_if (.clk(clk));
  rks_tb_lsu_if lsu_if (.clk(clk));
  rks_tb_apb_if apb_if (.clk(clk));
  rks_tb_trace_if trace_if (.clk(clk));
`ifdef RKS_FP
  rks_tb_fp_if fp_if (.clk(clk));
`endif

  rks_top u_dut (
      .clk_i             (clk),
      .rst_ni            (sys_if.rst_n),
      .dec_valid_i       (fe_if.dec_valid),
      .dec_uop_i         (fe_if.dec_uop),
      .dec_credit_o      (fe_if.dec_credit),
      .redirect_o        (fe_if.redirect),
      .lsu_squash_o      (lsu_if.lsu_squash),
      .ld_valid_o        (lsu_if.ld_valid),
      .ld_req_o          (lsu_if.ld_req),
      .ld_rsp_valid_i    (lsu_if.ld_rsp_valid),
      .ld_rsp_i          (lsu_if.ld_rsp),
      .ld_fill_pending_i (lsu_if.ld_fill_pending),
      .ld_viol_valid_i   (lsu_if.ld_viol_valid),
      .ld_viol_i         (lsu_if.ld_viol),
      .st_valid_o        (lsu_if.st_valid),
      .st_req_o          (lsu_if.st_req),
      .st_rsp_valid_i    (lsu_if.st_rsp_valid),
      .st_rsp_i          (lsu_if.st_rsp),
      .st_release_o      (lsu_if.st_release),
      .st_release_ready_i(lsu_if.st_release_ready),
      .st_drain_i        (lsu_if.st_drain),
`ifdef RKS_FP
      .fp_valid_o        (fp_if.fp_valid),
      .fp_req_o          (fp_if.fp_req),
      .fp_rsp_valid_i    (fp_if.fp_rsp_valid),
      .fp_rsp_i          (fp_if.fp_rsp),
`endif
      .irq_i             (lsu_if.irq),
      .paddr_i           (apb_if.paddr),
      .psel_i            (apb_if.psel),
      .penable_i         (apb_if.penable),
      .pwrite_i          (apb_if.pwrite),
      .pwdata_i          (apb_if.pwdata),
      .pstrb_i           (apb_if.pstrb),
      .pprot_i           (3'b000),
      .prdata_o          (apb_if.prdata),
      .pready_o          (apb_if.pready),
      .pslverr_o         (apb_if.pslverr),
      .cmt_valid_o       (trace_if.cmt_valid),
      .cmt_o             (trace_if.cmt),
      .wb_trace_o        (trace_if.wb_trace),
      .rename_trace_o    (trace_if.rename_trace)
  );

  // Port names for the assertions and cover points below
  logic                                  rst_n;
  redirect_t     [ NUM_THREADS-1:0]      redirect;
  lsu_squash_t                           lsu_squash;
  logic                                  ld_valid;
  logic                                  st_valid;
  logic                                  ld_rsp_valid;
  load_rsp_t                             ld_rsp;
  logic                                  ld_fill_pending;
  logic                                  ld_viol_valid;
  logic                                  st_rsp_valid;
  store_rsp_t                            st_rsp;
  logic          [ NUM_THREADS-1:0][2:0] st_release;
  logic          [ NUM_THREADS-1:0]      st_release_ready;
  logic          [COMMIT_WIDTH-1:0]      cmt_valid;
  commit_trace_t [COMMIT_WIDTH-1:0]      cmt;
  rn1_sum_t                              rename_trace;
  logic                                  psel;
  logic                                  penable;
  logic                                  pready;
  logic                                  pwrite;
  logic          [            11:0]      paddr;
  logic          [            31:0]      prdata;

  assign rst_n = sys_if.rst_n;
  assign redirect = fe_if.redirect;
  assign lsu_squash = lsu_if.lsu_squash;
  assign ld_valid = lsu_if.ld_valid;
  assign st_valid = lsu_if.st_valid;
  assign ld_rsp_valid = lsu_if.ld_rsp_valid;
  assign ld_rsp = lsu_if.ld_rsp;
  assign ld_fill_pending = lsu_if.ld_fill_pending;
  assign ld_viol_valid = lsu_if.ld_viol_valid;
  assign st_rsp_valid = lsu_if.st_rsp_valid;
  assign st_rsp = lsu_if.st_rsp;
  assign st_release = lsu_if.st_release;
  assign st_release_ready = lsu_if.st_release_ready;
  assign cmt_valid = trace_if.cmt_valid;
  assign cmt = trace_if.cmt;
  assign rename_trace = trace_if.rename_trace;
  assign psel = apb_if.psel;
  assign penable = apb_if.penable;
  assign pready = apb_if.pready;
  assign pwrite = apb_if.pwrite;
  assign paddr = apb_if.paddr;
  assign prdata = apb_if.prdata;
`ifdef RKS_FP
  logic [1:0] fp_valid;
  assign fp_valid = fp_if.fp_valid;
`endif

  // Test selected by +class, in one environment
  initial begin
    rks_tb_env  env;
    rks_tb_test test;
    string      kind;
`ifdef RKS_FP
    env = new(sys_if, fe_if, lsu_if, apb_if, trace_if, fp_if);
`else
    env = new(sys_if, fe_if, lsu_if, apb_if, trace_if);
`endif
    if (!$value$plusargs("class=%s", kind)) kind = "run";
    test = rks_tb_create_test(kind, env);
    if (test == null) begin
      $display("FAIL: no test class %s", kind);
      $finish;
    end
    test.run();
  end

  // Copy the units' state counts for the test classes. A netlist has no such
  // registers, so the gate-level run leaves the counts at zero.
`ifndef RKS_GATE
  always @(posedge clk) begin
    unit_starved_mispredicts = u_dut.u_alloc.starved_mispredicts_q;
    unit_reserve_full_cycles = u_dut.u_disp.u_queue.reserve_full_cycles_q;
    unit_squash_rn1_regs = u_dut.u_disp.squash_rn1_regs_q;
  end

  // Keep rks_disp's admission state of idle rename cycles for the rename-loss check
  rks_tb_probe u_probe (
      .clk_i (clk),
      .rst_ni(sys_if.rst_n)
  );
`endif

  // Call the FP arithmetic once over DPI: 1.0 + 2.0 in double
  initial begin
    longint sum;
    int     fflags;
    fflags = rks_fpu_dpi(int'(FP_ADD), 1, 0, 0, 0, 64'h3FF0_0000_0000_0000, 64'h4000_0000_0000_0000,
                         0, sum);
    if (sum != 64'h4008_0000_0000_0000 || fflags != 0) begin
      $error("FP arithmetic over DPI: 1.0 + 2.0 gives 0x%016h with fflags 0x%02h", sum, fflags);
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

  a_one_redirect :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(redirect_valid))
  else $error("more than one redirect in a cycle");
  a_no_x_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ld_valid, st_valid, cmt_valid, redirect_valid, lsu_squash.valid}
  ))
  else $error("unknown valid output");
`ifdef RKS_FP
  a_no_x_fp_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fp_valid))
  else $error("unknown FP issue valid");
`endif

  // Load port empty within three cycles of fill pending
  a_fill_pending_gap :
  assert property (@(posedge clk) disable iff (!rst_n) !($past(
      ld_fill_pending, 3
  ) && $past(
      ld_valid, 2
  ) && $past(
      ld_valid, 1
  ) && ld_valid))
  else $error("ld_valid_o high in each of the three cycles after ld_fill_pending_i");

  // A fill only four cycles after a cycle with no load issue
  a_fill_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                                     !(ld_rsp_valid && ld_rsp.kind == LD_FILL &&
                                       $past(
      ld_valid, 4
  )))
  else $error("fill in the result cycle of a load issued four cycles earlier");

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

  c_commit_four :
  cover property (@(posedge clk) disable iff (!rst_n) commit_count == 3'd4);
  c_rename_four :
  cover property (@(posedge clk) disable iff (!rst_n)
                                 rename_trace.valid && rename_trace.count == 3'd4);
  c_release_two :
  cover property (@(posedge clk) disable iff (!rst_n) release_count_max >= 3'd2);
  c_release_blocked :
  cover property (@(posedge clk) disable iff (!rst_n)
                                     (st_release_ready != '1) && (release_count_max != '0));
  c_fill_after_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
                                        ld_fill_pending ##[1:8] (ld_rsp_valid &&
                                                                 ld_rsp.kind == LD_FILL));
  c_squash_sq :
  cover property (@(posedge clk) disable iff (!rst_n) lsu_squash.valid && !lsu_squash.sq_none);
  c_squash_lq :
  cover property (@(posedge clk) disable iff (!rst_n) lsu_squash.valid && !lsu_squash.lq_none);
  c_viol :
  cover property (@(posedge clk) disable iff (!rst_n) ld_viol_valid);
  c_load_exception :
  cover property (@(posedge clk) disable iff (!rst_n) ld_rsp_valid && ld_rsp.exc_valid);
  c_store_exception :
  cover property (@(posedge clk) disable iff (!rst_n) st_rsp_valid && st_rsp.exc_valid);
  c_status_suspended :
  cover property (@(posedge clk) disable iff (!rst_n)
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
    c_redirect :
    cover property (@(posedge clk) disable iff (!rst_n) hit);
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
    c_interrupt :
    cover property (@(posedge clk) disable iff (!rst_n) interrupt_taken);

    // Another thread renames in each of the four cycles after a mispredict redirect
    logic other_renamed;
    assign other_renamed = rename_trace.valid && rename_trace.tid != tid_t'(t);
    c_recovery_covered :
    cover property (@(posedge clk) disable iff (!rst_n)
      (redirect[t].valid && redirect[t].cause == RDR_MISPREDICT && other_renamed) ##1
      other_renamed ##1 other_renamed ##1 other_renamed);
    c_mispredict_then_rename :
    cover property (@(posedge clk) disable iff (!rst_n)
      (redirect[t].valid && redirect[t].cause == RDR_MISPREDICT) ##1
      (rename_trace.valid && rename_trace.tid != tid_t'(t)));
  end
endmodule
