// Load and store ports, load results and store completion

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_prf_mem
  import rks_pkg::*;
(
    input  logic                        clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  squash_t                     squash_i,
    input  ldvec_t                      ld_cancel_i,
    // Only the fields each port sends are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t                      ex_load_i,
    input  operands_t                   ex_load_opnd_i,
    input  issue_t                      ex_store_i,
    input  operands_t                   ex_store_opnd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        ld_valid_o,
    output load_req_t                   ld_req_o,
    input  logic                        ld_rsp_valid_i,
    input  load_rsp_t                   ld_rsp_i,
    input  logic                        ld_viol_valid_i,
    input  load_viol_t                  ld_viol_i,
    output logic                        st_valid_o,
    output store_req_t                  st_req_o,
    input  logic                        st_rsp_valid_i,
    input  store_rsp_t                  st_rsp_i,
    output wb_t                         ld_wb_o,
    output wakeup_t                     ld_wake_o,
    output complete_t                   ld_complete_o,
    output complete_t                   st_complete_o,
    output refetch_t                    refetch_o,
    // Write ports are read by assertions only, and their data not at all
    /* verilator lint_off UNUSEDSIGNAL */
    input  wb_t        [NUM_INT_WR-1:0] int_wr_i,
    input  wb_t        [ NUM_FP_WR-1:0] fp_wr_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NUM_LQ = NUM_THREADS * LQ_PER_THREAD;
  localparam int unsigned NUM_SQ = NUM_THREADS * SQ_PER_THREAD;
  localparam int unsigned LQ_W = $clog2(NUM_LQ);
  localparam int unsigned SQ_W = $clog2(NUM_SQ);

  // ---------------------------------------------------------------------------
  // Port flops
  // ---------------------------------------------------------------------------
  logic       ex_load_live;
  logic       ex_store_live;
  logic       ld_valid_q;
  load_req_t  ld_req_q;
  logic       st_valid_q;
  store_req_t st_req_q;

  // Kill in EX by squash and cancel
  assign ex_load_live = ex_load_i.valid && !squash_hit(
      squash_i, ex_load_i.tid, ex_load_i.robid
  ) && ((ex_load_i.ldvec & ld_cancel_i) == '0);
  assign ex_store_live = ex_store_i.valid && !squash_hit(
      squash_i, ex_store_i.tid, ex_store_i.robid
  ) && ((ex_store_i.ldvec & ld_cancel_i) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_valid_q <= 1'b0;
      st_valid_q <= 1'b0;
    end else begin
      ld_valid_q <= ex_load_live;
      st_valid_q <= ex_store_live;
    end
  end

  always_ff @(posedge clk_i) begin
    ld_req_q.tid         <= ex_load_i.tid;
    ld_req_q.robid       <= ex_load_i.robid;
    ld_req_q.lq_idx      <= ex_load_i.lq_idx;
    ld_req_q.sq_idx      <= ex_load_i.sq_idx - sq_idx_t'(1);
    ld_req_q.sq_any      <= ex_load_i.sq_any;
    ld_req_q.base        <= ex_load_opnd_i.a;
    ld_req_q.imm         <= ex_load_i.imm;
    ld_req_q.size        <= ex_load_i.size;
    ld_req_q.usign       <= ex_load_i.usign;
    ld_req_q.amo         <= (ex_load_i.uclass == UC_AMO);
    ld_req_q.amo_op      <= amo_op_e'(ex_load_i.op);
    ld_req_q.amo_operand <= ex_load_opnd_i.b;
    ld_req_q.pdst        <= ex_load_i.pdst;

    st_req_q.data_part   <= ex_store_i.store_data;
    st_req_q.tid         <= ex_store_i.tid;
    st_req_q.robid       <= ex_store_i.robid;
    st_req_q.sq_idx      <= ex_store_i.sq_idx;
    st_req_q.base        <= ex_store_opnd_i.a;
    st_req_q.imm         <= ex_store_i.imm;
    st_req_q.size        <= ex_store_i.size;
    st_req_q.data        <= ex_store_opnd_i.b;
  end

  assign ld_valid_o = ld_valid_q;
  assign ld_req_o   = ld_req_q;
  assign st_valid_o = st_valid_q;
  assign st_req_o   = st_req_q;

  // ---------------------------------------------------------------------------
  // Load table, indexed by thread and LQ entry
  // ---------------------------------------------------------------------------
  // live: result still expected. known: issued and not squashed, kept after
  // completion so that a later memory-order violation still finds the ROB id.
  logic   [NUM_LQ-1:0] lq_live_q;
  logic   [NUM_LQ-1:0] lq_known_q;
  robid_t [NUM_LQ-1:0] lq_robid_q;
  pr_t    [NUM_LQ-1:0] lq_pdst_q;
  logic   [NUM_LQ-1:0] lq_amo_q;
  logic   [NUM_LQ-1:0] lq_box_q;

  logic   [  LQ_W-1:0] lq_issue_idx;
  logic   [  LQ_W-1:0] lq_rsp_idx;
  logic   [  LQ_W-1:0] lq_viol_idx;
  logic                rsp_take;
  logic                rsp_done;

  assign lq_issue_idx = LQ_W'({ld_req_q.tid, ld_req_q.lq_idx});
  assign lq_rsp_idx = LQ_W'({ld_rsp_i.tid, ld_rsp_i.lq_idx});
  assign lq_viol_idx = LQ_W'({ld_viol_i.tid, ld_viol_i.lq_idx});

  // Take a response only for a live load that is not squashed now
  assign rsp_take = ld_rsp_valid_i && lq_live_q[lq_rsp_idx] && !squash_hit(
      squash_i, ld_rsp_i.tid, lq_robid_q[lq_rsp_idx]
  );
  assign rsp_done = rsp_take && ((ld_rsp_i.kind != LD_MISS) || ld_rsp_i.exc_valid);

  for (genvar e = 0; e < NUM_LQ; e++) begin : g_lq
    logic   issue;
    robid_t robid_d;
    logic   killed;

    assign issue   = ld_valid_q && (lq_issue_idx == LQ_W'(e));
    assign robid_d = issue ? ld_req_q.robid : lq_robid_q[e];
    assign killed  = squash_hit(squash_i, tid_t'(e / LQ_PER_THREAD), robid_d);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lq_live_q[e]  <= 1'b0;
        lq_known_q[e] <= 1'b0;
      end else begin
        if (killed) begin
          lq_live_q[e]  <= 1'b0;
          lq_known_q[e] <= 1'b0;
        end else if (issue) begin
          lq_live_q[e]  <= 1'b1;
          lq_known_q[e] <= 1'b1;
        end else if (rsp_done && (lq_rsp_idx == LQ_W'(e))) begin
          lq_live_q[e] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (issue) begin
        lq_robid_q[e] <= ld_req_q.robid;
        lq_pdst_q[e]  <= ld_req_q.pdst;
        lq_amo_q[e]   <= ld_req_q.amo;
        lq_box_q[e]   <= (ld_req_q.pdst.rclass == RC_FP) && (ld_req_q.size == MEM_W);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Load WB flop
  // ---------------------------------------------------------------------------
  typedef struct packed {
    tid_t       tid;
    robid_t     robid;
    pr_t        pdst;
    xlen_t      data;
    logic       exc_valid;
    exc_cause_e exc_cause;
    xlen_t      tval;
    logic       wake;
  } load_wb_t;

  logic     ld_wb_valid_q;
  load_wb_t ld_wb_q;
  xlen_t    ld_data;

  // NaN-box a single-precision FP load
  assign ld_data = lq_box_q[lq_rsp_idx] ? {32'hFFFF_FFFF, ld_rsp_i.data[31:0]} : ld_rsp_i.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_wb_valid_q <= 1'b0;
    end else begin
      ld_wb_valid_q <= rsp_done;
    end
  end

  always_ff @(posedge clk_i) begin
    ld_wb_q.tid       <= ld_rsp_i.tid;
    ld_wb_q.robid     <= lq_robid_q[lq_rsp_idx];
    ld_wb_q.pdst      <= lq_pdst_q[lq_rsp_idx];
    ld_wb_q.data      <= ld_data;
    ld_wb_q.exc_valid <= ld_rsp_i.exc_valid;
    ld_wb_q.exc_cause <= ld_rsp_i.exc_cause;
    ld_wb_q.tval      <= ld_rsp_i.tval;
    // Fills and AMO results wake their consumers here
    ld_wb_q.wake      <= (ld_rsp_i.kind == LD_FILL) || lq_amo_q[lq_rsp_idx];
  end

  always_comb begin
    ld_wb_o                 = '0;
    ld_wb_o.valid           = ld_wb_valid_q && ld_wb_q.pdst.valid;
    ld_wb_o.rclass          = ld_wb_q.pdst.rclass;
    ld_wb_o.preg            = ld_wb_q.pdst.preg;
    ld_wb_o.data            = ld_wb_q.data;

    ld_wake_o               = '0;
    ld_wake_o.valid         = ld_wb_valid_q && ld_wb_q.pdst.valid && ld_wb_q.wake;
    ld_wake_o.rclass        = ld_wb_q.pdst.rclass;
    ld_wake_o.preg          = ld_wb_q.pdst.preg;

    ld_complete_o           = '0;
    ld_complete_o.valid     = ld_wb_valid_q;
    ld_complete_o.tid       = ld_wb_q.tid;
    ld_complete_o.robid     = ld_wb_q.robid;
    ld_complete_o.exc_valid = ld_wb_q.exc_valid;
    ld_complete_o.exc_cause = ld_wb_q.exc_cause;
    ld_complete_o.tval      = ld_wb_q.tval;
  end

  // ---------------------------------------------------------------------------
  // Memory-order violation to ROB id
  // ---------------------------------------------------------------------------
  refetch_t refetch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refetch_q <= '0;
    end else begin
      refetch_q.valid <= ld_viol_valid_i && lq_known_q[lq_viol_idx] && !squash_hit(
          squash_i, ld_viol_i.tid, lq_robid_q[lq_viol_idx]
      );
      refetch_q.tid <= ld_viol_i.tid;
      refetch_q.robid <= lq_robid_q[lq_viol_idx];
    end
  end

  assign refetch_o = refetch_q;

  // ---------------------------------------------------------------------------
  // Store table, indexed by thread and SQ entry
  // ---------------------------------------------------------------------------
  logic   [NUM_SQ-1:0] sq_live_q;
  logic   [NUM_SQ-1:0] sq_addr_q;
  logic   [NUM_SQ-1:0] sq_data_q;
  robid_t [NUM_SQ-1:0] sq_robid_q;

  logic   [  SQ_W-1:0] sq_issue_idx;
  logic   [  SQ_W-1:0] sq_rsp_idx;
  logic                sq_rsp_take;
  logic                sq_rsp_data;
  logic                sq_rsp_complete;
  logic   [NUM_SQ-1:0] sq_pending;
  logic   [NUM_SQ-1:0] sq_killed;
  logic                sq_pick_valid;
  logic   [  SQ_W-1:0] sq_pick_idx;

  assign sq_issue_idx = SQ_W'({st_req_q.tid, st_req_q.sq_idx});
  assign sq_rsp_idx = SQ_W'({st_rsp_i.tid, st_rsp_i.sq_idx});

  // Take an address response only for a live store that is not squashed now
  assign sq_rsp_take = st_rsp_valid_i && sq_live_q[sq_rsp_idx] && !squash_hit(
      squash_i, st_rsp_i.tid, sq_robid_q[sq_rsp_idx]
  );
  assign sq_rsp_data = sq_data_q[sq_rsp_idx] ||
                       (st_valid_q && st_req_q.data_part && (sq_issue_idx == sq_rsp_idx));
  assign sq_rsp_complete = sq_rsp_take && (st_rsp_i.exc_valid || sq_rsp_data);

  // Pick one store whose data part issued after its address response
  assign sq_pending = sq_live_q & sq_addr_q & sq_data_q & ~sq_killed;

  always_comb begin
    sq_pick_valid = 1'b0;
    sq_pick_idx   = '0;
    for (int e = NUM_SQ - 1; e >= 0; e--) begin
      if (sq_pending[e]) begin
        sq_pick_valid = 1'b1;
        sq_pick_idx   = SQ_W'(e);
      end
    end
  end

  for (genvar e = 0; e < NUM_SQ; e++) begin : g_sq
    logic   issue;
    logic   rsp;
    logic   done;
    robid_t robid_d;
    logic   killed;

    assign issue = st_valid_q && (sq_issue_idx == SQ_W'(e));
    assign rsp = sq_rsp_take && (sq_rsp_idx == SQ_W'(e));
    assign done    = (rsp && sq_rsp_complete) ||
                     (!sq_rsp_complete && sq_pick_valid && (sq_pick_idx == SQ_W'(e)));
    assign robid_d = (issue && !sq_live_q[e]) ? st_req_q.robid : sq_robid_q[e];
    assign killed = squash_hit(squash_i, tid_t'(e / SQ_PER_THREAD), robid_d);
    assign sq_killed[e] = killed;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_live_q[e] <= 1'b0;
        sq_addr_q[e] <= 1'b0;
        sq_data_q[e] <= 1'b0;
      end else if (killed || done) begin
        sq_live_q[e] <= 1'b0;
        sq_addr_q[e] <= 1'b0;
        sq_data_q[e] <= 1'b0;
      end else begin
        if (issue) begin
          sq_live_q[e] <= 1'b1;
          if (st_req_q.data_part) begin
            sq_data_q[e] <= 1'b1;
          end
          if (!sq_live_q[e]) begin
            sq_addr_q[e] <= 1'b0;
            sq_data_q[e] <= st_req_q.data_part;
          end
        end
        if (rsp) begin
          sq_addr_q[e] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (issue && !sq_live_q[e]) begin
        sq_robid_q[e] <= st_req_q.robid;
      end
    end

    `RKS_ASSERT_INV(StoreRobIdStable, !(issue && sq_live_q[e]) || (st_req_q.robid == sq_robid_q[e]))
  end

  // ---------------------------------------------------------------------------
  // Store completion flop
  // ---------------------------------------------------------------------------
  logic      st_complete_valid_q;
  complete_t st_complete_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_complete_valid_q <= 1'b0;
    end else begin
      st_complete_valid_q <= sq_rsp_complete || sq_pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sq_rsp_complete) begin
      st_complete_q.tid       <= st_rsp_i.tid;
      st_complete_q.robid     <= sq_robid_q[sq_rsp_idx];
      st_complete_q.exc_valid <= st_rsp_i.exc_valid;
      st_complete_q.exc_cause <= st_rsp_i.exc_cause;
      st_complete_q.tval      <= st_rsp_i.tval;
    end else begin
      st_complete_q.tid       <= tid_t'(sq_pick_idx[SQ_W-1:SQ_IDX_W]);
      st_complete_q.robid     <= sq_robid_q[sq_pick_idx];
      st_complete_q.exc_valid <= 1'b0;
      st_complete_q.exc_cause <= EXC_INSN_MISALIGNED;
      st_complete_q.tval      <= '0;
    end
    st_complete_q.valid  <= 1'b0;
    st_complete_q.fflags <= '0;
  end

  always_comb begin
    st_complete_o        = st_complete_q;
    st_complete_o.valid  = st_complete_valid_q;
    st_complete_o.fflags = '0;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `RKS_ASSERT_INV(LoadIssueToFreeEntry, !ld_valid_q || !lq_live_q[lq_issue_idx])
  `RKS_ASSERT_INV(
      MemUopsCarryNoShadow,
      !(ex_load_i.valid || ex_store_i.valid) || (((ex_load_i.valid ? ex_load_i.ldvec : '0) | (ex_store_i.valid ? ex_store_i.ldvec : '0)) == '0))

  // No other port writes the destination of a live load
  for (genvar e = 0; e < NUM_LQ; e++) begin : g_lq_chk
    for (genvar w = 0; w < NUM_INT_WR; w++) begin : g_int
      if (w != 3) begin : g_other
        `RKS_ASSERT_INV(NoWriteToLiveLoadDst,
                        !(lq_live_q[e] && lq_pdst_q[e].valid && int_wr_i[w].valid &&
                          (lq_pdst_q[e].rclass == RC_INT) &&
                          (lq_pdst_q[e].preg == int_wr_i[w].preg)))
      end
    end
    for (genvar w = 0; w < NUM_FP_WR; w++) begin : g_fp
      if (w != 2) begin : g_other
        `RKS_ASSERT_INV(NoWriteToLiveLoadDst,
                        !(lq_live_q[e] && lq_pdst_q[e].valid && fp_wr_i[w].valid &&
                          (lq_pdst_q[e].rclass == RC_FP) &&
                          (lq_pdst_q[e].preg == fp_wr_i[w].preg)))
      end
    end
  end

endmodule
