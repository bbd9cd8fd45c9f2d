// Integer execution units

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_exu
  import rks_pkg::*;
(
    input  logic                    clk_i,
    // The assertions sample the asynchronous reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  squash_t                 squash_i,
    input  ldvec_t                  ld_cancel_i,
    // Memory, FP and scheduling fields of the payload are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t                  rr_uop_i,
    input  issue_t    [NUM_ALU-1:0] ex_uop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  operands_t [NUM_ALU-1:0] ex_opnd_i,
    output wb_t       [NUM_ALU-1:0] wb_o,
    output complete_t [NUM_ALU-1:0] complete_o,
    output br_res_t                 br_ex_o,
    output br_res_t                 br_res_o,
    output csr_req_t                csr_req_o,
    input  csr_rsp_t                csr_rsp_i
);

  localparam int unsigned ALU0 = 0;
  localparam int unsigned ALU1 = 1;
  localparam int unsigned ALU2 = 2;
  localparam int unsigned ZIMM_LSB = 12;
  localparam int unsigned ZIMM_W = 5;

  logic      [NUM_ALU-1:0] live;
  logic      [NUM_ALU-1:0] killed;
  logic      [NUM_ALU-1:0] alu_valid;
  xlen_t     [NUM_ALU-1:0] operand_b;
  xlen_t     [NUM_ALU-1:0] alu_result;

  xlen_t                   link;
  xlen_t                   npc;
  logic                    mispredict;
  logic                    is_cti;
  logic                    is_jump;
  logic                    is_csr;
  logic                    is_sys;
  logic      [ ZIMM_W-1:0] zimm;
  sys_op_e                 sys_op;
  csr_op_e                 csr_op;

  logic                    mul_start;
  logic                    mul_valid;
  tid_t                    mul_tid;
  robid_t                  mul_robid;
  pr_t                     mul_pdst;
  ldvec_t                  mul_ldvec;
  xlen_t                   mul_result;

  logic                    div_start;
  logic                    div_busy;
  logic                    div_valid;
  tid_t                    div_tid;
  robid_t                  div_robid;
  pr_t                     div_pdst;
  xlen_t                   div_result;

  logic                    alu2_single;
  logic                    mul_killed;
  logic                    div_killed;

  wb_t       [NUM_ALU-1:0] wb_d;
  wb_t       [NUM_ALU-1:0] wb_q;
  complete_t [NUM_ALU-1:0] cmp_d;
  complete_t [NUM_ALU-1:0] cmp_q;
  br_res_t                 br_res_d;
  br_res_t                 br_res_q;

  // Kill uops in EX by squash or load-shadow cancel. Both only drop the next
  // state of the WB flops, so no output waits for the squash compare.
  for (genvar k = 0; k < NUM_ALU; k++) begin : g_lane
    assign live[k] = ex_uop_i[k].valid && ((ex_uop_i[k].ldvec & ld_cancel_i) == '0);
    assign killed[k] = squash_hit(squash_i, ex_uop_i[k].tid, ex_uop_i[k].robid);

    assign alu_valid[k] = live[k] && (ex_uop_i[k].uclass == UC_ALU);
    assign operand_b[k] = ex_uop_i[k].imm_valid ? ex_opnd_i[k].c : ex_opnd_i[k].b;

    rks_exu_alu u_alu (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (alu_valid[k]),
        .op_i    (ex_uop_i[k].op),
        .word_i  (ex_uop_i[k].word),
        .a_i     (ex_opnd_i[k].a),
        .b_i     (operand_b[k]),
        .imm_i   (ex_opnd_i[k].c),
        .pc_i    (ex_uop_i[k].pc),
        .result_o(alu_result[k])
    );
  end

  // ---------------------------------------------------------------------------
  // ALU0: branches, jumps, CSR and system uops
  // ---------------------------------------------------------------------------
  assign is_cti  = ex_uop_i[ALU0].uclass inside {UC_BRANCH, UC_JAL, UC_JALR};
  assign is_jump = ex_uop_i[ALU0].uclass inside {UC_JAL, UC_JALR};
  assign is_csr  = ex_uop_i[ALU0].uclass == UC_CSR;
  assign is_sys  = ex_uop_i[ALU0].uclass == UC_SYSTEM;
  assign sys_op  = sys_op_e'(ex_uop_i[ALU0].op);
  assign csr_op  = csr_op_e'(ex_uop_i[ALU0].op);
  assign zimm    = ex_uop_i[ALU0].imm[ZIMM_LSB+:ZIMM_W];

  rks_exu_branch u_branch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rr_pc_i      (rr_uop_i.pc),
      .rr_imm_i     (rr_uop_i.imm),
      .rr_rvc_i     (rr_uop_i.rvc),
      .rr_pred_npc_i(rr_uop_i.pred_npc),
      .valid_i      (ex_uop_i[ALU0].valid && is_cti),
      .uclass_i     (ex_uop_i[ALU0].uclass),
      .op_i         (ex_uop_i[ALU0].op),
      .a_i          (ex_opnd_i[ALU0].a),
      .b_i          (ex_opnd_i[ALU0].b),
      .imm_i        (ex_opnd_i[ALU0].c),
      .pred_npc_i   (ex_uop_i[ALU0].pred_npc),
      .link_o       (link),
      .npc_o        (npc),
      .mispredict_o (mispredict)
  );

  // Access the thread's CSR file in EX. CSRRS and CSRRC with x0 or a zero
  // zimm do not write. rks_rob drops a write that the squash of this cycle
  // kills.
  always_comb begin
    csr_req_o       = '0;
    csr_req_o.valid = ex_uop_i[ALU0].valid && is_csr;
    csr_req_o.tid   = ex_uop_i[ALU0].tid;
    csr_req_o.addr  = ex_uop_i[ALU0].imm[11:0];
    csr_req_o.op    = csr_op;
    if (ex_uop_i[ALU0].imm_valid) begin
      csr_req_o.operand = XLEN'(zimm);
      csr_req_o.write   = (csr_op == CSR_RW) || (zimm != '0);
    end else begin
      csr_req_o.operand = ex_opnd_i[ALU0].a;
      csr_req_o.write   = (csr_op == CSR_RW) || ex_uop_i[ALU0].psrc1.valid;
    end
  end

  // Complete ALU0
  always_comb begin
    cmp_d[ALU0]       = '0;
    cmp_d[ALU0].valid = live[ALU0] && !killed[ALU0];
    cmp_d[ALU0].tid   = ex_uop_i[ALU0].tid;
    cmp_d[ALU0].robid = ex_uop_i[ALU0].robid;
    if (is_csr && csr_rsp_i.illegal) begin
      cmp_d[ALU0].exc_valid = 1'b1;
      cmp_d[ALU0].exc_cause = EXC_ILLEGAL_INSN;
    end else if (is_sys && (sys_op == SYS_ECALL)) begin
      cmp_d[ALU0].exc_valid = 1'b1;
      cmp_d[ALU0].exc_cause = EXC_ECALL_M;
    end else if (is_sys && (sys_op == SYS_EBREAK)) begin
      cmp_d[ALU0].exc_valid = 1'b1;
      cmp_d[ALU0].exc_cause = EXC_BREAKPOINT;
      cmp_d[ALU0].tval      = ex_uop_i[ALU0].pc;
    end

    wb_d[ALU0]        = '0;
    wb_d[ALU0].valid  = cmp_d[ALU0].valid && ex_uop_i[ALU0].pdst.valid && !cmp_d[ALU0].exc_valid;
    wb_d[ALU0].rclass = RC_INT;
    wb_d[ALU0].preg   = ex_uop_i[ALU0].pdst.preg;
    if (is_jump) begin
      wb_d[ALU0].data = link;
    end else if (is_csr) begin
      wb_d[ALU0].data = csr_rsp_i.rdata;
    end else begin
      wb_d[ALU0].data = alu_result[ALU0];
    end
  end

  // Resolve every branch and jump, correct ones too, so that the checkpoint
  // is released. rks_rob forms the squash from br_ex_o in this cycle and
  // ignores a branch that its own squash kills.
  always_comb begin
    br_ex_o            = '0;
    br_ex_o.valid      = ex_uop_i[ALU0].valid && is_cti;
    br_ex_o.tid        = ex_uop_i[ALU0].tid;
    br_ex_o.robid      = ex_uop_i[ALU0].robid;
    br_ex_o.mispredict = mispredict;
    br_ex_o.target     = npc;
    br_ex_o.ckpt_valid = ex_uop_i[ALU0].ckpt_valid;
    br_ex_o.ckpt_id    = ex_uop_i[ALU0].ckpt_id;
    br_ex_o.lq_tail    = ex_uop_i[ALU0].lq_idx;
    br_ex_o.sq_tail    = ex_uop_i[ALU0].sq_idx;
  end

  // Register the resolution for the units that act in the squash cycle
  always_comb begin
    br_res_d       = br_ex_o;
    br_res_d.valid = br_ex_o.valid && !killed[ALU0];
  end

  // ---------------------------------------------------------------------------
  // ALU1
  // ---------------------------------------------------------------------------
  always_comb begin
    cmp_d[ALU1]       = '0;
    cmp_d[ALU1].valid = live[ALU1] && !killed[ALU1];
    cmp_d[ALU1].tid   = ex_uop_i[ALU1].tid;
    cmp_d[ALU1].robid = ex_uop_i[ALU1].robid;

    wb_d[ALU1]        = '0;
    wb_d[ALU1].valid  = cmp_d[ALU1].valid && ex_uop_i[ALU1].pdst.valid;
    wb_d[ALU1].rclass = RC_INT;
    wb_d[ALU1].preg   = ex_uop_i[ALU1].pdst.preg;
    wb_d[ALU1].data   = alu_result[ALU1];
  end

  // ---------------------------------------------------------------------------
  // ALU2: single-cycle ops, multiplier and divider share one WB flop
  // ---------------------------------------------------------------------------
  // The multiplier and divider drop a uop killed in EX themselves
  assign mul_start   = ex_uop_i[ALU2].valid && (ex_uop_i[ALU2].uclass == UC_MUL);
  assign div_start   = ex_uop_i[ALU2].valid && (ex_uop_i[ALU2].uclass == UC_DIV);
  assign alu2_single = ex_uop_i[ALU2].valid && !(ex_uop_i[ALU2].uclass inside {UC_MUL, UC_DIV});

  rks_exu_mul u_mul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .squash_i   (squash_i),
      .ld_cancel_i(ld_cancel_i),
      .valid_i    (mul_start),
      .op_i       (ex_uop_i[ALU2].op),
      .word_i     (ex_uop_i[ALU2].word),
      .tid_i      (ex_uop_i[ALU2].tid),
      .robid_i    (ex_uop_i[ALU2].robid),
      .pdst_i     (ex_uop_i[ALU2].pdst),
      .ldvec_i    (ex_uop_i[ALU2].ldvec),
      .a_i        (ex_opnd_i[ALU2].a),
      .b_i        (ex_opnd_i[ALU2].b),
      .valid_o    (mul_valid),
      .tid_o      (mul_tid),
      .robid_o    (mul_robid),
      .pdst_o     (mul_pdst),
      .ldvec_o    (mul_ldvec),
      .result_o   (mul_result)
  );

  rks_exu_div u_div (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .squash_i(squash_i),
      .start_i (div_start),
      .op_i    (ex_uop_i[ALU2].op),
      .word_i  (ex_uop_i[ALU2].word),
      .tid_i   (ex_uop_i[ALU2].tid),
      .robid_i (ex_uop_i[ALU2].robid),
      .pdst_i  (ex_uop_i[ALU2].pdst),
      .a_i     (ex_opnd_i[ALU2].a),
      .b_i     (ex_opnd_i[ALU2].b),
      .busy_o  (div_busy),
      .valid_o (div_valid),
      .tid_o   (div_tid),
      .robid_o (div_robid),
      .pdst_o  (div_pdst),
      .result_o(div_result)
  );

  // Select the ALU2 result that lands this cycle. The scheduler's write slots
  // make the three sources exclusive, so the select uses their flops only and
  // each source's kill is found beside it.
  assign mul_killed = squash_hit(squash_i, mul_tid, mul_robid) || ((mul_ldvec & ld_cancel_i) != '0);
  assign div_killed = squash_hit(squash_i, div_tid, div_robid);

  always_comb begin
    cmp_d[ALU2]       = '0;
    wb_d[ALU2]        = '0;
    wb_d[ALU2].rclass = RC_INT;
    if (mul_valid) begin
      cmp_d[ALU2].valid = !mul_killed;
      cmp_d[ALU2].tid   = mul_tid;
      cmp_d[ALU2].robid = mul_robid;
      wb_d[ALU2].valid  = !mul_killed && mul_pdst.valid;
      wb_d[ALU2].preg   = mul_pdst.preg;
      wb_d[ALU2].data   = mul_result;
    end else if (div_valid) begin
      cmp_d[ALU2].valid = !div_killed;
      cmp_d[ALU2].tid   = div_tid;
      cmp_d[ALU2].robid = div_robid;
      wb_d[ALU2].valid  = !div_killed && div_pdst.valid;
      wb_d[ALU2].preg   = div_pdst.preg;
      wb_d[ALU2].data   = div_result;
    end else begin
      cmp_d[ALU2].valid = alu2_single && live[ALU2] && !killed[ALU2];
      cmp_d[ALU2].tid   = ex_uop_i[ALU2].tid;
      cmp_d[ALU2].robid = ex_uop_i[ALU2].robid;
      wb_d[ALU2].valid  = cmp_d[ALU2].valid && ex_uop_i[ALU2].pdst.valid;
      wb_d[ALU2].preg   = ex_uop_i[ALU2].pdst.preg;
      wb_d[ALU2].data   = alu_result[ALU2];
    end
  end

  // ---------------------------------------------------------------------------
  // WB flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_q     <= '0;
      cmp_q    <= '0;
      br_res_q <= '0;
    end else begin
      wb_q     <= wb_d;
      cmp_q    <= cmp_d;
      br_res_q <= br_res_d;
    end
  end

  // A uop in WB in the squash cycle still writes. Its register stays its own
  // until the end of that cycle.
  assign wb_o       = wb_q;
  assign complete_o = cmp_q;
  assign br_res_o   = br_res_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `RKS_ASSERT_INV(Alu2OneResult, $onehot0({alu2_single, mul_valid, div_valid}))
  `RKS_ASSERT(DivNotStartedWhenBusy, div_start |-> !div_busy)
  `RKS_ASSERT(
      Alu0Classes,
      ex_uop_i[ALU0].valid |-> (ex_uop_i[ALU0].uclass inside {UC_ALU, UC_BRANCH, UC_JAL, UC_JALR, UC_CSR, UC_SYSTEM}))
  `RKS_ASSERT(Alu1Classes, ex_uop_i[ALU1].valid |-> (ex_uop_i[ALU1].uclass == UC_ALU))
  `RKS_ASSERT(Alu2Classes,
              ex_uop_i[ALU2].valid |-> (ex_uop_i[ALU2].uclass inside {UC_ALU, UC_MUL, UC_DIV}))
  `RKS_ASSERT(
      Alu0NotSpeculative,
      ex_uop_i[ALU0].valid && !(ex_uop_i[ALU0].uclass == UC_ALU) |-> (ex_uop_i[ALU0].ldvec == '0))
  `RKS_ASSERT(
      DivNotSpeculative,
      (ex_uop_i[ALU2].valid && (ex_uop_i[ALU2].uclass == UC_DIV)) |-> (ex_uop_i[ALU2].ldvec == '0))
  `RKS_ASSERT(MulIntDestination, (mul_valid && mul_pdst.valid) |-> (mul_pdst.rclass == RC_INT))
  `RKS_ASSERT(DivIntDestination, (div_valid && div_pdst.valid) |-> (div_pdst.rclass == RC_INT))
  `RKS_ASSERT(
      IntDestination,
      (ex_uop_i[ALU0].valid && ex_uop_i[ALU0].pdst.valid) |-> (ex_uop_i[ALU0].pdst.rclass == RC_INT))

endmodule
