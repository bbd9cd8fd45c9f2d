// Register file bit slice

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_prf_regfile_slice
  import rks_pkg::*;
#(
    parameter int unsigned NUM_REGS  = NUM_PREG_INT,
    parameter int unsigned NUM_READ  = 2,
    parameter int unsigned NUM_WRITE = 1,
    parameter int unsigned SLICE_W   = 16
) (
    input  logic                                clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  preg_t [ NUM_READ-1:0]               raddr_i,
    output logic  [ NUM_READ-1:0][ SLICE_W-1:0] rdata_o,
    input  logic  [NUM_WRITE-1:0][NUM_REGS-1:0] wen_i,
    input  logic  [NUM_WRITE-1:0][ SLICE_W-1:0] wdata_i
);

  typedef logic [SLICE_W-1:0] slice_t;

  slice_t [NUM_REGS-1:0] mem_q;

  // Write one entry per enabled port, data not reset
  for (genvar r = 0; r < NUM_REGS; r++) begin : g_entry
    logic   hit;
    slice_t data;

    always_comb begin
      hit  = 1'b0;
      data = '0;
      for (int w = 0; w < NUM_WRITE; w++) begin
        if (wen_i[w][r]) begin
          hit  = 1'b1;
          data = wdata_i[w];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (hit) begin
        mem_q[r] <= data;
      end
    end
  end

  // Read ports
  always_comb begin
    for (int p = 0; p < NUM_READ; p++) begin
      rdata_o[p] = '0;
      if (int'(raddr_i[p]) < NUM_REGS) begin
        rdata_o[p] = mem_q[raddr_i[p]];
      end
    end
  end

  // Check the decoded enables
  for (genvar a = 0; a < NUM_WRITE; a++) begin : g_wr_chk
    for (genvar b = a + 1; b < NUM_WRITE; b++) begin : g_pair
      `RKS_ASSERT_INV(OneWritePerRegister, (wen_i[a] & wen_i[b]) == '0)
    end
  end

endmodule
