// Checkpoint table reference model

package tb_rks_ckpt_model;
  import rks_pkg::*;

  class ckpt_entry;
    bit       live;
    int       owner;
    int       robid;
    int_map_t int_map;
    fp_map_t  fp_map;
    int       rob_tail;
    int       lq_tail;
    int       sq_tail;
    bit       held     [2][int];  // allocated-since registers per class
  endclass

  class ckpt_model;
    ckpt_entry entry[NUM_CKPT];

    function new();
      foreach (entry[i]) entry[i] = new();
      reset();
    endfunction

    function void reset();
      foreach (entry[i]) begin
        entry[i].live = 1'b0;
        entry[i].held[0].delete();
        entry[i].held[1].delete();
      end
    endfunction

    function int held_by(int t);
      int n = 0;
      foreach (entry[i]) if (entry[i].live && entry[i].owner == t) n++;
      return n;
    endfunction

    function bit any_free();
      foreach (entry[i]) if (!entry[i].live) return 1'b1;
      return 1'b0;
    endfunction

    function bit avail(int t);
      return any_free() && held_by(t) < int'(CKPT_PER_THREAD);
    endfunction

    // The next take gets the lowest free checkpoint
    function int next_id();
      foreach (entry[i]) if (!entry[i].live) return i;
      return -1;
    endfunction

    function void take(int id, int owner, int robid, int_map_t int_map, fp_map_t fp_map,
                       int rob_tail, int lq_tail, int sq_tail);
      entry[id].live     = 1'b1;
      entry[id].owner    = owner;
      entry[id].robid    = robid;
      entry[id].int_map  = int_map;
      entry[id].fp_map   = fp_map;
      entry[id].rob_tail = rob_tail;
      entry[id].lq_tail  = lq_tail;
      entry[id].sq_tail  = sq_tail;
      entry[id].held[0].delete();
      entry[id].held[1].delete();
    endfunction

    // A register allocated by the owner sets its bit in the given checkpoints
    function void alloc(int owner, int cls, int preg, int skip_id);
      foreach (entry[i]) begin
        if (entry[i].live && entry[i].owner == owner && i != skip_id)
          entry[i].held[cls][preg] = 1'b1;
      end
    endfunction

    function void add_to(int id, int cls, int preg);
      entry[id].held[cls][preg] = 1'b1;
    endfunction

    // A walk free clears the register from every live checkpoint of the thread
    function void walk_free(int owner, int cls, int preg);
      foreach (entry[i]) begin
        if (entry[i].live && entry[i].owner == owner) entry[i].held[cls].delete(preg);
      end
    endfunction

    function void release_id(int id);
      entry[id].live = 1'b0;
    endfunction

    // Release the owner's checkpoints whose branch is killed by a squash
    function void squash(int owner, bit all, int first, int head, int mask);
      foreach (entry[i]) begin
        if (entry[i].live && entry[i].owner == owner) begin
          if (all || (((entry[i].robid - head) & mask) >= ((first - head) & mask))) begin
            entry[i].live = 1'b0;
          end
        end
      end
    endfunction

    // Restore: clear the vectors from the owner's other checkpoints, release
    // the checkpoint and every younger one of the owner
    function void restore(int id, int head, int mask);
      int owner = entry[id].owner;
      int age = (entry[id].robid - head) & mask;
      foreach (entry[i]) begin
        if (i == id || !entry[i].live || entry[i].owner != owner) continue;
        for (int c = 0; c < 2; c++) begin
          foreach (entry[id].held[c][p]) entry[i].held[c].delete(p);
        end
        if (((entry[i].robid - head) & mask) > age) entry[i].live = 1'b0;
      end
      entry[id].live = 1'b0;
    endfunction
  endclass

endpackage
