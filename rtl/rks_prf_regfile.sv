// Flop register file

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_prf_regfile
  import rks_pkg::*;
#(
    parameter int unsigned NUM_REGS  = NUM_PREG_INT,
    parameter int unsigned NUM_READ  = 2,
    parameter int unsigned NUM_WRITE = 1,
    parameter int unsigned SLICE_W   = 16
) (
    input  logic                  clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  preg_t [ NUM_READ-1:0] raddr_i,
    output xlen_t [ NUM_READ-1:0] rdata_o,
    input  logic  [NUM_WRITE-1:0] we_i,
    input  preg_t [NUM_WRITE-1:0] waddr_i,
    input  xlen_t [NUM_WRITE-1:0] wdata_i
);

  localparam int unsigned NUM_SLICES = XLEN / SLICE_W;

  if (XLEN % SLICE_W != 0) begin : g_slice_check
    $error("rks_prf_regfile: XLEN must be a multiple of the slice width");
  end

  typedef logic [SLICE_W-1:0] slice_t;

  // Decode the write enables once for every slice
  logic [NUM_WRITE-1:0][NUM_REGS-1:0] wen;

  always_comb begin
    for (int w = 0; w < NUM_WRITE; w++) begin
      for (int r = 0; r < NUM_REGS; r++) begin
        wen[w][r] = we_i[w] && (waddr_i[w] == preg_t'(r));
      end
    end
  end

  // Cut the data word into slices
  slice_t [NUM_SLICES-1:0][NUM_WRITE-1:0] slice_wdata;
  slice_t [NUM_SLICES-1:0][ NUM_READ-1:0] slice_rdata;

  always_comb begin
    for (int i = 0; i < NUM_SLICES; i++) begin
      for (int w = 0; w < NUM_WRITE; w++) begin
        slice_wdata[i][w] = wdata_i[w][i*SLICE_W+:SLICE_W];
      end
      for (int p = 0; p < NUM_READ; p++) begin
        rdata_o[p][i*SLICE_W+:SLICE_W] = slice_rdata[i][p];
      end
    end
  end

  for (genvar i = 0; i < NUM_SLICES; i++) begin : g_slice
    rks_prf_regfile_slice #(
        .NUM_REGS (NUM_REGS),
        .NUM_READ (NUM_READ),
        .NUM_WRITE(NUM_WRITE),
        .SLICE_W  (SLICE_W)
    ) u_slice (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .raddr_i(raddr_i),
        .rdata_o(slice_rdata[i]),
        .wen_i  (wen),
        .wdata_i(slice_wdata[i])
    );
  end

  // Check write ports
  for (genvar a = 0; a < NUM_WRITE; a++) begin : g_wr_chk
    `RKS_ASSERT_INV(WriteInRange, !we_i[a] || (int'(waddr_i[a]) < NUM_REGS))
    for (genvar b = a + 1; b < NUM_WRITE; b++) begin : g_pair
      `RKS_ASSERT_INV(OneWritePerRegister, !(we_i[a] && we_i[b] && (waddr_i[a] == waddr_i[b])))
    end
  end

endmodule
