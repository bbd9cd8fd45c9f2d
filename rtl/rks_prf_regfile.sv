// Flop register file

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_prf_regfile
  import rks_pkg::*;
#(
    parameter int unsigned NUM_REGS  = NUM_PREG_INT,
    parameter int unsigned NUM_READ  = 2,
    parameter int unsigned NUM_WRITE = 1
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

  xlen_t [NUM_REGS-1:0] mem_q;

  // Write one entry per matching port, data not reset
  for (genvar r = 0; r < NUM_REGS; r++) begin : g_entry
    logic  hit;
    xlen_t data;

    always_comb begin
      hit  = 1'b0;
      data = '0;
      for (int w = 0; w < NUM_WRITE; w++) begin
        if (we_i[w] && (waddr_i[w] == preg_t'(r))) begin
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

  // Check write ports
  for (genvar a = 0; a < NUM_WRITE; a++) begin : g_wr_chk
    `RKS_ASSERT_INV(WriteInRange, !we_i[a] || (int'(waddr_i[a]) < NUM_REGS))
    for (genvar b = a + 1; b < NUM_WRITE; b++) begin : g_pair
      `RKS_ASSERT_INV(OneWritePerRegister, !(we_i[a] && we_i[b] && (waddr_i[a] == waddr_i[b])))
    end
  end

endmodule
