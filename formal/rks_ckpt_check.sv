// Checkpoint table invariants

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_ckpt_check
  import rks_pkg::*;
(
    input logic                    clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic     [NUM_CKPT-1:0] valid_i,
    input tid_t     [NUM_CKPT-1:0] owner_i,
    input tmask_t                  avail_i,
    input ckpt_id_t                next_id_i
);

  localparam int unsigned HELD_W = $clog2(NUM_CKPT + 1);

  ckpt_id_t first_free;
  tmask_t   avail;

  // Find the lowest free checkpoint and the threads below their limit
  always_comb begin
    first_free = '0;
    for (int i = NUM_CKPT - 1; i >= 0; i--) begin
      if (!valid_i[i]) begin
        first_free = ckpt_id_t'(i);
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [HELD_W-1:0] held;
      held = '0;
      for (int i = 0; i < NUM_CKPT; i++) begin
        held = held + HELD_W'(valid_i[i] && (owner_i[i] == tid_t'(t)));
      end
      avail[t] = !(&valid_i) && (held < HELD_W'(CKPT_PER_THREAD));
    end
  end

  `RKS_ASSERT_INV(a_inv_next_id, next_id_i == first_free)
  `RKS_ASSERT_INV(a_inv_avail, avail_i == avail)

endmodule
