// Age matrix and oldest-ready select of one queue

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_iq_age
  import rks_pkg::*;
#(
    parameter int unsigned NUM_QPORTS = 2
) (
    input logic clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Entries written this cycle, in slot order, and the entries held now
    input logic [RENAME_WIDTH-1:0][IQ_SIZE-1:0] wr_onehot_i,
    input logic [     IQ_SIZE-1:0]              valid_i,

    // Requests of each port; a non-empty first set goes ahead of the rest
    input logic [NUM_QPORTS-1:0][IQ_SIZE-1:0] req_i,
    input logic [NUM_QPORTS-1:0][IQ_SIZE-1:0] req_first_i,

    output logic [NUM_QPORTS-1:0][IQ_SIZE-1:0] grant_o,
    // Entry i is younger than every entry j with older_o[i][j] set
    output logic [   IQ_SIZE-1:0][IQ_SIZE-1:0] older_o
);

  logic [IQ_SIZE-1:0][IQ_SIZE-1:0] older_q;
  logic [IQ_SIZE-1:0][IQ_SIZE-1:0] older_d;

  // Select the oldest request of each port
  always_comb begin
    for (int p = 0; p < NUM_QPORTS; p++) begin
      logic [IQ_SIZE-1:0] pick_first;
      logic [IQ_SIZE-1:0] pick_any;
      for (int i = 0; i < IQ_SIZE; i++) begin
        pick_first[i] = req_first_i[p][i] && ((req_first_i[p] & older_q[i]) == '0);
        pick_any[i]   = req_i[p][i] && ((req_i[p] & older_q[i]) == '0);
      end
      grant_o[p] = (req_first_i[p] != '0) ? pick_first : pick_any;
    end
  end

  // Write the dispatched uops, older than nothing already queued
  always_comb begin
    logic [IQ_SIZE-1:0] written;
    logic [IQ_SIZE-1:0] earlier;
    older_d = older_q;
    written = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      written = written | wr_onehot_i[k];
    end
    for (int r = 0; r < IQ_SIZE; r++) begin
      older_d[r] = older_q[r] & ~written;
    end
    earlier = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      for (int i = 0; i < IQ_SIZE; i++) begin
        if (wr_onehot_i[k][i]) begin
          older_d[i]    = valid_i | earlier;
          older_d[i][i] = 1'b0;
        end
      end
      earlier = earlier | wr_onehot_i[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      older_q <= older_d;
    end
  end

  assign older_o = older_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [IQ_SIZE-1:0] age_ok;

  always_comb begin
    for (int i = 0; i < IQ_SIZE; i++) begin
      age_ok[i] = 1'b1;
      for (int j = 0; j < IQ_SIZE; j++) begin
        if (valid_i[i] && valid_i[j] && (i != j) && (older_q[i][j] == older_q[j][i])) begin
          age_ok[i] = 1'b0;
        end
      end
    end
  end

  `RKS_ASSERT_INV(a_age_antisymmetric, &age_ok)
  for (genvar p = 0; p < NUM_QPORTS; p++) begin : g_port_assert
    `RKS_ASSERT_INV(a_one_select, $onehot0(grant_o[p]))
    `RKS_ASSERT_INV(a_first_within_req, (req_first_i[p] & ~req_i[p]) == '0)
  end
`endif

endmodule
