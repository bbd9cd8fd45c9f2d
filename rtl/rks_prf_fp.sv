// FP issue ports, tracking pipes and FP write-back

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_prf_fp
  import rks_pkg::*;
(
    input  logic                        clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  squash_t                     squash_i,
    input  ldvec_t                      ld_cancel_i,
    // Only frm is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  fp_csr_t   [NUM_THREADS-1:0] fp_csr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  issue_t    [            1:0] ex_uop_i,
    input  operands_t [            1:0] ex_opnd_i,
    output logic      [            1:0] fp_valid_o,
    output fp_req_t   [            1:0] fp_req_o,
    input  logic      [            1:0] fp_rsp_valid_i,
    input  fp_rsp_t   [            1:0] fp_rsp_i,
    output wb_t       [            1:0] wb_o,
    output wakeup_t   [            1:0] wake_o,
    output complete_t [            1:0] complete_o
);

  localparam int unsigned DEPTH0 = FP0_LATENCY;
  localparam int unsigned DEPTH1 = (FPDIV_LATENCY > FP1_LATENCY) ? FPDIV_LATENCY : FP1_LATENCY;

  typedef struct packed {
    logic   valid;
    tid_t   tid;
    robid_t robid;
    pr_t    pdst;
  } track_t;

  typedef struct packed {
    tid_t       tid;
    robid_t     robid;
    pr_t        pdst;
    xlen_t      data;
    logic [4:0] fflags;
  } fp_wb_t;

  for (genvar p = 0; p < 2; p++) begin : g_port
    localparam int unsigned DEPTH = (p == 0) ? DEPTH0 : DEPTH1;

    logic                ex_live;
    logic                req_valid_q;
    fp_req_t             req_q;
    logic                req_long_q;
    track_t  [DEPTH-1:0] track_q;
    logic                wb_valid_q;
    fp_wb_t              wb_q;
    logic                take;

    // Kill in EX by squash and cancel
    assign ex_live = ex_uop_i[p].valid && !squash_hit(
        squash_i, ex_uop_i[p].tid, ex_uop_i[p].robid
    ) && ((ex_uop_i[p].ldvec & ld_cancel_i) == '0);

    // Port flop
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_valid_q <= 1'b0;
      end else begin
        req_valid_q <= ex_live;
      end
    end

    always_ff @(posedge clk_i) begin
      req_q.tid   <= ex_uop_i[p].tid;
      req_q.robid <= ex_uop_i[p].robid;
      req_q.op    <= fp_op_e'(ex_uop_i[p].op);
      req_q.dbl   <= ex_uop_i[p].word;
      req_q.rm    <= fp_rm(ex_uop_i[p].rm, fp_csr_i[ex_uop_i[p].tid].frm);
      req_q.usign <= ex_uop_i[p].usign;
      req_q.word  <= (ex_uop_i[p].size == MEM_W);
      req_q.a     <= ex_opnd_i[p].a;
      req_q.b     <= ex_opnd_i[p].b;
      req_q.c     <= ex_opnd_i[p].c;
      req_q.pdst  <= ex_uop_i[p].pdst;
      req_long_q  <= (ex_uop_i[p].uclass == UC_FP_DIV);
    end

    assign fp_valid_o[p] = req_valid_q;
    assign fp_req_o[p]   = req_q;

    // Track each request until its result; entry k returns in k cycles
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        track_q <= '0;
      end else begin
        for (int k = 0; k < DEPTH; k++) begin
          track_t next;
          next = (k + 1 < DEPTH) ? track_q[(k+1)%DEPTH] : '0;
          if (req_valid_q) begin
            if ((p == 0) && (k == FP0_LATENCY - 1)) begin
              next.valid = 1'b1;
              next.tid   = req_q.tid;
              next.robid = req_q.robid;
              next.pdst  = req_q.pdst;
            end
            if ((p == 1) && (k == (req_long_q ? FPDIV_LATENCY : FP1_LATENCY) - 1)) begin
              next.valid = 1'b1;
              next.tid   = req_q.tid;
              next.robid = req_q.robid;
              next.pdst  = req_q.pdst;
            end
          end
          if (next.valid && squash_hit(squash_i, next.tid, next.robid)) begin
            next.valid = 1'b0;
          end
          track_q[k] <= next;
        end
      end
    end

    // Take a result only for a tracked request that is not squashed now
    assign take = fp_rsp_valid_i[p] && track_q[0].valid && !squash_hit(
        squash_i, track_q[0].tid, track_q[0].robid
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wb_valid_q <= 1'b0;
      end else begin
        wb_valid_q <= take;
      end
    end

    always_ff @(posedge clk_i) begin
      wb_q.tid    <= track_q[0].tid;
      wb_q.robid  <= track_q[0].robid;
      wb_q.pdst   <= track_q[0].pdst;
      wb_q.data   <= fp_rsp_i[p].data;
      wb_q.fflags <= fp_rsp_i[p].fflags;
    end

    always_comb begin
      wb_o[p]              = '0;
      wb_o[p].valid        = wb_valid_q && wb_q.pdst.valid;
      wb_o[p].rclass       = wb_q.pdst.rclass;
      wb_o[p].preg         = wb_q.pdst.preg;
      wb_o[p].data         = wb_q.data;

      wake_o[p]            = '0;
      wake_o[p].valid      = wb_valid_q && wb_q.pdst.valid;
      wake_o[p].rclass     = wb_q.pdst.rclass;
      wake_o[p].preg       = wb_q.pdst.preg;

      complete_o[p]        = '0;
      complete_o[p].valid  = wb_valid_q;
      complete_o[p].tid    = wb_q.tid;
      complete_o[p].robid  = wb_q.robid;
      complete_o[p].fflags = wb_q.fflags;
    end

    `RKS_ASSERT_INV(TrackedResultReturns, !track_q[0].valid || fp_rsp_valid_i[p])
    `RKS_ASSERT_INV(FpUopsCarryNoShadow, !ex_uop_i[p].valid || (ex_uop_i[p].ldvec == '0))
  end

  // Port 1 results never meet in one cycle
  `RKS_ASSERT_INV(
      Fp1NoResultCollision,
      !(g_port[1].req_valid_q && !g_port[1].req_long_q && g_port[1].track_q[FP1_LATENCY].valid))
  // Only port 1 writes the integer file
  `RKS_ASSERT_INV(
      Fp0WritesFpOnly,
      !(g_port[0].wb_valid_q && g_port[0].wb_q.pdst.valid) || (g_port[0].wb_q.pdst.rclass == RC_FP))

endmodule
