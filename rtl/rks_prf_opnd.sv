// Operand bypass mux

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_prf_opnd
  import rks_pkg::*;
#(
    parameter int unsigned SLICE_W = 16
) (
    input  logic                               clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  xlen_t     [NUM_IQ_INT_RD-1:0]      rd_int_i,
    input  xlen_t     [   NUM_INT_WR-1:0]      wr_int_i,
    // FP values have no reader in the integer-only builds
    /* verilator lint_off UNUSEDSIGNAL */
    input  xlen_t     [ NUM_IQ_FP_RD-1:0]      rd_fp_i,
    input  xlen_t     [    NUM_FP_WR-1:0]      wr_fp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  xlen_t     [     NUM_WAKE-1:0]      wb_i,
    input  opnd_sel_t [    NUM_PORTS-1:0][2:0] sel_i,
    output xlen_t     [    NUM_PORTS-1:0][2:0] val_o
);

  localparam int unsigned NUM_SRC = 3;

  localparam int unsigned NUM_SLICES = XLEN / SLICE_W;

  // RR values registered in the slices, then the WB flops
  localparam int unsigned SRC_RD_INT = 0;
  localparam int unsigned SRC_WR_INT = SRC_RD_INT + NUM_IQ_INT_RD;
  localparam int unsigned SRC_RD_FP = SRC_WR_INT + NUM_INT_WR;
  localparam int unsigned SRC_WR_FP = SRC_RD_FP + NUM_IQ_FP_RD;
  localparam int unsigned NUM_RR = HAS_FP ? (SRC_WR_FP + NUM_FP_WR) : SRC_RD_FP;
  localparam int unsigned SRC_WB = NUM_RR;
  localparam int unsigned NUM_SEL = NUM_RR + NUM_WAKE;

  // Operands a and b of every port, then c of the FP ports
  localparam int unsigned NUM_FP_PORTS = NUM_PORTS - int'(PORT_FP0);
  localparam int unsigned NUM_OPND = 2 * NUM_PORTS + NUM_FP_PORTS;

  if (XLEN % SLICE_W != 0) begin : g_slice_check
    $error("rks_prf_opnd: XLEN must be a multiple of the slice width");
  end

  typedef logic [SLICE_W-1:0] slice_t;
  typedef logic [NUM_SEL-1:0] pick_t;

  function automatic int opnd_index(int port, int src);
    return (src < 2) ? (2 * port + src) : (2 * NUM_PORTS + port - int'(PORT_FP0));
  endfunction

  // Decode one select; an index past the end of its group wraps around it
  function automatic pick_t pick_of(opnd_sel_t sel);
    pick_t pick;
    pick = '0;
    for (int v = 0; v < (1 << $bits(sel.idx)); v++) begin
      if (sel.idx == 3'(v)) begin
        unique case (sel.src)
          OPND_RF: begin
            if (sel.rclass == RC_INT) begin
              pick[SRC_RD_INT+v%NUM_IQ_INT_RD] = 1'b1;
            end else if (HAS_FP) begin
              pick[(SRC_RD_FP+v%NUM_IQ_FP_RD)%NUM_SEL] = 1'b1;
            end
          end
          OPND_BYP1: pick[SRC_WB+v%NUM_WAKE] = 1'b1;
          OPND_BYP2: begin
            if (sel.rclass == RC_INT) begin
              pick[SRC_WR_INT+v%NUM_INT_WR] = 1'b1;
            end else if (HAS_FP) begin
              pick[(SRC_WR_FP+v%NUM_FP_WR)%NUM_SEL] = 1'b1;
            end
          end
          default:   pick = '0;
        endcase
      end
    end
    return pick;
  endfunction

  // Decode the selects once for every slice
  pick_t [NUM_OPND-1:0] pick;

  always_comb begin
    pick = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if ((s < 2) || (p >= int'(PORT_FP0))) begin
          pick[opnd_index(p, s)] = pick_of(sel_i[p][s]);
        end
      end
    end
  end

  // Gather the RR values
  xlen_t [NUM_RR-1:0] rr_data;

  always_comb begin
    rr_data = '0;
    for (int j = 0; j < NUM_IQ_INT_RD; j++) begin
      rr_data[SRC_RD_INT+j] = rd_int_i[j];
    end
    for (int j = 0; j < NUM_INT_WR; j++) begin
      rr_data[SRC_WR_INT+j] = wr_int_i[j];
    end
    if (HAS_FP) begin
      for (int j = 0; j < NUM_IQ_FP_RD; j++) begin
        rr_data[(SRC_RD_FP+j)%NUM_RR] = rd_fp_i[j];
      end
      for (int j = 0; j < NUM_FP_WR; j++) begin
        rr_data[(SRC_WR_FP+j)%NUM_RR] = wr_fp_i[j];
      end
    end
  end

  // Cut the values into slices
  slice_t [NUM_SLICES-1:0][  NUM_RR-1:0] slice_rr;
  slice_t [NUM_SLICES-1:0][NUM_WAKE-1:0] slice_wb;
  slice_t [NUM_SLICES-1:0][NUM_OPND-1:0] slice_opnd;

  always_comb begin
    for (int i = 0; i < NUM_SLICES; i++) begin
      for (int k = 0; k < NUM_RR; k++) begin
        slice_rr[i][k] = rr_data[k][i*SLICE_W+:SLICE_W];
      end
      for (int w = 0; w < NUM_WAKE; w++) begin
        slice_wb[i][w] = wb_i[w][i*SLICE_W+:SLICE_W];
      end
    end
  end

  for (genvar i = 0; i < NUM_SLICES; i++) begin : g_slice
    rks_prf_opnd_slice #(
        .NUM_RR  (NUM_RR),
        .NUM_WB  (NUM_WAKE),
        .NUM_OPND(NUM_OPND),
        .SLICE_W (SLICE_W)
    ) u_slice (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rr_data_i(slice_rr[i]),
        .wb_data_i(slice_wb[i]),
        .pick_i   (pick),
        .opnd_o   (slice_opnd[i])
    );
  end

  // Join the slices; c of the integer ports is not used
  always_comb begin
    val_o = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if ((s < 2) || (p >= int'(PORT_FP0))) begin
          for (int i = 0; i < NUM_SLICES; i++) begin
            val_o[p][s][i*SLICE_W+:SLICE_W] = slice_opnd[i][opnd_index(p, s)];
          end
        end
      end
    end
  end

  // The integer ports read no third source, whose value is dropped
  for (genvar p = 0; p < int'(PORT_FP0); p++) begin : g_sel_chk
    `RKS_ASSERT_INV(NoThirdSource, sel_i[p][2].src == OPND_ZERO)
  end

endmodule
