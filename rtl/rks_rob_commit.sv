// Commit slot assignment across threads

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_rob_commit
  import rks_pkg::*;
  import rks_rob_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic [ NUM_THREADS-1:0][CMT_CNT_W-1:0] offer_i,
    input  logic                                   trap_slot_i,
    input  tid_t                                   trap_tid_i,
    input  tid_t                                   first_i,
    output logic [COMMIT_WIDTH-1:0]                slot_valid_o,
    output tid_t [COMMIT_WIDTH-1:0]                slot_tid_o,
    output logic [COMMIT_WIDTH-1:0][          1:0] slot_offset_o,
    output logic [ NUM_THREADS-1:0][CMT_CNT_W-1:0] take_o
);

  localparam int unsigned SUM_W = $clog2(NUM_THREADS * COMMIT_WIDTH + 2);

  logic [NUM_THREADS-1:0][  CMT_CNT_W-1:0] start;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead;

  // Mark the threads served ahead of each thread, from the pointer flops
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int u = 0; u < NUM_THREADS; u++) begin
        ahead[t][u] = tid_t'(tid_t'(u) - first_i) < tid_t'(tid_t'(t) - first_i);
      end
    end
  end

  // Give each thread in turn what it offers while slots remain. Each thread's
  // first slot is the saturated sum of the offers ahead of it, formed for all
  // threads in parallel, because the offers settle late.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [    SUM_W-1:0] sum;
      logic [CMT_CNT_W-1:0] room;
      sum = SUM_W'(trap_slot_i);
      for (int u = 0; u < NUM_THREADS; u++) begin
        if (ahead[t][u]) begin
          sum = sum + SUM_W'(offer_i[u]);
        end
      end
      start[t] = (sum > SUM_W'(COMMIT_WIDTH)) ? CMT_CNT_W'(COMMIT_WIDTH) : CMT_CNT_W'(sum);
      room = CMT_CNT_W'(COMMIT_WIDTH) - start[t];
      take_o[t] = (offer_i[t] < room) ? offer_i[t] : room;
    end
  end

  // Map slots back to threads and offsets
  always_comb begin
    slot_valid_o  = '0;
    slot_tid_o    = '0;
    slot_offset_o = '0;
    if (trap_slot_i) begin
      slot_valid_o[0] = 1'b1;
      slot_tid_o[0]   = trap_tid_i;
    end
    for (int s = 0; s < COMMIT_WIDTH; s++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if ((CMT_CNT_W'(s) >= start[t]) && (CMT_CNT_W'(s) < start[t] + take_o[t])) begin
          slot_valid_o[s]  = 1'b1;
          slot_tid_o[s]    = tid_t'(t);
          slot_offset_o[s] = 2'(CMT_CNT_W'(s) - start[t]);
        end
      end
    end
  end

  // Check that slots are filled from slot 0 without gaps
  for (genvar s = 1; s < COMMIT_WIDTH; s++) begin : g_dense
    `RKS_ASSERT_INV(a_slots_dense, !slot_valid_o[s] || slot_valid_o[s-1])
  end

endmodule
