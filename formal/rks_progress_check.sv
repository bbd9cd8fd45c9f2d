// Rename progress bound

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_progress_check
  import rks_pkg::*;
#(
    // Cycles a ready thread may wait for its pick
    parameter int unsigned BOUND = WINDOW_MAX + 4 * STARVE_LIMIT
) (
    input logic   clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input tmask_t ready_i,
    // Only the valid flag and thread of the pick are read
    /* verilator lint_off UNUSEDSIGNAL */
    input pick_t  pick_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WAIT_W = $clog2(BOUND + 2);

  logic [NUM_THREADS-1:0][WAIT_W-1:0] wait_q;

  // Count the cycles a ready thread goes without a pick, saturating past the
  // bound
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!ready_i[t] || (pick_i.valid && (pick_i.tid == tid_t'(t)))) begin
          wait_q[t] <= '0;
        end else if (wait_q[t] <= WAIT_W'(BOUND)) begin
          wait_q[t] <= wait_q[t] + 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    `RKS_ASSERT_INV(a_progress_bound, wait_q[t] <= WAIT_W'(BOUND))
  end

endmodule
