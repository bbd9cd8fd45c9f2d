// Register files, scoreboard, read ports and bypass

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_prf
  import rks_pkg::*;
(
    input  logic                                    clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  squash_t                                 squash_i,
    input  rn_uop_t    [     RENAME_WIDTH-1:0]      ds_uop_i,
    output src_rdy_t   [     RENAME_WIDTH-1:0][2:0] ds_rdy_o,
    input  wakeup_t    [         NUM_WAKE-1:0]      wakeup_i,
    output wakeup_t    [    NUM_LATE_WAKE-1:0]      late_wakeup_o,
    input  ldvec_t                                  ld_clear_i,
    input  ldvec_t                                  ld_cancel_i,
    input  issue_t     [        NUM_PORTS-1:0]      iss_i,
    output issue_t     [          NUM_ALU-1:0]      ex_uop_o,
    output operands_t  [          NUM_ALU-1:0]      ex_opnd_o,
    input  wb_t        [          NUM_ALU-1:0]      exu_wb_i,
    output logic                                    ld_valid_o,
    output load_req_t                               ld_req_o,
    input  logic                                    ld_rsp_valid_i,
    input  load_rsp_t                               ld_rsp_i,
    input  logic                                    ld_viol_valid_i,
    input  load_viol_t                              ld_viol_i,
    output logic                                    st_valid_o,
    output store_req_t                              st_req_o,
    input  logic                                    st_rsp_valid_i,
    input  store_rsp_t                              st_rsp_i,
`ifdef RKS_FP
    input  fp_csr_t    [      NUM_THREADS-1:0]      fp_csr_i,
    output logic       [                  1:0]      fp_valid_o,
    output fp_req_t    [                  1:0]      fp_req_o,
    input  logic       [                  1:0]      fp_rsp_valid_i,
    input  fp_rsp_t    [                  1:0]      fp_rsp_i,
`endif
    output complete_t  [NUM_PORTS-NUM_ALU-1:0]      complete_o,
    output refetch_t                                refetch_o,
    output wb_t        [     NUM_WB_TRACE-1:0]      wb_trace_o
);

  localparam int unsigned NUM_SRC = 3;
  localparam int unsigned NUM_REQ = NUM_PORTS - NUM_ALU;
  localparam int unsigned NUM_SB_RD = RENAME_WIDTH * NUM_SRC;
  localparam int unsigned NUM_SET = NUM_WAKE + NUM_LATE_WAKE;
  localparam int unsigned LOAD_WB = 3;  // level-1 index of the load WB flop
  localparam int unsigned INT_WR_LD = 3;
  localparam int unsigned INT_WR_FP1 = 4;
  localparam int unsigned FP_WR_FP0 = 0;
  localparam int unsigned FP_WR_FP1 = 1;
  localparam int unsigned FP_WR_LD = 2;
  localparam int unsigned REQ_LOAD = 0;
  localparam int unsigned REQ_STORE = 1;
  localparam int unsigned SLICE_W = 16;  // bits of the data word per register-file and operand slice

  // ---------------------------------------------------------------------------
  // Write ports
  // ---------------------------------------------------------------------------
  wb_t       [NUM_INT_WR-1:0] int_wr;
  wb_t       [ NUM_FP_WR-1:0] fp_wr;
  wb_t                        ld_wb;
  wakeup_t                    ld_wake;
  complete_t                  ld_complete;
  complete_t                  st_complete;
  wb_t       [           1:0] fp_wb;
  wakeup_t   [           1:0] fp_wake;
  complete_t [           1:0] fp_complete;

  always_comb begin
    int_wr = '0;
    fp_wr  = '0;
    for (int k = 0; k < NUM_ALU; k++) begin
      int_wr[k] = exu_wb_i[k];
    end
    int_wr[INT_WR_LD]       = ld_wb;
    int_wr[INT_WR_LD].valid = ld_wb.valid && (ld_wb.rclass == RC_INT);
    if (HAS_FP) begin
      int_wr[INT_WR_FP1%NUM_INT_WR]       = fp_wb[1];
      int_wr[INT_WR_FP1%NUM_INT_WR].valid = fp_wb[1].valid && (fp_wb[1].rclass == RC_INT);
      fp_wr[FP_WR_FP0]                    = fp_wb[0];
      fp_wr[FP_WR_FP1]                    = fp_wb[1];
      fp_wr[FP_WR_FP1].valid              = fp_wb[1].valid && (fp_wb[1].rclass == RC_FP);
      fp_wr[FP_WR_LD]                     = ld_wb;
      fp_wr[FP_WR_LD].valid               = ld_wb.valid && (ld_wb.rclass == RC_FP);
    end
  end

  // Trace every write: integer ports, then FP ports
  always_comb begin
    wb_trace_o = '0;
    for (int j = 0; j < NUM_INT_WR; j++) begin
      wb_trace_o[j] = int_wr[j];
    end
    for (int j = NUM_INT_WR; j < NUM_WB_TRACE; j++) begin
      wb_trace_o[j] = fp_wr[(j-NUM_INT_WR)%NUM_FP_WR];
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  wakeup_t  [     NUM_SET-1:0] sb_wake;
  pr_t      [RENAME_WIDTH-1:0] sb_ds_dst;
  preg_t    [   NUM_SB_RD-1:0] sb_raddr;
  src_rdy_t [   NUM_SB_RD-1:0] sb_int_rdata;
  src_rdy_t [   NUM_SB_RD-1:0] sb_fp_rdata;

  always_comb begin
    for (int w = 0; w < NUM_WAKE; w++) begin
      sb_wake[w] = wakeup_i[w];
    end
    for (int w = 0; w < NUM_LATE_WAKE; w++) begin
      sb_wake[NUM_WAKE+w] = late_wakeup_o[w];
    end
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      sb_ds_dst[k]          = ds_uop_i[k].pdst;
      sb_ds_dst[k].valid    = ds_uop_i[k].valid && ds_uop_i[k].pdst.valid;
      sb_raddr[k*NUM_SRC+0] = ds_uop_i[k].psrc1.preg;
      sb_raddr[k*NUM_SRC+1] = ds_uop_i[k].psrc2.preg;
      sb_raddr[k*NUM_SRC+2] = ds_uop_i[k].psrc3.preg;
    end
  end

  rks_prf_ready #(
      .NUM_REGS(NUM_PREG_INT),
      .RCLASS  (RC_INT),
      .NUM_SET (NUM_SET),
      .NUM_READ(NUM_SB_RD)
  ) u_ready_int (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wake_i     (sb_wake),
      .ld_clear_i (ld_clear_i),
      .ld_cancel_i(ld_cancel_i),
      .ds_dst_i   (sb_ds_dst),
      .raddr_i    (sb_raddr),
      .rdata_o    (sb_int_rdata)
  );

  if (HAS_FP) begin : g_ready_fp
    rks_prf_ready #(
        .NUM_REGS(NUM_PREG_FP),
        .RCLASS  (RC_FP),
        .NUM_SET (NUM_SET),
        .NUM_READ(NUM_SB_RD)
    ) u_ready_fp (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .wake_i     (sb_wake),
        .ld_clear_i (ld_clear_i),
        .ld_cancel_i(ld_cancel_i),
        .ds_dst_i   (sb_ds_dst),
        .raddr_i    (sb_raddr),
        .rdata_o    (sb_fp_rdata)
    );
  end else begin : g_no_ready_fp
    always_comb begin
      for (int i = 0; i < NUM_SB_RD; i++) begin
        sb_fp_rdata[i]       = '0;
        sb_fp_rdata[i].ready = 1'b1;
      end
    end
  end

  // Give each DS source its state; group-internal sources wait for a wakeup
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        logic       src_valid;
        reg_class_e src_class;
        src_valid = (s == 0) ? ds_uop_i[k].psrc1.valid :
                    ((s == 1) ? ds_uop_i[k].psrc2.valid : ds_uop_i[k].psrc3.valid);
        src_class = (s == 0) ? ds_uop_i[k].psrc1.rclass :
                    ((s == 1) ? ds_uop_i[k].psrc2.rclass : ds_uop_i[k].psrc3.rclass);
        if (!src_valid) begin
          ds_rdy_o[k][s] = '{ready: 1'b1, ldvec: '0};
        end else if (ds_uop_i[k].src_in_group[s]) begin
          ds_rdy_o[k][s] = '0;
        end else if (src_class == RC_INT) begin
          ds_rdy_o[k][s] = sb_int_rdata[k*NUM_SRC+s];
        end else begin
          ds_rdy_o[k][s] = sb_fp_rdata[k*NUM_SRC+s];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RR: sources, kill and bypass match
  // ---------------------------------------------------------------------------
  wakeup_t [NUM_WAKE-1:0] wake_d1_q;
  wakeup_t [NUM_WAKE-1:0] wake_d2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_d1_q <= '0;
      wake_d2_q <= '0;
    end else begin
      wake_d1_q <= wakeup_i;
      wake_d2_q <= wake_d1_q;
    end
  end

  pr_t  [NUM_PORTS-1:0][NUM_SRC-1:0]      rr_src;
  logic [NUM_PORTS-1:0][NUM_SRC-1:0]      rr_used;
  logic [NUM_PORTS-1:0][NUM_SRC-1:0]      rr_byp1;
  logic [NUM_PORTS-1:0][NUM_SRC-1:0]      rr_byp2;
  logic [NUM_PORTS-1:0][NUM_SRC-1:0][2:0] rr_byp1_idx;
  logic [NUM_PORTS-1:0][NUM_SRC-1:0][2:0] rr_byp2_idx;
  logic [NUM_PORTS-1:0]                   rr_kill;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rr_src[p][0] = iss_i[p].psrc1;
      rr_src[p][1] = iss_i[p].psrc2;
      rr_src[p][2] = iss_i[p].psrc3;

      rr_kill[p] = iss_i[p].valid && (squash_hit(squash_i, iss_i[p].tid, iss_i[p].robid) ||
                                      ((iss_i[p].ldvec & ld_cancel_i) != '0));

      for (int s = 0; s < NUM_SRC; s++) begin
        // Sources each port reads
        if (p < NUM_ALU) begin
          rr_used[p][s] = (s < 2);
        end else if (p == int'(PORT_LOAD)) begin
          rr_used[p][s] = (s < 2);
        end else if (p == int'(PORT_STORE)) begin
          rr_used[p][s] = iss_i[p].store_data ? (s == 1) : (s == 0);
        end else begin
          rr_used[p][s] = 1'b1;
        end
        rr_used[p][s]     = rr_used[p][s] && rr_src[p][s].valid;

        // Level 1: a tag woken two cycles ago is in a WB flop during EX
        rr_byp1[p][s]     = 1'b0;
        rr_byp1_idx[p][s] = '0;
        for (int w = 0; w < NUM_WAKE; w++) begin
          if (wake_d2_q[w].valid && (wake_d2_q[w].rclass == rr_src[p][s].rclass) &&
              (wake_d2_q[w].preg == rr_src[p][s].preg)) begin
            rr_byp1[p][s]     = 1'b1;
            rr_byp1_idx[p][s] = 3'(w);
          end
        end

        // Level 2: written in this cycle, so the read sees the old value
        rr_byp2[p][s]     = 1'b0;
        rr_byp2_idx[p][s] = '0;
        if (rr_src[p][s].rclass == RC_INT) begin
          for (int j = 0; j < NUM_INT_WR; j++) begin
            if (int_wr[j].valid && (int_wr[j].preg == rr_src[p][s].preg)) begin
              rr_byp2[p][s]     = 1'b1;
              rr_byp2_idx[p][s] = 3'(j);
            end
          end
        end else begin
          for (int j = 0; j < NUM_FP_WR; j++) begin
            if (fp_wr[j].valid && (fp_wr[j].preg == rr_src[p][s].preg)) begin
              rr_byp2[p][s]     = 1'b1;
              rr_byp2_idx[p][s] = 3'(j);
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RR: read-port assignment and register read
  // ---------------------------------------------------------------------------
  preg_t     [NUM_IQ_INT_RD-1:0]              raddr_int;
  // FP read addresses have no reader in the integer-only builds
  /* verilator lint_off UNUSEDSIGNAL */
  preg_t     [ NUM_IQ_FP_RD-1:0]              raddr_fp;
  /* verilator lint_on UNUSEDSIGNAL */
  xlen_t     [NUM_IQ_INT_RD-1:0]              rdata_int;
  xlen_t     [ NUM_IQ_FP_RD-1:0]              rdata_fp;
  opnd_sel_t [    NUM_PORTS-1:0][NUM_SRC-1:0] rr_sel;

  // Read addresses from the ports given at select. The ALU ports own integer
  // read ports 2k and 2k+1.
  always_comb begin
    raddr_int = '0;
    raddr_fp  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        for (int j = 0; j < NUM_IQ_INT_RD; j++) begin
          if (iss_i[p].rd[s].valid && (rr_src[p][s].rclass == RC_INT) &&
              ((p < NUM_ALU) ? (j == 2 * p + s) : (iss_i[p].rd[s].idx == 3'(j)))) begin
            raddr_int[j] = raddr_int[j] | rr_src[p][s].preg;
          end
        end
        for (int j = 0; j < NUM_IQ_FP_RD; j++) begin
          if (iss_i[p].rd[s].valid && (rr_src[p][s].rclass == RC_FP) &&
              (iss_i[p].rd[s].idx == 3'(j))) begin
            raddr_fp[j] = raddr_fp[j] | rr_src[p][s].preg;
          end
        end
      end
    end
  end

  // Operand select: bypass first, then the read port
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        rr_sel[p][s]        = '0;
        rr_sel[p][s].src    = OPND_ZERO;
        rr_sel[p][s].rclass = rr_src[p][s].rclass;
        if (rr_used[p][s]) begin
          if (rr_byp1[p][s]) begin
            rr_sel[p][s].src = OPND_BYP1;
            rr_sel[p][s].idx = rr_byp1_idx[p][s];
          end else if (rr_byp2[p][s]) begin
            rr_sel[p][s].src = OPND_BYP2;
            rr_sel[p][s].idx = rr_byp2_idx[p][s];
          end else begin
            rr_sel[p][s].src = OPND_RF;
            if (p < NUM_ALU) begin
              rr_sel[p][s].idx = 3'(2 * p + s);
            end else begin
              rr_sel[p][s].idx = iss_i[p].rd[s].idx;
            end
          end
        end
      end
    end
  end

  logic  [NUM_INT_WR-1:0] int_we;
  preg_t [NUM_INT_WR-1:0] int_waddr;
  xlen_t [NUM_INT_WR-1:0] int_wdata;

  always_comb begin
    for (int j = 0; j < NUM_INT_WR; j++) begin
      int_we[j]    = int_wr[j].valid;
      int_waddr[j] = int_wr[j].preg;
      int_wdata[j] = int_wr[j].data;
    end
  end

  rks_prf_regfile #(
      .NUM_REGS (NUM_PREG_INT),
      .NUM_READ (NUM_IQ_INT_RD),
      .NUM_WRITE(NUM_INT_WR),
      .SLICE_W  (SLICE_W)
  ) u_rf_int (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .raddr_i(raddr_int),
      .rdata_o(rdata_int),
      .we_i   (int_we),
      .waddr_i(int_waddr),
      .wdata_i(int_wdata)
  );

  if (HAS_FP) begin : g_rf_fp
    logic  [NUM_FP_WR-1:0] fp_we;
    preg_t [NUM_FP_WR-1:0] fp_waddr;
    xlen_t [NUM_FP_WR-1:0] fp_wdata;

    always_comb begin
      for (int j = 0; j < NUM_FP_WR; j++) begin
        fp_we[j]    = fp_wr[j].valid;
        fp_waddr[j] = fp_wr[j].preg;
        fp_wdata[j] = fp_wr[j].data;
      end
    end

    rks_prf_regfile #(
        .NUM_REGS (NUM_PREG_FP),
        .NUM_READ (NUM_IQ_FP_RD),
        .NUM_WRITE(NUM_FP_WR),
        .SLICE_W  (SLICE_W)
    ) u_rf_fp (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .raddr_i(raddr_fp),
        .rdata_o(rdata_fp),
        .we_i   (fp_we),
        .waddr_i(fp_waddr),
        .wdata_i(fp_wdata)
    );
  end else begin : g_no_rf_fp
    assign rdata_fp = '0;
  end

  // ---------------------------------------------------------------------------
  // RR to EX registers
  // ---------------------------------------------------------------------------
  logic      [NUM_PORTS-1:0]              ex_valid_q;
  issue_t    [NUM_PORTS-1:0]              ex_q;
  opnd_sel_t [NUM_PORTS-1:0][NUM_SRC-1:0] ex_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        ex_valid_q[p] <= iss_i[p].valid && !rr_kill[p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ex_q     <= iss_i;
    ex_sel_q <= rr_sel;
  end

  // ---------------------------------------------------------------------------
  // EX: bypass mux
  // ---------------------------------------------------------------------------
  // The read data and write data of RR are registered inside the operand slices
  xlen_t     [NUM_INT_WR-1:0]              wr_int_data;
  xlen_t     [ NUM_FP_WR-1:0]              wr_fp_data;
  xlen_t     [  NUM_WAKE-1:0]              byp1_data;
  xlen_t     [ NUM_PORTS-1:0][NUM_SRC-1:0] ex_val;
  issue_t    [ NUM_PORTS-1:0]              ex_uop;
  operands_t [ NUM_PORTS-1:0]              ex_opnd;

  always_comb begin
    for (int j = 0; j < NUM_INT_WR; j++) begin
      wr_int_data[j] = int_wr[j].data;
    end
    for (int j = 0; j < NUM_FP_WR; j++) begin
      wr_fp_data[j] = fp_wr[j].data;
    end
    for (int w = 0; w < NUM_WAKE; w++) begin
      byp1_data[w] = (w == LOAD_WB) ? ld_wb.data : exu_wb_i[w%NUM_ALU].data;
    end
  end

  rks_prf_opnd #(
      .SLICE_W(SLICE_W)
  ) u_opnd (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .rd_int_i(rdata_int),
      .wr_int_i(wr_int_data),
      .rd_fp_i (rdata_fp),
      .wr_fp_i (wr_fp_data),
      .wb_i    (byp1_data),
      .sel_i   (ex_sel_q),
      .val_o   (ex_val)
  );

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      ex_uop[p]       = ex_q[p];
      ex_uop[p].valid = ex_valid_q[p];
      ex_opnd[p].a    = ex_val[p][0];
      ex_opnd[p].b    = ex_val[p][1];
      // Operand c: immediate for integer ports, third source for FP ports
      if (p >= int'(PORT_FP0)) begin
        ex_opnd[p].c = ex_val[p][2];
      end else begin
        ex_opnd[p].c = {{(XLEN - 32) {ex_q[p].imm[31]}}, ex_q[p].imm};
      end
    end
  end

  assign ex_uop_o  = ex_uop[NUM_ALU-1:0];
  assign ex_opnd_o = ex_opnd[NUM_ALU-1:0];

  // ---------------------------------------------------------------------------
  // Load and store ports
  // ---------------------------------------------------------------------------
  rks_prf_mem u_mem (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .squash_i       (squash_i),
      .ld_cancel_i    (ld_cancel_i),
      .ex_load_i      (ex_uop[PORT_LOAD]),
      .ex_load_opnd_i (ex_opnd[PORT_LOAD]),
      .ex_store_i     (ex_uop[PORT_STORE]),
      .ex_store_opnd_i(ex_opnd[PORT_STORE]),
      .ld_valid_o     (ld_valid_o),
      .ld_req_o       (ld_req_o),
      .ld_rsp_valid_i (ld_rsp_valid_i),
      .ld_rsp_i       (ld_rsp_i),
      .ld_viol_valid_i(ld_viol_valid_i),
      .ld_viol_i      (ld_viol_i),
      .st_valid_o     (st_valid_o),
      .st_req_o       (st_req_o),
      .st_rsp_valid_i (st_rsp_valid_i),
      .st_rsp_i       (st_rsp_i),
      .ld_wb_o        (ld_wb),
      .ld_wake_o      (ld_wake),
      .ld_complete_o  (ld_complete),
      .st_complete_o  (st_complete),
      .refetch_o      (refetch_o),
      .int_wr_i       (int_wr),
      .fp_wr_i        (fp_wr)
  );

  // ---------------------------------------------------------------------------
  // FP ports
  // ---------------------------------------------------------------------------
`ifdef RKS_FP
  rks_prf_fp u_fp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .squash_i      (squash_i),
      .ld_cancel_i   (ld_cancel_i),
      .fp_csr_i      (fp_csr_i),
      .ex_uop_i      (ex_uop[PORT_FP1:PORT_FP0]),
      .ex_opnd_i     (ex_opnd[PORT_FP1:PORT_FP0]),
      .fp_valid_o    (fp_valid_o),
      .fp_req_o      (fp_req_o),
      .fp_rsp_valid_i(fp_rsp_valid_i),
      .fp_rsp_i      (fp_rsp_i),
      .wb_o          (fp_wb),
      .wake_o        (fp_wake),
      .complete_o    (fp_complete)
  );
`else
  assign fp_wb       = '0;
  assign fp_wake     = '0;
  assign fp_complete = '0;
`endif

  // ---------------------------------------------------------------------------
  // Completions and late wakeups
  // ---------------------------------------------------------------------------
  always_comb begin
    complete_o            = '0;
    complete_o[REQ_LOAD]  = ld_complete;
    complete_o[REQ_STORE] = st_complete;
    late_wakeup_o         = '0;
    late_wakeup_o[0]      = ld_wake;
    for (int p = 0; p < 2; p++) begin
      if (HAS_FP) begin
        complete_o[(2+p)%NUM_REQ]          = fp_complete[p];
        late_wakeup_o[(1+p)%NUM_LATE_WAKE] = fp_wake[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < NUM_ALU; k++) begin : g_alu_chk
    `RKS_ASSERT_INV(AluWritesInteger, !exu_wb_i[k].valid || (exu_wb_i[k].rclass == RC_INT))
    `RKS_ASSERT_INV(AluReadsInteger,
                    !iss_i[k].valid ||
                    ((!iss_i[k].psrc1.valid || (iss_i[k].psrc1.rclass == RC_INT)) &&
                     (!iss_i[k].psrc2.valid || (iss_i[k].psrc2.rclass == RC_INT))))
  end

  // A source that no bypass covers was given a read port at select
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_chk
    for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
      `RKS_ASSERT_INV(ReadPortGiven,
                      !(iss_i[p].valid && !rr_kill[p] && rr_used[p][s] && !rr_byp1[p][s] &&
                        !rr_byp2[p][s] && !iss_i[p].rd[s].valid))
    end
  end

  for (genvar a = 0; a < NUM_INT_WR; a++) begin : g_int_wr_chk
    for (genvar b = a + 1; b < NUM_INT_WR; b++) begin : g_pair
      `RKS_ASSERT_INV(OneIntWritePerRegister,
                      !(int_wr[a].valid && int_wr[b].valid && (int_wr[a].preg == int_wr[b].preg)))
    end
  end

  for (genvar a = 0; a < NUM_FP_WR; a++) begin : g_fp_wr_chk
    for (genvar b = a + 1; b < NUM_FP_WR; b++) begin : g_pair
      `RKS_ASSERT_INV(OneFpWritePerRegister,
                      !(fp_wr[a].valid && fp_wr[b].valid && (fp_wr[a].preg == fp_wr[b].preg)))
    end
  end

endmodule
