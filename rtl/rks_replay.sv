// Load shadow slots and replay masks

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_replay
  import rks_pkg::*;
(
    input  logic          clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  squash_t       squash_i,
    input  shadow_alloc_t shadow_alloc_i,
    output shadow_free_t  shadow_free_o,
    input  logic          ld_rsp_valid_i,
    // Data and exception detail belong to rks_prf; a hit with an exception
    // confirms the slot like any hit
    /* verilator lint_off UNUSEDSIGNAL */
    input  load_rsp_t     ld_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ldvec_t        ld_clear_o,
    output ldvec_t        ld_cancel_o
);

  // Slot table
  ldvec_t                        busy_q;
  ldvec_t                        busy_d;
  tid_t         [NUM_SHADOW-1:0] tid_q;
  robid_t       [NUM_SHADOW-1:0] robid_q;
  lq_idx_t      [NUM_SHADOW-1:0] lq_idx_q;

  // Response of the previous cycle, resolved in this one
  ldvec_t                        res_match_q;
  ldvec_t                        res_match_d;
  logic                          res_miss_q;
  logic                          res_miss_d;

  // Slots of squashed loads, cleared in the cycle after the squash
  ldvec_t                        kill_q;
  ldvec_t                        kill_d;

  // Masks of the next cycle, registered so that both outputs leave from flops
  ldvec_t                        clear_q;
  ldvec_t                        clear_d;
  ldvec_t                        cancel_q;
  ldvec_t                        cancel_d;

  shadow_free_t                  offer_q;
  shadow_free_t                  offer_d;

  ldvec_t                        squash_hits;
  ldvec_t                        rsp_match;
  logic                          rsp_resolves;

  // Slots whose load the squash of this cycle kills
  always_comb begin
    for (int s = 0; s < NUM_SHADOW; s++) begin
      squash_hits[s] = busy_q[s] && squash_hit(squash_i, tid_q[s], robid_q[s]);
    end
  end

  // Match a hit or miss to its slot. A slot of a squashed load is left out
  // from its squash cycle on, because it is offered again after its clear and
  // a late response would resolve the next load in it.
  always_comb begin
    rsp_resolves = ld_rsp_valid_i && (ld_rsp_i.kind != LD_FILL);
    for (int s = 0; s < NUM_SHADOW; s++) begin
      rsp_match[s] = rsp_resolves && busy_q[s] && !kill_q[s] &&
                     (tid_q[s] == ld_rsp_i.tid) && (lq_idx_q[s] == ld_rsp_i.lq_idx);
    end
    res_match_d = rsp_match & ~squash_hits;
    res_miss_d  = ld_rsp_i.kind == LD_MISS;
  end

  // Form the resolution masks a cycle ahead. A miss resolved in the squash
  // cycle of its load still cancels, which touches only the load's own
  // dependency tree.
  always_comb begin
    clear_d  = kill_d | (res_miss_d ? '0 : res_match_d);
    cancel_d = res_miss_d ? res_match_d : '0;
  end

  assign ld_clear_o  = clear_q;
  assign ld_cancel_o = cancel_q;

  // Clear squashed slots one cycle later, unless they resolve now. rks_iq
  // still allocates a slot to a load that the squash of the cycle kills, and
  // no response will come for it.
  always_comb begin
    kill_d = squash_hits & ~kill_q & ~res_match_q;
    if (shadow_alloc_i.valid && squash_hit(
            squash_i, shadow_alloc_i.tid, shadow_alloc_i.robid
        )) begin
      kill_d[shadow_alloc_i.slot] = 1'b1;
    end
  end

  // Slot state and the offer of the next cycle
  always_comb begin
    busy_d = busy_q & ~(clear_q | cancel_q);
    if (shadow_alloc_i.valid) begin
      busy_d[shadow_alloc_i.slot] = 1'b1;
    end

    offer_d = '0;
    for (int s = NUM_SHADOW - 1; s >= 0; s--) begin
      if (!busy_d[s]) begin
        offer_d.valid = 1'b1;
        offer_d.slot  = SHADOW_ID_W'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= '0;
      kill_q      <= '0;
      res_match_q <= '0;
      res_miss_q  <= 1'b0;
      clear_q     <= '0;
      cancel_q    <= '0;
      offer_q     <= '{valid: 1'b1, slot: '0};
    end else begin
      busy_q      <= busy_d;
      kill_q      <= kill_d;
      res_match_q <= res_match_d;
      res_miss_q  <= res_miss_d;
      clear_q     <= clear_d;
      cancel_q    <= cancel_d;
      offer_q     <= offer_d;
    end
  end

  // Load identity of each slot, qualified by busy_q
  always_ff @(posedge clk_i) begin
    if (shadow_alloc_i.valid) begin
      tid_q[shadow_alloc_i.slot]    <= shadow_alloc_i.tid;
      robid_q[shadow_alloc_i.slot]  <= shadow_alloc_i.robid;
      lq_idx_q[shadow_alloc_i.slot] <= shadow_alloc_i.lq_idx;
    end
  end

  assign shadow_free_o = offer_q;

`ifndef SYNTHESIS
  logic alloc_matches_rsp;
  assign alloc_matches_rsp = shadow_alloc_i.valid && rsp_resolves &&
                             (shadow_alloc_i.tid == ld_rsp_i.tid) &&
                             (shadow_alloc_i.lq_idx == ld_rsp_i.lq_idx);

  `RKS_ASSERT_INV(a_alloc_offered,
                  !shadow_alloc_i.valid || (offer_q.valid && (shadow_alloc_i.slot == offer_q.slot)))
  `RKS_ASSERT_INV(a_alloc_free_slot, !shadow_alloc_i.valid || !busy_q[shadow_alloc_i.slot])
  `RKS_ASSERT_INV(a_rsp_after_wakeup, !alloc_matches_rsp)
  `RKS_ASSERT_INV(a_rsp_one_slot, $onehot0(rsp_match))
  `RKS_ASSERT_INV(a_resolve_busy_slot, (res_match_q & ~busy_q) == '0)
  `RKS_ASSERT_INV(a_kill_busy_slot, (kill_q & ~busy_q) == '0)
  `RKS_ASSERT_INV(a_masks_disjoint, (ld_clear_o & ld_cancel_o) == '0)
  `RKS_ASSERT_INV(a_clear_resolves, ld_clear_o == (kill_q | (res_miss_q ? '0 : res_match_q)))
  `RKS_ASSERT_INV(a_cancel_resolves, ld_cancel_o == (res_miss_q ? res_match_q : '0))

  // A slot is cancelled only in the cycle after a miss of its own load
  ldvec_t miss_match;
  assign miss_match = (ld_rsp_i.kind == LD_MISS) ? rsp_match : '0;

  `RKS_ASSERT(a_cancel_after_miss, (ld_cancel_o & ~$past(miss_match)) == '0)

  // Miss cancel of a load after a mispredict squash of its thread in the load's shadow. A
  // cancelled load was spared by that squash, so only its younger uops were killed.
  `RKS_COVER(c_corner_miss_squashed, (ld_cancel_o != '0) && (($past
             (squash_i.valid && (squash_i.kind != SQ_TRAP) && (squash_i.tid == ld_rsp_i.tid))
             ) || ($past(squash_i.valid && (squash_i.kind != SQ_TRAP), 2) && ($past
             (squash_i.tid, 2) == $past(ld_rsp_i.tid))) || ($past
             (squash_i.valid && (squash_i.kind != SQ_TRAP), 3) && ($past(squash_i.tid, 3) == $past
             (ld_rsp_i.tid))) || ($past(squash_i.valid && (squash_i.kind != SQ_TRAP), 4) && ($past
             (squash_i.tid, 4) == $past(ld_rsp_i.tid)))))
`endif

endmodule
