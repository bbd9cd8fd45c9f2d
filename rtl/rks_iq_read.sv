// Read-port arbitration at select

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_iq_read
  import rks_pkg::*;
(
    input logic clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Selects of this cycle, and the sources that need a register-file port
    input logic   [NUM_PORTS-1:0]      sel_valid_i,
    input issue_t [NUM_PORTS-1:0]      sel_uop_i,
    input logic   [NUM_PORTS-1:0][2:0] sel_need_i,
    // The port's select is a part refused before
    input logic   [NUM_PORTS-1:0]      retry_i,

    output logic     [NUM_PORTS-1:0]      grant_o,
    output rd_port_t [NUM_PORTS-1:0][2:0] rd_o
);

  localparam int unsigned NumSrc = 3;
  localparam int unsigned NumReq = NUM_PORTS - NUM_ALU;
  localparam int unsigned CntW = 3;

  // Needs of every port
  logic [NUM_PORTS-1:0][NumSrc-1:0] need_int;
  logic [NUM_PORTS-1:0][NumSrc-1:0] need_fp;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      pr_t [NumSrc-1:0] srcs;
      srcs = {sel_uop_i[p].psrc3, sel_uop_i[p].psrc2, sel_uop_i[p].psrc1};
      for (int s = 0; s < NumSrc; s++) begin
        need_int[p][s] = sel_need_i[p][s] && (srcs[s].rclass == RC_INT);
        need_fp[p][s]  = sel_need_i[p][s] && (srcs[s].rclass == RC_FP);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Idle integer ports and the needs of the ports that arbitrate
  // ---------------------------------------------------------------------------
  // The ALU ports own integer read ports 2k and 2k+1
  logic [NUM_IQ_INT_RD-1:0]           idle_int;
  logic [NUM_IQ_INT_RD-1:0][CntW-1:0] idle_prefix;
  logic [         CntW-1:0]           free_int;
  logic [       NumReq-1:0]           req;
  logic [       NumReq-1:0]           retry;
  logic [       NumReq-1:0][CntW-1:0] cnt_int;
  logic [       NumReq-1:0][CntW-1:0] cnt_fp;

  always_comb begin
    free_int = '0;
    for (int j = 0; j < NUM_IQ_INT_RD; j++) begin
      idle_int[j]    = !(sel_valid_i[j/2] && need_int[j/2][j%2]);
      idle_prefix[j] = free_int;
      free_int       = free_int + CntW'(idle_int[j]);
    end

    for (int q = 0; q < NumReq; q++) begin
      req[q]     = sel_valid_i[NUM_ALU+q];
      retry[q]   = retry_i[NUM_ALU+q];
      cnt_int[q] = '0;
      cnt_fp[q]  = '0;
      for (int s = 0; s < NumSrc; s++) begin
        cnt_int[q] = cnt_int[q] + CntW'(need_int[NUM_ALU+q][s]);
        cnt_fp[q]  = cnt_fp[q] + CntW'(need_fp[NUM_ALU+q][s]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Order and grants
  // ---------------------------------------------------------------------------
  // Refused parts go first, in the order of their first refusals, and the
  // others follow in port order. The order comes from flops only.
  logic [NumReq-1:0][NumReq-1:0] older_q;
  logic [NumReq-1:0][  CntW-1:0] order;

  always_comb begin
    for (int q = 0; q < NumReq; q++) begin
      order[q] = '0;
      for (int r = 0; r < NumReq; r++) begin
        if (r != q) begin
          if ((retry[r] && !retry[q]) || (retry[r] && retry[q] && older_q[r][q]) ||
              (!retry[r] && !retry[q] && (r < q))) begin
            order[q] = order[q] + 1'b1;
          end
        end
      end
    end
  end

  // A port gets all its read ports or none. A refused retry part keeps the
  // later ports off the class it lacked, so that it is not overtaken.
  logic [NumReq-1:0]           grant;
  logic [NumReq-1:0][CntW-1:0] int_base;
  logic [NumReq-1:0][CntW-1:0] fp_base;

  always_comb begin
    logic [CntW-1:0] int_used;
    logic [CntW-1:0] fp_used;
    logic            block_int;
    logic            block_fp;
    logic            fit_int;
    logic            fit_fp;

    int_used  = '0;
    fp_used   = '0;
    fit_int   = 1'b0;
    fit_fp    = 1'b0;
    block_int = 1'b0;
    block_fp  = 1'b0;
    grant     = '0;
    int_base  = '0;
    fp_base   = '0;
    for (int i = 0; i < NumReq; i++) begin
      for (int q = 0; q < NumReq; q++) begin
        if (req[q] && (order[q] == CntW'(i))) begin
          fit_int = (cnt_int[q] == '0) || (!block_int && ((int_used + cnt_int[q]) <= free_int));
          fit_fp  = (cnt_fp[q] == '0) ||
                    (!block_fp && ((fp_used + cnt_fp[q]) <= CntW'(NUM_IQ_FP_RD)));
          if (fit_int && fit_fp) begin
            grant[q]    = 1'b1;
            int_base[q] = int_used;
            fp_base[q]  = fp_used;
            int_used    = int_used + cnt_int[q];
            fp_used     = fp_used + cnt_fp[q];
          end else if (retry[q]) begin
            block_int = block_int || !fit_int;
            block_fp  = block_fp || !fit_fp;
          end
        end
      end
    end
  end

  // Make a port that refuses a new part the last of the refused ones; ties go
  // to the lower port
  logic [NumReq-1:0] first_refusal;

  always_comb begin
    for (int q = 0; q < NumReq; q++) begin
      first_refusal[q] = req[q] && !grant[q] && !retry[q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int a = 0; a < NumReq; a++) begin
        for (int b = 0; b < NumReq; b++) begin
          if (first_refusal[a]) begin
            older_q[a][b] <= first_refusal[b] && (a < b);
          end else if (first_refusal[b]) begin
            older_q[a][b] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read ports of every source
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [CntW-1:0] int_rank;
      logic [CntW-1:0] fp_rank;
      logic            taken;
      taken    = (p < NUM_ALU) || grant[(p-NUM_ALU)%NumReq];
      int_rank = (p >= NUM_ALU) ? int_base[(p-NUM_ALU)%NumReq] : '0;
      fp_rank  = (p >= NUM_ALU) ? fp_base[(p-NUM_ALU)%NumReq] : '0;
      grant_o[p] = taken;

      for (int s = 0; s < NumSrc; s++) begin
        rd_o[p][s]       = '0;
        rd_o[p][s].valid = taken && sel_need_i[p][s];
        if (p < NUM_ALU) begin
          rd_o[p][s].idx = 3'(2 * p + s);
        end else if (need_int[p][s]) begin
          // The rank-th idle integer port in port order
          for (int j = 0; j < NUM_IQ_INT_RD; j++) begin
            if (idle_int[j] && (idle_prefix[j] == int_rank)) begin
              rd_o[p][s].idx = 3'(j);
            end
          end
          int_rank = int_rank + 1'b1;
        end else if (need_fp[p][s]) begin
          rd_o[p][s].idx = 3'(fp_rank);
          fp_rank        = fp_rank + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The first refused part in the order gets its ports whenever they exist
  for (genvar q = 0; q < NumReq; q++) begin : g_arb_chk
    logic first_retry;

    always_comb begin
      first_retry = req[q] && retry[q];
      for (int r = 0; r < NumReq; r++) begin
        if ((r != q) && req[r] && retry[r] && older_q[r][q]) begin
          first_retry = 1'b0;
        end
      end
    end

    `RKS_ASSERT_INV(a_oldest_retry_granted,
                    !(first_retry && (cnt_int[q] <= free_int) &&
                      (cnt_fp[q] <= CntW'(NUM_IQ_FP_RD)) && !grant[q]))
    `RKS_ASSERT_INV(a_retry_finds_alu1_idle, !(req[q] && retry[q]) || !sel_valid_i[PORT_ALU1])
  end

  // Every integer and FP read port has at most one reader
`ifndef SYNTHESIS
  logic [NUM_IQ_INT_RD-1:0][3:0] int_readers;
  logic [ NUM_IQ_FP_RD-1:0][3:0] fp_readers;

  always_comb begin
    int_readers = '0;
    fp_readers  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NumSrc; s++) begin
        if (rd_o[p][s].valid && need_int[p][s]) begin
          int_readers[int'(rd_o[p][s].idx)%NUM_IQ_INT_RD] =
              int_readers[int'(rd_o[p][s].idx)%NUM_IQ_INT_RD] + 1'b1;
        end
        if (rd_o[p][s].valid && need_fp[p][s]) begin
          fp_readers[int'(rd_o[p][s].idx)%NUM_IQ_FP_RD] =
              fp_readers[int'(rd_o[p][s].idx)%NUM_IQ_FP_RD] + 1'b1;
        end
      end
    end
  end

  for (genvar j = 0; j < NUM_IQ_INT_RD; j++) begin : g_int_port_chk
    `RKS_ASSERT_INV(a_int_port_one_reader, int_readers[j] <= 4'd1)
  end
  for (genvar j = 0; j < NUM_IQ_FP_RD; j++) begin : g_fp_port_chk
    `RKS_ASSERT_INV(a_fp_port_one_reader, fp_readers[j] <= 4'd1)
  end
`endif

endmodule
