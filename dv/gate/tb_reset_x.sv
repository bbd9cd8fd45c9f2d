// Gate-level reset from unknown state

`timescale 1ns / 1ps
`include "rks_defines.svh"

module tb_reset_x;
  import rks_pkg::*;

  localparam real HalfPeriod = 1.25;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 8;
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [31:0] IdValue = {16'h524B, 7'd0, HAS_FP, 4'd0, 4'(NUM_THREADS)};

  logic                                         clk;
  logic                                         rst_n;

  // Decode queue and LSU inputs
  logic        [RENAME_WIDTH-1:0]               dec_valid;
  dec_uop_t    [RENAME_WIDTH-1:0]               dec_uop;
  logic        [ NUM_THREADS-1:0][RB_CNT_W-1:0] dec_credit;
  redirect_t   [ NUM_THREADS-1:0]               redirect;
  lsu_squash_t                                  lsu_squash;
  logic                                         ld_valid;
  load_req_t                                    ld_req;
  logic                                         ld_rsp_valid;
  load_rsp_t                                    ld_rsp;
  logic                                         ld_fill_pending;
  logic                                         ld_viol_valid;
  load_viol_t                                   ld_viol;
  logic                                         st_valid;
  store_req_t                                   st_req;
  logic                                         st_rsp_valid;
  store_rsp_t                                   st_rsp;
  logic        [ NUM_THREADS-1:0][         2:0] st_release;
  logic        [ NUM_THREADS-1:0]               st_release_ready;
  logic        [ NUM_THREADS-1:0]               st_drain;
  logic        [ NUM_THREADS-1:0][         2:0] irq;
`ifdef RKS_FP
  logic    [1:0] fp_valid;
  fp_req_t [1:0] fp_req;
  logic    [1:0] fp_rsp_valid;
  fp_rsp_t [1:0] fp_rsp;
`endif

  // APB and traces
  logic          [            11:0] paddr;
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic          [            31:0] pwdata;
  logic          [             3:0] pstrb;
  logic          [            31:0] prdata;
  logic                             pready;
  logic                             pslverr;
  logic          [COMMIT_WIDTH-1:0] cmt_valid;
  commit_trace_t [COMMIT_WIDTH-1:0] cmt;
  wb_t           [NUM_WB_TRACE-1:0] wb_trace;
  rn1_sum_t                         rename_trace;

  rks_top u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .dec_valid_i       (dec_valid),
      .dec_uop_i         (dec_uop),
      .dec_credit_o      (dec_credit),
      .redirect_o        (redirect),
      .lsu_squash_o      (lsu_squash),
      .ld_valid_o        (ld_valid),
      .ld_req_o          (ld_req),
      .ld_rsp_valid_i    (ld_rsp_valid),
      .ld_rsp_i          (ld_rsp),
      .ld_fill_pending_i (ld_fill_pending),
      .ld_viol_valid_i   (ld_viol_valid),
      .ld_viol_i         (ld_viol),
      .st_valid_o        (st_valid),
      .st_req_o          (st_req),
      .st_rsp_valid_i    (st_rsp_valid),
      .st_rsp_i          (st_rsp),
      .st_release_o      (st_release),
      .st_release_ready_i(st_release_ready),
      .st_drain_i        (st_drain),
`ifdef RKS_FP
      .fp_valid_o        (fp_valid),
      .fp_req_o          (fp_req),
      .fp_rsp_valid_i    (fp_rsp_valid),
      .fp_rsp_i          (fp_rsp),
`endif
      .irq_i             (irq),
      .paddr_i           (paddr),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .pwdata_i          (pwdata),
      .pstrb_i           (pstrb),
      .pprot_i           (3'b000),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .cmt_valid_o       (cmt_valid),
      .cmt_o             (cmt),
      .wb_trace_o        (wb_trace),
      .rename_trace_o    (rename_trace)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned unknown_bits;

  localparam int unsigned CommitBits = $bits(commit_trace_t);
  localparam int unsigned WritebackBits = $bits(wb_t);
  localparam int unsigned TraceBits = COMMIT_WIDTH * CommitBits + NUM_WB_TRACE * WritebackBits;
  localparam int unsigned PayloadBits = $bits(load_req_t) + $bits(store_req_t) + TraceBits + 32;

  // Count the unknown bits of the payload outputs
  function automatic int unsigned count_unknown(input logic [PayloadBits-1:0] value);
    int unsigned count = 0;
    for (int i = 0; i < PayloadBits; i++) begin
      if ($isunknown(value[i])) count++;
    end
    return count;
  endfunction

  // Report one control output that is not 0 or 1 in every bit, or not 0 when
  // it must be idle
  task automatic check(input string name, input logic [255:0] value, input int unsigned width,
                       input string when, input bit idle);
    logic [255:0] mask;
    mask = (256'd1 << width) - 256'd1;
    checks++;
    if ($isunknown(value & mask)) begin
      errors++;
      $display("FAIL: %s: %s is unknown (%b)", when, name, value[63:0]);
    end else if (idle && (value & mask) != '0) begin
      errors++;
      $display("FAIL: %s: %s is %0h, expected 0", when, name, value[63:0]);
    end
  endtask

  // Check every control output at the ports
  task automatic check_controls(input string when, input bit idle);
    check("dec_credit_o", 256'(dec_credit), $bits(dec_credit), when, idle);
    for (int t = 0; t < NUM_THREADS; t++) begin
      check($sformatf("redirect_o[%0d].valid", t), 256'(redirect[t].valid), 1, when, idle);
      check($sformatf("st_release_o[%0d]", t), 256'(st_release[t]), 3, when, idle);
    end
    check("lsu_squash_o.valid", 256'(lsu_squash.valid), 1, when, idle);
    check("ld_valid_o", 256'(ld_valid), 1, when, idle);
    check("st_valid_o", 256'(st_valid), 1, when, idle);
`ifdef RKS_FP
    check("fp_valid_o", 256'(fp_valid), 2, when, idle);
`endif
    check("pready_o", 256'(pready), 1, when, idle);
    check("pslverr_o", 256'(pslverr), 1, when, idle);
    check("cmt_valid_o", 256'(cmt_valid), COMMIT_WIDTH, when, idle);
    for (int w = 0; w < NUM_WB_TRACE; w++) begin
      check($sformatf("wb_trace_o[%0d].valid", w), 256'(wb_trace[w].valid), 1, when, idle);
    end
    check("rename_trace_o.valid", 256'(rename_trace.valid), 1, when, idle);
  endtask

  // Clock, held low until the first check in reset
  logic clock_on;
  initial clk = 1'b0;
  always #(HalfPeriod) clk = clock_on ? ~clk : 1'b0;

  initial begin
    // Hold every valid, request and interrupt input idle, payloads at zero
    clock_on = 1'b0;
    rst_n = 1'b0;
    dec_valid = '0;
    dec_uop = '0;
    ld_rsp_valid = 1'b0;
    ld_rsp = '0;
    ld_fill_pending = 1'b0;
    ld_viol_valid = 1'b0;
    ld_viol = '0;
    st_rsp_valid = 1'b0;
    st_rsp = '0;
    st_release_ready = '1;
    st_drain = '0;
    irq = '0;
`ifdef RKS_FP
    fp_rsp_valid = '0;
    fp_rsp = '0;
`endif
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;

    // Check the outputs in reset before any clock edge. A control flop without
    // an asynchronous reset is still unknown here, even if its input would be
    // known by the first edge.
    $display("INFO: reset asserted, state starts unknown, clock stopped");
    #(4 * HalfPeriod);
    check_controls("in reset before the first clock edge", 1'b1);

    // Hold reset with the clock running
    $display("INFO: clock started, reset held for %0d cycles", ResetCycles);
    clock_on = 1'b1;
    repeat (ResetCycles - 2) @(posedge clk);

    // Offer an APB read of ID in the last two reset cycles, which must not be taken
    psel = 1'b1;
    penable = 1'b1;
    paddr = AddrId;
    repeat (2) @(posedge clk);
    #0.2;
    check_controls("in reset", 1'b1);

    // Show that the simulation did start from unknown state. Payload flops
    // have no reset, so some payload bits must still be unknown here.
    unknown_bits = count_unknown({ld_req, st_req, cmt, wb_trace, prdata});
    $display("INFO: %0d payload bits unknown in reset", unknown_bits);
    if (unknown_bits == 0) begin
      errors++;
      $display("FAIL: no payload bit is unknown in reset, so the state did not start unknown");
    end

    // Release reset after an edge, as the integrator's synchronizer does, and
    // start an APB read of ID in the same cycle
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    $display("INFO: reset released");
    #0.2;
    check_controls("first cycle after reset", 1'b0);

    // Check every cycle until the read completes and a few beyond
    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(posedge clk);
      #0.2;
      check_controls($sformatf("cycle %0d after reset", cycle), 1'b0);
      if (psel && penable && pready === 1'b1) begin
        checks++;
        if (prdata !== IdValue || pslverr !== 1'b0) begin
          errors++;
          $display("FAIL: ID read gives 0x%h, error %b, expected 0x%h", prdata, pslverr, IdValue);
        end else begin
          $display("INFO: ID read in cycle %0d after reset gives 0x%h", cycle, prdata);
        end
        psel = 1'b0;
        penable = 1'b0;
      end else if (psel) begin
        penable = 1'b1;
      end
    end
    if (psel) begin
      errors++;
      $display("FAIL: the APB read of ID did not complete within %0d cycles", CheckCycles);
    end

    if (errors == 0) begin
      $display("PASS: reset from X: %0d checks, every control output known", checks);
    end else begin
      $display("FAIL: reset from X: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end
endmodule
