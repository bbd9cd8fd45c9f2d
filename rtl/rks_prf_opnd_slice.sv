// Operand bypass bit slice

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_prf_opnd_slice
  import rks_pkg::*;
#(
    parameter int unsigned NUM_RR   = 2,
    parameter int unsigned NUM_WB   = 1,
    parameter int unsigned NUM_OPND = 1,
    parameter int unsigned SLICE_W  = 16
) (
    input  logic                                   clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [  NUM_RR-1:0][      SLICE_W-1:0] rr_data_i,
    input  logic [  NUM_WB-1:0][      SLICE_W-1:0] wb_data_i,
    input  logic [NUM_OPND-1:0][NUM_RR+NUM_WB-1:0] pick_i,
    output logic [NUM_OPND-1:0][      SLICE_W-1:0] opnd_o
);

  localparam int unsigned NUM_SEL = NUM_RR + NUM_WB;

  typedef logic [SLICE_W-1:0] slice_t;

  // Register the RR values for EX, data not reset
  slice_t [NUM_RR-1:0] rr_q;

  always_ff @(posedge clk_i) begin
    rr_q <= rr_data_i;
  end

  // Pick one source per operand; no pick gives zero
  slice_t [NUM_SEL-1:0] source;

  assign source = {wb_data_i, rr_q};

  always_comb begin
    for (int o = 0; o < NUM_OPND; o++) begin
      opnd_o[o] = '0;
      for (int k = 0; k < NUM_SEL; k++) begin
        opnd_o[o] = opnd_o[o] | (source[k] & {SLICE_W{pick_i[o][k]}});
      end
    end
  end

  // Check the picks
  for (genvar o = 0; o < NUM_OPND; o++) begin : g_pick_chk
    `RKS_ASSERT_INV(OnePickPerOperand, $onehot0(pick_i[o]))
  end

endmodule
