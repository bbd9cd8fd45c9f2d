// Register file unit reference models

package tb_rks_prf_model;
  import rks_pkg::*;
  import tb_rks_read_arb::*;

  localparam int NUM_REQ = NUM_PORTS - NUM_ALU;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  function automatic int reg_key(reg_class_e rclass, int preg);
    return (rclass == RC_FP) ? 1024 + preg : preg;
  endfunction

  // Ready bits and load-dependency vectors, one entry per register and class
  class sb_model;
    bit     ready[int];
    ldvec_t ldvec[int];

    function new();
      for (int r = 0; r < NUM_PREG_INT; r++) begin
        ready[reg_key(RC_INT, r)] = 1'b1;
        ldvec[reg_key(RC_INT, r)] = '0;
      end
      for (int r = 0; r < NUM_PREG_FP; r++) begin
        ready[reg_key(RC_FP, r)] = 1'b1;
        ldvec[reg_key(RC_FP, r)] = '0;
      end
    endfunction

    // Scoreboard state seen at DS, with the masks of the cycle applied
    function automatic src_rdy_t read(pr_t src, bit in_group, ldvec_t clear, ldvec_t cancel);
      src_rdy_t result;
      int       key;
      result = '0;
      if (!src.valid) begin
        result.ready = 1'b1;
        return result;
      end
      if (in_group) return result;
      if ((src.rclass == RC_FP) && !HAS_FP) begin
        result.ready = 1'b1;
        return result;
      end
      key = reg_key(src.rclass, int'(src.preg));
      result.ready = ready[key] && ((ldvec[key] & cancel) == '0);
      result.ldvec = result.ready ? (ldvec[key] & ~clear) : '0;
      return result;
    endfunction

    // End-of-cycle update: masks, then wakeups, then DS destinations
    function automatic void update(wakeup_t wakes[$], pr_t ds_dst[$], ldvec_t clear,
                                   ldvec_t cancel);
      foreach (ready[key]) begin
        if ((ldvec[key] & cancel) != '0) begin
          ready[key] = 1'b0;
          ldvec[key] = '0;
        end else begin
          ldvec[key] = ldvec[key] & ~clear;
        end
      end
      foreach (wakes[i]) begin
        int key;
        if (!wakes[i].valid) continue;
        key = reg_key(wakes[i].rclass, int'(wakes[i].preg));
        if ((wakes[i].ldvec & cancel) != '0) begin
          ready[key] = 1'b0;
          ldvec[key] = '0;
        end else begin
          ready[key] = 1'b1;
          ldvec[key] = wakes[i].ldvec & ~clear;
        end
      end
      foreach (ds_dst[i]) begin
        int key;
        if (!ds_dst[i].valid) continue;
        key = reg_key(ds_dst[i].rclass, int'(ds_dst[i].preg));
        ready[key] = 1'b0;
        ldvec[key] = '0;
      end
    endfunction
  endclass

  // Values written to the register files, in write order per register
  typedef struct {
    longint wb;        // cycle of the register-file write
    longint rdy;       // first select cycle of a speculative consumer
    longint rdy_conf;  // first select cycle of a consumer that needs a confirmed value
    xlen_t  val;
    bit     known;
    int     owner;
  } version_t;

  class value_model;
    version_t vers[int][$];

    function automatic void add(int key, version_t v);
      vers[key].push_back(v);
      if (vers[key].size() > 6) void'(vers[key].pop_front());
    endfunction

    // Rewrite the version written by one producer
    function automatic void set_owner(int key, int owner, longint wb, longint rdy, longint rdy_conf,
                                      xlen_t val, bit known);
      if (!vers.exists(key)) return;
      foreach (vers[key][i]) begin
        if (vers[key][i].owner == owner) begin
          vers[key][i].wb       = wb;
          vers[key][i].rdy      = rdy;
          vers[key][i].rdy_conf = rdy_conf;
          vers[key][i].val      = val;
          vers[key][i].known    = known;
        end
      end
    endfunction

    // A killed producer leaves an unknown value and no reader
    function automatic void kill_owner(int key, int owner);
      if (!vers.exists(key)) return;
      foreach (vers[key][i]) begin
        if (vers[key][i].owner == owner) begin
          vers[key][i].known    = 1'b0;
          vers[key][i].rdy      = NEVER;
          vers[key][i].rdy_conf = NEVER;
        end
      end
    endfunction

    // A reset drops every write still in the pipeline
    function automatic void drop_after(longint cycle);
      foreach (vers[key]) begin
        foreach (vers[key][i]) begin
          if (vers[key][i].wb > cycle) begin
            vers[key][i].known    = 1'b0;
            vers[key][i].rdy      = NEVER;
            vers[key][i].rdy_conf = NEVER;
          end
        end
      end
    endfunction

    // Value a consumer in EX in this cycle must see
    function automatic bit expect_value(int key, longint ex_cycle, output xlen_t val);
      val = '0;
      if (!vers.exists(key)) return 1'b0;
      for (int i = vers[key].size() - 1; i >= 0; i--) begin
        if (vers[key][i].wb <= ex_cycle) begin
          val = vers[key][i].val;
          return vers[key][i].known;
        end
      end
      return 1'b0;
    endfunction

    // A source may be read by a uop selected in this cycle
    function automatic bit readable(int key, longint sel_cycle, bit confirmed);
      if (!vers.exists(key) || (vers[key].size() == 0)) return 1'b1;
      return (confirmed ? vers[key][$].rdy_conf : vers[key][$].rdy) <= sel_cycle;
    endfunction

    function automatic bit has_known(int key);
      if (!vers.exists(key) || (vers[key].size() == 0)) return 1'b0;
      return vers[key][$].known;
    endfunction
  endclass

endpackage
