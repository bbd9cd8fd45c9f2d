// Free list invariants

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_free_list_check
  import rks_pkg::*;
#(
    parameter int unsigned NUM_REGS  = NUM_PREG_INT,
    parameter int unsigned NUM_FIXED = NUM_THREADS * NUM_AREG_INT,
    parameter int unsigned QUEUE_W   = $clog2(PREPICK_DEPTH + 1)
) (
    input logic                                      clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic  [     NUM_REGS-1:0]                 bitmap_i,
    input preg_t [PREPICK_DEPTH-1:0]                 queue_i,
    input logic  [      QUEUE_W-1:0]                 count_i,
    input logic  [   PREG_CNT_W-1:0]                 free_i,
    input logic  [  NUM_THREADS-1:0][PREG_CNT_W-1:0] occ_i,
    input logic  [  NUM_THREADS-1:0][ GRP_CNT_W-1:0] limit_i,
    input logic  [    GRP_CNT_W-1:0]                 promise_i
);

  localparam int unsigned POOL = NUM_REGS - NUM_FIXED;

  logic queue_in_range;

  // Check that every queued register exists
  always_comb begin
    queue_in_range = 1'b1;
    for (int i = 0; i < PREPICK_DEPTH; i++) begin
      if ((i < int'(count_i)) && (int'(queue_i[i]) >= int'(NUM_REGS))) begin
        queue_in_range = 1'b0;
      end
    end
  end

  `RKS_ASSERT_INV(a_inv_queue_range, queue_in_range)

  // Keep the last promise in the queue, and every limit within what the
  // queue holds beyond it
  `RKS_ASSERT_INV(a_inv_promise_room, int'(promise_i) <= int'(count_i))

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    `RKS_ASSERT_INV(a_inv_limit_room, int'(limit_i[t]) + int'(promise_i) <= int'(count_i))
    `RKS_ASSERT_INV(a_inv_limit_width, int'(limit_i[t]) <= int'(RENAME_WIDTH))
    `RKS_ASSERT_INV(a_inv_occ_pool, int'(occ_i[t]) <= int'(POOL))
  end

  // Keep the free count within the pool and above the queue
  `RKS_ASSERT_INV(a_inv_free_pool, int'(free_i) <= int'(POOL))
  `RKS_ASSERT_INV(a_inv_queue_free, int'(count_i) <= int'(free_i))
  `RKS_ASSERT_INV(a_inv_bitmap_free, $countones(bitmap_i) + int'(count_i) <= int'(POOL))

endmodule
