// Shadow-slot reference model

package tb_rks_replay_model;
  import rks_pkg::*;

  typedef enum int {
    RSP_HIT,
    RSP_MISS
  } rsp_kind_e;

  // One load as the scheduler and the LSU see it
  class load_c;
    int        id;
    tid_t      tid;
    robid_t    robid;
    lq_idx_t   lq_idx;
    bit        has_dest;
    rsp_kind_e kind;
    bit        exc;
    longint    issue_cycle;
    longint    killed_cycle = -1;
    int        slot         = -1;
    bit        responded;
  endclass

  // Slot table and expected masks, written from the load-hit speculation rules
  class replay_model_c;
    int owner[NUM_SHADOW];  // load id, -1 when free
    load_c loads[int];
    int pending_id = -1;  // load whose hit or miss came last cycle
    int pending_kind;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (owner[s]) owner[s] = -1;
      loads.delete();
      pending_id = -1;
    endfunction

    function bit slot_free(int s);
      return owner[s] < 0;
    endfunction

    function bit any_free();
      foreach (owner[s]) if (owner[s] < 0) return 1'b1;
      return 1'b0;
    endfunction

    // Slots whose load this squash kills
    function ldvec_t squash_mask(squash_t sq);
      ldvec_t m = '0;
      foreach (owner[s]) begin
        if (owner[s] >= 0) begin
          load_c l = loads[owner[s]];
          if (squash_hit(sq, l.tid, l.robid)) m[s] = 1'b1;
        end
      end
      return m;
    endfunction

    // Expected masks of this cycle
    function void expect_masks(squash_t sq, output ldvec_t clear, output ldvec_t cancel);
      ldvec_t killed = squash_mask(sq);
      clear  = killed;
      cancel = '0;
      if (pending_id >= 0) begin
        load_c l = loads[pending_id];
        if (l.slot >= 0 && owner[l.slot] == l.id && !killed[l.slot]) begin
          if (pending_kind == RSP_HIT) clear[l.slot] = 1'b1;
          else cancel[l.slot] = 1'b1;
        end
      end
    endfunction

    // End of cycle: apply masks, allocation and the response of this cycle
    function void advance(longint cycle, squash_t sq, ldvec_t clear, ldvec_t cancel, int alloc_id,
                          int alloc_slot, int rsp_id, int rsp_kind);
      foreach (loads[i]) begin
        if (loads[i].killed_cycle < 0 && squash_hit(sq, loads[i].tid, loads[i].robid)) begin
          loads[i].killed_cycle = cycle;
        end
      end
      foreach (owner[s]) begin
        if (clear[s] || cancel[s]) owner[s] = -1;
      end
      if (alloc_id >= 0) begin
        owner[alloc_slot] = alloc_id;
        loads[alloc_id].slot = alloc_slot;
      end
      pending_id = -1;
      if (rsp_id >= 0) begin
        load_c l = loads[rsp_id];
        if (l.slot >= 0 && owner[l.slot] == l.id) begin
          pending_id   = rsp_id;
          pending_kind = rsp_kind;
        end
      end
    endfunction
  endclass

endpackage
