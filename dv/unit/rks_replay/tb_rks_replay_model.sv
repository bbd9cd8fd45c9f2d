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

  // Squash test written from the squash record's rule: the whole thread, or
  // ROB ids from first up to stop, circularly within the partition
  function automatic bit squash_kills(squash_t sq, tid_t tid, robid_t robid, int part);
    int unsigned offset;
    int unsigned length;
    if (!sq.valid || sq.tid != tid) return 1'b0;
    if (sq.all) return 1'b1;
    offset = (int'(robid) - int'(sq.first) + part) % part;
    length = (int'(sq.stop) - int'(sq.first) + part) % part;
    return offset < length;
  endfunction

  // Slot table and expected masks, written from the load-hit speculation rules
  class replay_model_c;
    int owner[NUM_SHADOW];  // load id, -1 when free
    load_c loads[int];
    int part;
    int pending_id = -1;  // load whose hit or miss came last cycle
    int pending_kind;
    ldvec_t kill_pending;  // slots of loads squashed last cycle

    function new(int part_size);
      part = part_size;
      reset();
    endfunction

    function void reset();
      foreach (owner[s]) owner[s] = -1;
      loads.delete();
      pending_id   = -1;
      kill_pending = '0;
    endfunction

    function bit slot_free(int s);
      return owner[s] < 0;
    endfunction

    function bit any_free();
      foreach (owner[s]) if (owner[s] < 0) return 1'b1;
      return 1'b0;
    endfunction

    function bit kills(squash_t sq, load_c l);
      return squash_kills(sq, l.tid, l.robid, part);
    endfunction

    // Expected masks of this cycle. A squash clears its slots one cycle
    // later, and a response resolved in the squash cycle still counts.
    function void expect_masks(output ldvec_t clear, output ldvec_t cancel);
      clear  = kill_pending;
      cancel = '0;
      if (pending_id >= 0) begin
        load_c l = loads[pending_id];
        if (pending_kind == RSP_HIT) clear[l.slot] = 1'b1;
        else cancel[l.slot] = 1'b1;
      end
    endfunction

    // End of cycle: apply masks, allocation and the response of this cycle.
    // Returns whether the response was matched to a slot.
    function bit advance(longint cycle, squash_t sq, ldvec_t clear, ldvec_t cancel, int alloc_id,
                         int alloc_slot, int rsp_id, int rsp_kind);
      ldvec_t next_kill;
      bit     matched;

      // A response matches a slot still held by its live load
      pending_id = -1;
      matched    = 1'b0;
      if (rsp_id >= 0) begin
        load_c l = loads[rsp_id];
        if (l.slot >= 0 && owner[l.slot] == l.id && l.killed_cycle < 0 && !kills(sq, l)) begin
          pending_id   = rsp_id;
          pending_kind = rsp_kind;
          matched      = 1'b1;
        end
      end

      // Slots whose load this squash kills, unless freed in this cycle
      next_kill = '0;
      foreach (owner[s]) begin
        if (owner[s] >= 0 && !clear[s] && !cancel[s] && kills(sq, loads[owner[s]])) begin
          next_kill[s] = 1'b1;
        end
      end
      if (alloc_id >= 0 && kills(sq, loads[alloc_id])) next_kill[alloc_slot] = 1'b1;
      kill_pending = next_kill;

      foreach (loads[i]) begin
        if (loads[i].killed_cycle < 0 && kills(sq, loads[i])) begin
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
      return matched;
    endfunction
  endclass

endpackage
