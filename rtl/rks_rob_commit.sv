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

  logic [NUM_THREADS-1:0][CMT_CNT_W-1:0] start;

  // Give each thread in turn what it offers while slots remain
  always_comb begin
    logic [CMT_CNT_W-1:0] used;
    logic [CMT_CNT_W-1:0] left;
    tid_t                 t;
    used   = CMT_CNT_W'(trap_slot_i);
    take_o = '0;
    start  = '0;
    for (int j = 0; j < NUM_THREADS; j++) begin
      t         = tid_t'(first_i + tid_t'(j));
      left      = CMT_CNT_W'(COMMIT_WIDTH) - used;
      start[t]  = used;
      take_o[t] = (offer_i[t] < left) ? offer_i[t] : left;
      used      = used + take_o[t];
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
