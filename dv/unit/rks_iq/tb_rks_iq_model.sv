// Scheduler reference model

package tb_rks_iq_model;
  import rks_pkg::*;
  import tb_rks_read_arb::*;

  typedef enum int {
    PART_WAIT,
    PART_HELD,
    PART_DONE
  } part_e;

  localparam int NUM_REQ = NUM_PORTS - NUM_ALU;

  // Kinds of waiting part and the most cycles in a row the oldest ready part
  // of its port may go unselected
  typedef enum int {
    WAIT_ALU,
    WAIT_SHORT,
    WAIT_MUL,
    WAIT_DIV,
    WAIT_LOAD,
    WAIT_FP0,
    WAIT_FP1,
    WAIT_FPDIV,
    WAIT_NONE
  } wait_kind_e;

  localparam int NUM_WAIT_KINDS = 8;
  localparam int WAIT_BOUND[NUM_WAIT_KINDS] = '{
      2,
      4,
      12,
      DIV_LATENCY,
      RR_REFUSE_MAX + 1,
      RR_REFUSE_MAX,
      2 * RR_REFUSE_MAX,
      FPDIV_LATENCY - 1 + RR_REFUSE_MAX
  };
  localparam string WAIT_NAME[NUM_WAIT_KINDS] = '{
      "ALU0/ALU1",
      "ALU2 single-cycle",
      "multiply",
      "divide",
      "load",
      "FP0",
      "FP1 2-cycle",
      "FP1 divide"
  };

  // Inputs of one cycle
  typedef struct {
    rn_uop_t      ds_uop[RENAME_WIDTH];
    src_rdy_t     ds_rdy[RENAME_WIDTH][3];
    squash_t      squash;
    robid_t       rob_head[NUM_THREADS];
    wakeup_t      late[NUM_LATE_WAKE];
    shadow_free_t shadow_free;
    ldvec_t       clear;
    ldvec_t       cancel;
    bit           fill_pending;
    fp_csr_t      fp_csr[NUM_THREADS];
    tmask_t       restore_mask;
  } in_t;

  // Expected outputs of one cycle
  typedef struct {
    issue_t        iss[NUM_PORTS];
    wakeup_t       wake[NUM_WAKE];
    shadow_alloc_t alloc;
    int            freed[NUM_IQ][NUM_THREADS];
  } out_t;

  class entry_c;
    longint seq;
    rn_uop_t uop;
    bit rdy[3];
    ldvec_t vec[3];
    part_e a;
    part_e b;
    longint early[3];  // cycle of the ALU, multiply, divide or load wakeup
    int passed;  // cycles in a row passed over for its read ports
    int passed_total;
    int ready_wait;  // cycles in a row the oldest ready part, not selected
  endclass

  // Delayed wakeup of a multiply, divide or load
  class pending_c;
    int      kind;  // 0 multiply, 1 divide, 2 load
    longint  due;
    longint  sel_cycle;
    tid_t    tid;
    robid_t  robid;
    pr_t     pdst;
    lq_idx_t lq_idx;
    ldvec_t  vec;
  endclass

  // Uop that left its queue, for the testbench's ROB view
  typedef struct {
    tid_t   tid;
    robid_t robid;
    bit     squashed;
  } leave_t;

  class iq_model_c;
    entry_c        entries             [             $];
    pending_c      pend                [             $];
    longint        next_seq;
    longint        cycle;
    bit            alu2_claim[longint];
    bit            fp1_claim[longint];
    longint        div_free_at;
    longint        fpdiv_free_at;
    issue_t        iss_reg             [     NUM_PORTS];
    int            release_reg         [        NUM_IQ] [NUM_THREADS];
    leave_t        left                [             $];
    arb_model      arb;
    int            max_passed;
    int            max_alu_passed;
    int            n_passed;
    int            n_alu_passed;
    bit            short_wait;
    int            max_wait            [NUM_WAIT_KINDS];

    // Shadow slot resolving in this cycle: the allocation of three cycles
    // before, unless a squash killed its load since
    ldvec_t        resolving;
    shadow_alloc_t alloc_hist          [             2];
    shadow_alloc_t alloc_now;

    // Selection of the current cycle
    entry_c        sel                 [     NUM_PORTS];
    bit            sel_b               [     NUM_PORTS];
    ldvec_t        sel_vec             [     NUM_PORTS];
    bit            sel_drop            [     NUM_PORTS];
    bit            sel_early           [     NUM_PORTS];
    wakeup_t       wake                [      NUM_WAKE];
    entry_c        oldest              [     NUM_PORTS];
    bit            sel_need            [     NUM_PORTS] [          3];
    rd_port_t      sel_rd              [     NUM_PORTS] [          3];
    int            dem_int             [       NUM_REQ];
    int            dem_fp              [       NUM_REQ];
    bit            busy                [ NUM_IQ_INT_RD];
    bit            alu_wait            [       NUM_ALU];
    // The load port's select would take a load if fill-pending were low
    bit            load_found;
    // ROB heads of the cycle before, -1 after reset
    int            last_head           [   NUM_THREADS];

    // Wait counts run across resets
    function new();
      max_passed     = 0;
      max_alu_passed = 0;
      n_passed       = 0;
      n_alu_passed   = 0;
      foreach (max_wait[k]) max_wait[k] = 0;
      reset();
    endfunction

    function void reset();
      entries.delete();
      pend.delete();
      alu2_claim.delete();
      fp1_claim.delete();
      next_seq      = 0;
      cycle         = 0;
      div_free_at   = 0;
      fpdiv_free_at = 0;
      short_wait    = 1'b0;
      foreach (last_head[t]) last_head[t] = -1;
      foreach (iss_reg[p]) iss_reg[p] = '0;
      foreach (release_reg[q, t]) release_reg[q][t] = 0;
      resolving = '0;
      foreach (alloc_hist[k]) alloc_hist[k] = '0;
      alloc_now = '0;
      // Keep the count of busy lends across resets
      begin
        int busy_lent = (arb == null) ? 0 : arb.n_busy_lent;
        arb = new();
        arb.n_busy_lent = busy_lent;
      end
    endfunction

    static function int queue_of(port_e port);
      case (port)
        PORT_ALU0, PORT_ALU1: return 0;
        PORT_ALU2: return 1;
        PORT_LOAD, PORT_STORE: return 2;
        default: return 3;
      endcase
    endfunction

    static function pr_t src(rn_uop_t u, int s);
      return (s == 0) ? u.psrc1 : (s == 1) ? u.psrc2 : u.psrc3;
    endfunction

    static function bit is_alu_port(port_e p);
      return p == PORT_ALU0 || p == PORT_ALU1 || p == PORT_ALU2;
    endfunction

    static function int alu2_latency(uop_class_e c);
      if (c == UC_MUL) return 2 + MUL_LATENCY;
      if (c == UC_DIV) return 2 + DIV_LATENCY;
      return 3;
    endfunction

    static function int fp1_latency(uop_class_e c);
      return (c == UC_FP_DIV) ? 3 + FPDIV_LATENCY : 3 + FP1_LATENCY;
    endfunction

    static function bit is_short(entry_c e);
      return e.uop.port == PORT_ALU2 && e.uop.uclass != UC_MUL && e.uop.uclass != UC_DIV;
    endfunction

    static function wait_kind_e wait_kind(entry_c e);
      case (e.uop.port)
        PORT_ALU0, PORT_ALU1: return WAIT_ALU;
        PORT_ALU2:
        return (e.uop.uclass == UC_MUL) ? WAIT_MUL : (e.uop.uclass == UC_DIV) ? WAIT_DIV : WAIT_SHORT;
        PORT_LOAD: return WAIT_LOAD;
        PORT_STORE: return WAIT_NONE;
        PORT_FP0: return WAIT_FP0;
        default: return (e.uop.uclass == UC_FP_DIV) ? WAIT_FPDIV : WAIT_FP1;
      endcase
    endfunction

    // Branches and jumps of a thread in its restore cycle
    static function bit restore_held(entry_c e, in_t in);
      return in.restore_mask[e.uop.tid] && (e.uop.uclass inside {UC_BRANCH, UC_JAL, UC_JALR});
    endfunction

    // Sources a part needs: part A of a store only the base, part B the data
    function bit needs(entry_c e, int part, int s);
      if (e.uop.uclass == UC_STORE) return (part == 0) ? (s == 0) : (s == 1);
      return part == 0;
    endfunction

    function ldvec_t part_vec(entry_c e, int part, ldvec_t mask, bit raw);
      ldvec_t v = '0;
      for (int s = 0; s < 3; s++) begin
        if (needs(e, part, s)) v |= raw ? e.vec[s] : (e.vec[s] & ~mask);
      end
      return v;
    endfunction

    // The clear and cancel of the cycle are no part of readiness. A part that
    // needs an empty vector may request when its only bits resolve in this
    // cycle, and a part selected with a bit that is not cleared is dropped
    // behind the select, a speculative uop only for a cancelled bit.
    function bit part_ready(entry_c e, int part, in_t in);
      for (int s = 0; s < 3; s++) begin
        if (needs(e, part, s) && !e.rdy[s]) return 1'b0;
      end
      return 1'b1;
    endfunction

    // An older store blocks a load until its address part has its ports
    function bit store_blocks(entry_c ld, entry_c st);
      return st.seq < ld.seq && st.uop.uclass == UC_STORE && st.uop.tid == ld.uop.tid &&
             st.a == PART_WAIT;
    endfunction

    // Sources of a part read from a register-file port: those not woken by
    // an early wakeup one or two cycles ago
    function bit port_need(entry_c e, int part, int s);
      pr_t x = src(e.uop, s);
      if (!x.valid) return 1'b0;
      if (e.early[s] == cycle - 1 || e.early[s] == cycle - 2) return 1'b0;
      if (e.uop.uclass == UC_STORE) return (part == 0) ? (s == 0) : (s == 1);
      if (part != 0) return 1'b0;
      if (e.uop.port == PORT_FP0 || e.uop.port == PORT_FP1) return 1'b1;
      return s < 2;
    endfunction

    // Sources that need a port in the next cycle, when a wakeup of the
    // cycle before this one no longer counts
    function bit next_need(entry_c e, int part, int s);
      pr_t x = src(e.uop, s);
      if (!x.valid) return 1'b0;
      if (e.early[s] == cycle - 1) return 1'b0;
      if (e.uop.uclass == UC_STORE) return (part == 0) ? (s == 0) : (s == 1);
      if (part != 0) return 1'b0;
      if (e.uop.port == PORT_FP0 || e.uop.port == PORT_FP1) return 1'b1;
      return s < 2;
    endfunction

    // The part fits the read ports its port holds in this cycle
    function bit fits(entry_c e, int part);
      int p = int'(e.uop.port);
      int n_int = 0;
      int n_fp = 0;
      if (is_alu_port(e.uop.port)) begin
        for (int s = 0; s < 2; s++) if (port_need(e, 0, s) && arb.lent(2 * p + s)) return 1'b0;
        return 1'b1;
      end
      for (int s = 0; s < 3; s++) begin
        if (!port_need(e, part, s)) continue;
        if (src(e.uop, s).rclass == RC_INT) n_int++;
        else n_fp++;
      end
      return arb.fits(p - NUM_ALU, n_int, n_fp);
    endfunction

    // Read ports of this cycle's selects, from the loans
    function void read_ports();
      foreach (sel[p]) begin
        int ri = 0;
        int rf = 0;
        for (int s = 0; s < 3; s++) begin
          sel_need[p][s] = (sel[p] != null) && port_need(sel[p], sel_b[p], s);
          sel_rd[p][s]   = '0;
          if (!sel_need[p][s]) continue;
          sel_rd[p][s].valid = 1'b1;
          if (p < NUM_ALU) sel_rd[p][s].idx = 3'(2 * p + s);
          else if (src(sel[p].uop, s).rclass == RC_INT)
            sel_rd[p][s].idx = 3'(arb.int_port(p - NUM_ALU, ri++));
          else sel_rd[p][s].idx = 3'(arb.fp_port(p - NUM_ALU, rf++));
        end
      end
    endfunction

    // Demand of the borrowing ports and busy ALU ports for the next loans
    function void demand(in_t in);
      foreach (dem_int[q]) begin
        dem_int[q] = 0;
        dem_fp[q]  = 0;
      end
      foreach (busy[j]) busy[j] = 1'b0;
      foreach (alu_wait[a]) alu_wait[a] = 1'b0;

      // ALU read ports that no waiting entry and no uop at DS reads
      foreach (arb.idle[j]) arb.idle[j] = 1'b1;
      foreach (entries[i]) begin
        entry_c e = entries[i];
        if (!is_alu_port(e.uop.port) || e.a != PART_WAIT) continue;
        for (int s = 0; s < 2; s++) if (src(e.uop, s).valid) arb.idle[2*int'(e.uop.port)+s] = 1'b0;
      end
      foreach (in.ds_uop[k]) begin
        if (!in.ds_uop[k].valid || !is_alu_port(in.ds_uop[k].port)) continue;
        for (int s = 0; s < 2; s++) begin
          if (src(in.ds_uop[k], s).valid) arb.idle[2*int'(in.ds_uop[k].port)+s] = 1'b0;
        end
      end
      // Parts killed in this cycle still add their demand and make their
      // ports busy, but set no hold
      foreach (entries[i]) begin
        entry_c e = entries[i];
        int     p = int'(e.uop.port);
        if (is_alu_port(
                e.uop.port
            ) && raw_request(
                e, 0, in
            ) && !fits(
                e, 0
            ) && !squash_hit(
                in.squash, e.uop.tid, e.uop.robid
            )) begin
          alu_wait[p] = 1'b1;
        end
        for (int part = 0; part < 2; part++) begin
          int n_int = 0;
          int n_fp = 0;
          if (!raw_request(e, part, in, 1'b1)) continue;
          if (is_alu_port(e.uop.port)) begin
            for (int s = 0; s < 2; s++) if (next_need(e, 0, s)) busy[2*p+s] = 1'b1;
            continue;
          end
          for (int s = 0; s < 3; s++) begin
            if (!next_need(e, part, s)) continue;
            if (src(e.uop, s).rclass == RC_INT) n_int++;
            else n_fp++;
          end
          if (n_int > dem_int[p-NUM_ALU]) dem_int[p-NUM_ALU] = n_int;
          if (n_fp > dem_fp[p-NUM_ALU]) dem_fp[p-NUM_ALU] = n_fp;
        end
      end
    endfunction

    function bit eligible(entry_c e, int part, in_t in);
      return raw_request(e, part, in) && fits(e, part);
    endfunction

    // Request of a part apart from its read ports, or with gates clear its
    // readiness apart from the write-slot, fill and divider gates
    function bit raw_request(entry_c e, int part, in_t in, bit no_gates = 1'b0);
      ldvec_t v;
      bit spec;
      if (part == 1 && (e.uop.uclass != UC_STORE || e.b != PART_WAIT)) return 1'b0;
      if (part == 0 && e.a != PART_WAIT) return 1'b0;
      if (!part_ready(e, part, in)) return 1'b0;
      v    = part_vec(e, part, resolving, 1'b0);
      spec = part == 0 && (e.uop.uclass == UC_ALU || e.uop.uclass == UC_MUL);
      if (!spec && v != '0) return 1'b0;
      if (part == 1) return 1'b1;
      // The ROB-head match is registered, so it uses the head of the cycle before
      if (e.uop.serialize && int'(e.uop.robid) != last_head[e.uop.tid]) return 1'b0;
      if (no_gates) begin
        if (e.uop.port == PORT_LOAD)
          foreach (entries[j]) if (store_blocks(e, entries[j])) return 1'b0;
        return 1'b1;
      end
      // A restoring thread's branches and jumps wait for one cycle
      if (restore_held(e, in)) return 1'b0;
      case (e.uop.port)
        PORT_ALU2: begin
          if (alu2_claim.exists(cycle + alu2_latency(e.uop.uclass))) return 1'b0;
          if (e.uop.uclass == UC_DIV && cycle < div_free_at) return 1'b0;
          if (e.uop.uclass == UC_MUL && short_wait) return 1'b0;
        end
        PORT_FP1: begin
          if (fp1_claim.exists(cycle + fp1_latency(e.uop.uclass))) return 1'b0;
          if (e.uop.uclass == UC_FP_DIV && cycle < fpdiv_free_at) return 1'b0;
          // Only the oldest ready FP divide requests
          if (e.uop.uclass == UC_FP_DIV) begin
            foreach (entries[j]) begin
              if (entries[j] == e) break;
              if (entries[j].uop.port == PORT_FP1 && entries[j].uop.uclass == UC_FP_DIV &&
                  raw_request(
                      entries[j], 0, in, 1'b1
                  ))
                return 1'b0;
            end
          end
        end
        PORT_LOAD: begin
          if (in.fill_pending) return 1'b0;
          foreach (entries[j]) if (store_blocks(e, entries[j])) return 1'b0;
        end
        default: ;
      endcase
      return 1'b1;
    endfunction

    // Outputs of this cycle
    function void evaluate(in_t in, output out_t out);
      foreach (sel[p]) begin
        sel[p]     = null;
        sel_b[p]   = 1'b0;
        sel_vec[p] = '0;
        oldest[p]  = null;
      end

      // Part each port would select with every read port it needs
      foreach (entries[i]) begin
        entry_c e = entries[i];
        int     p = int'(e.uop.port);
        bit     ra = raw_request(e, 0, in);
        bit     rb = raw_request(e, 1, in);
        bit     first;
        // A killed part still requests in the squash cycle and can be selected
        if (!(ra || rb)) continue;
        if (oldest[p] == null) first = 1'b1;
        else if ((p == int'(PORT_STORE)) && (ra != raw_request(oldest[p], 0, in))) first = ra;
        else first = e.seq < oldest[p].seq;
        if (first) oldest[p] = e;
      end

      // Oldest eligible per port; the address part of a store goes first, and
      // on the store port any address part goes ahead of every data part
      foreach (entries[i]) begin
        entry_c e = entries[i];
        int     p = int'(e.uop.port);
        bit     ea = eligible(e, 0, in);
        bit     eb = eligible(e, 1, in);
        bit     first;
        if (sel[p] == null) first = 1'b1;
        else if ((p == int'(PORT_STORE)) && (ea != !sel_b[p])) first = ea;
        else first = e.seq < sel[p].seq;
        if ((ea || eb) && first) begin
          sel[p]     = e;
          sel_b[p]   = !ea;
          sel_vec[p] = ea ? part_vec(e, 0, in.clear, 1'b0) : '0;
        end
      end
      // A load that fits its loan, whatever fill-pending says
      load_found = 1'b0;
      begin
        in_t open_in = in;
        open_in.fill_pending = 1'b0;
        foreach (entries[i]) begin
          if (entries[i].uop.port == PORT_LOAD && eligible(entries[i], 0, open_in)) begin
            load_found = 1'b1;
          end
        end
      end

      // A part selected with a bit that this cycle does not clear is dropped
      // behind the select, a speculative uop only for a cancelled bit
      foreach (sel[p]) begin
        sel_drop[p]  = 1'b0;
        sel_early[p] = 1'b0;
        if (sel[p] == null) continue;
        if (sel_b[p]) begin
          sel_drop[p]  = (sel[p].vec[1] & ~in.clear) != '0;
          sel_early[p] = sel[p].vec[1] != '0;
        end else if (sel[p].uop.uclass == UC_ALU || sel[p].uop.uclass == UC_MUL) begin
          sel_drop[p] = (sel_vec[p] & in.cancel) != '0;
        end else begin
          sel_drop[p]  = sel_vec[p] != '0;
          sel_early[p] = part_vec(sel[p], 0, '0, 1'b1) != '0;
        end
      end
      read_ports();
      demand(in);

      foreach (wake[w]) wake[w] = '0;
      for (int p = 0; p < NUM_ALU; p++) begin
        if (sel[p] != null && !sel_drop[p] && sel[p].uop.pdst.valid &&
            sel[p].uop.uclass != UC_MUL && sel[p].uop.uclass != UC_DIV) begin
          wake[p] = '{
              valid: 1'b1,
              rclass: sel[p].uop.pdst.rclass,
              preg: sel[p].uop.pdst.preg,
              ldvec: sel_vec[p]
          };
        end
      end

      out.alloc = '0;
      foreach (pend[i]) begin
        pending_c d = pend[i];
        if (d.due != cycle) continue;
        if (d.kind == 2) begin
          if (in.shadow_free.valid) begin
            wake[3] = '{
                valid: 1'b1,
                rclass: d.pdst.rclass,
                preg: d.pdst.preg,
                ldvec: ldvec_t'(1) << in.shadow_free.slot
            };
            out.alloc = '{
                valid: 1'b1,
                slot: in.shadow_free.slot,
                tid: d.tid,
                robid: d.robid,
                lq_idx: d.lq_idx
            };
          end
        end else if ((d.vec & in.cancel) == '0) begin
          wake[2] = '{
              valid: d.pdst.valid,
              rclass: d.pdst.rclass,
              preg: d.pdst.preg,
              ldvec: d.vec & ~in.clear
          };
        end
      end

      alloc_now = out.alloc;
      foreach (out.iss[p]) out.iss[p] = iss_reg[p];
      foreach (out.wake[w]) out.wake[w] = wake[w];
      foreach (out.freed[q, t]) out.freed[q][t] = release_reg[q][t];
    endfunction

    // Wakeups of this cycle that reach a source
    function bit woken(pr_t s, in_t in, output ldvec_t v, output bit early);
      bit hit = 1'b0;
      v = '0;
      early = 1'b0;
      for (int w = 0; w < NUM_WAKE + NUM_LATE_WAKE; w++) begin
        wakeup_t x = (w < NUM_WAKE) ? wake[w] : in.late[w-NUM_WAKE];
        if (x.valid && (x.ldvec & in.cancel) == '0 && x.rclass == s.rclass &&
            x.preg == s.preg) begin
          hit = 1'b1;
          v |= x.ldvec & ~in.clear;
          if (w < NUM_WAKE) early = 1'b1;
        end
      end
      return hit;
    endfunction

    // End of the cycle
    function void advance(in_t in);
      int     freed   [   NUM_IQ] [NUM_THREADS];
      entry_c keep    [        $];
      bit     sel_kill[NUM_PORTS];
      foreach (freed[q, t]) freed[q][t] = 0;
      foreach (sel_kill[p]) sel_kill[p] = 1'b0;
      left.delete();
      foreach (sel[p]) begin
        if (sel[p] == null) continue;
        sel_kill[p] = squash_hit(in.squash, sel[p].uop.tid, sel[p].uop.robid) || sel_drop[p];
      end

      // Parts passed over for their read ports. A store or FP part does not
      // count the cycles that follow fill-pending closely enough for their
      // loans to have kept the load port first, and no borrowing part those
      // whose loans left the first port short. A killed part leaves.
      foreach (entries[i]) begin
        entry_c e = entries[i];
        int     p = int'(e.uop.port);
        if (oldest[p] == e && sel[p] != e && !squash_hit(in.squash, e.uop.tid, e.uop.robid)) begin
          if (arb.fill_recent() && !is_alu_port(e.uop.port) && e.uop.port != PORT_LOAD) continue;
          if (arb.unserved && !is_alu_port(e.uop.port)) continue;
          e.passed++;
          e.passed_total++;
          if (is_alu_port(e.uop.port)) begin
            n_alu_passed++;
            if (e.passed > max_alu_passed) max_alu_passed = e.passed;
          end else begin
            n_passed++;
            if (e.passed > max_passed) max_passed = e.passed;
          end
        end else begin
          e.passed = 0;
        end
      end
      // Oldest ready part of each port not selected, and single-cycle ALU2
      // uops left waiting
      begin
        bit short_ready = 1'b0;
        bit short_sel = sel[PORT_ALU2] != null && is_short(sel[PORT_ALU2]);
        foreach (entries[i]) begin
          entry_c     e = entries[i];
          wait_kind_e k = wait_kind(e);
          bit         ready = raw_request(e, 0, in, 1'b1);
          bit         oldest = ready;
          bit         live = !squash_hit(in.squash, e.uop.tid, e.uop.robid);
          // A branch or jump held in its thread's restore cycle stays ready,
          // but the cycle ends its count
          bit         held = restore_held(e, in);
          if (ready && live && is_short(e)) short_ready = 1'b1;
          foreach (entries[j]) begin
            if (entries[j].uop.port == e.uop.port && entries[j].seq < e.seq && raw_request(
                    entries[j], 0, in, 1'b1
                )) begin
              oldest = 1'b0;
            end
          end
          if (k != WAIT_NONE && oldest && live && !held &&
              !(sel[int'(e.uop.port)] == e && !sel_b[int'(e.uop.port)])) begin
            // Cycles whose loans left the first port short are not counted, a
            // store or FP part skips those that kept the load port first, and
            // a load those in which it fits and fill-pending refuses it
            bit paused = arb.unserved ||
                (arb.fill_recent() && e.uop.port != PORT_LOAD) ||
                (e.uop.port == PORT_LOAD && in.fill_pending && fits(
                e, 0
            ));
            if (is_alu_port(e.uop.port) || !paused) e.ready_wait++;
            if (e.ready_wait > max_wait[k]) max_wait[k] = e.ready_wait;
            if (e.ready_wait == WAIT_BOUND[k] + 1) begin
              $display(
                  "INFO: model: cycle %0d %s part t%0d rob%0d unselected %0d cycles, hold %b%b%b short %b victim %0d first %0d",
                  cycle, WAIT_NAME[k], e.uop.tid, e.uop.robid, e.ready_wait, arb.hold[0],
                  arb.hold[1], arb.hold[2], short_wait, arb.victim, arb.first);
            end
          end else begin
            e.ready_wait = 0;
          end
        end
        begin
          bit kept_now = arb.kept;
          bit unserved_now = arb.unserved;
          arb.decide(dem_int, dem_fp, busy, short_wait);
          arb.update_keep(load_found, in.fill_pending, kept_now, unserved_now);
        end
        short_wait = short_ready && !short_sel;
      end
      arb.update_hold(alu_wait);

      // Delayed wakeups: kill, mask, add this cycle's selects
      for (int i = pend.size() - 1; i >= 0; i--) begin
        pending_c d = pend[i];
        bit dead = squash_hit(in.squash, d.tid, d.robid) || d.due <= cycle;
        if (d.kind == 0 && (d.vec & in.cancel) != '0) dead = 1'b1;
        if (dead) pend.delete(i);
        else d.vec &= ~in.clear;
      end
      if (sel[PORT_ALU2] != null && !sel_b[PORT_ALU2]) begin
        entry_c e = sel[PORT_ALU2];
        alu2_claim[cycle+alu2_latency(e.uop.uclass)] = 1'b1;
        if ((e.uop.uclass == UC_MUL || e.uop.uclass == UC_DIV) && !sel_kill[PORT_ALU2]) begin
          pending_c d = new();
          d.kind      = (e.uop.uclass == UC_MUL) ? 0 : 1;
          d.due       = cycle + ((e.uop.uclass == UC_MUL) ? MUL_LATENCY - 1 : DIV_LATENCY - 1);
          d.sel_cycle = cycle;
          d.tid       = e.uop.tid;
          d.robid     = e.uop.robid;
          d.pdst      = e.uop.pdst;
          d.vec       = sel_vec[PORT_ALU2];
          pend.push_back(d);
        end
        if (e.uop.uclass == UC_DIV) div_free_at = cycle + DIV_LATENCY;
      end
      if (HAS_FP && sel[NUM_PORTS-1] != null) begin
        entry_c e = sel[NUM_PORTS-1];
        fp1_claim[cycle+fp1_latency(e.uop.uclass)] = 1'b1;
        if (e.uop.uclass == UC_FP_DIV) fpdiv_free_at = cycle + FPDIV_LATENCY;
      end
      if (sel[PORT_LOAD] != null && !sel_kill[PORT_LOAD] &&
          sel[PORT_LOAD].uop.uclass == UC_LOAD && sel[PORT_LOAD].uop.pdst.valid) begin
        pending_c d = new();
        entry_c   e = sel[PORT_LOAD];
        d.kind      = 2;
        d.due       = cycle + LOAD_LATENCY + 1;
        d.sel_cycle = cycle;
        d.tid       = e.uop.tid;
        d.robid     = e.uop.robid;
        d.pdst      = e.uop.pdst;
        d.lq_idx    = e.uop.lq_idx;
        d.vec       = '0;
        pend.push_back(d);
      end

      // Entries
      foreach (entries[i]) begin
        entry_c e = entries[i];
        int     p = int'(e.uop.port);
        bit     gone;
        bit     selected_a = sel[p] == e && !sel_b[p] && !sel_drop[p];
        bit     selected_b = sel[p] == e && sel_b[p] && !sel_drop[p];
        ldvec_t eff = part_vec(e, 0, in.clear, 1'b0);
        ldvec_t raw = part_vec(e, 0, in.clear, 1'b1);

        if (selected_a)
          e.a = is_alu_port(e.uop.port) ? ((eff != '0) ? PART_HELD : PART_DONE) : PART_DONE;
        else if (e.a == PART_HELD) begin
          if ((raw & in.cancel) != '0) e.a = PART_WAIT;
          else if (eff == '0) e.a = PART_DONE;
        end
        if (selected_b) e.b = PART_DONE;

        for (int s = 0; s < 3; s++) begin
          ldvec_t v;
          bit     hit;
          bit     early;
          if (e.rdy[s] && (e.vec[s] & in.cancel) != '0) begin
            e.rdy[s] = 1'b0;
            e.vec[s] = '0;
          end else begin
            e.vec[s] &= ~in.clear;
          end
          hit = woken(src(e.uop, s), in, v, early);
          if (!e.rdy[s] && hit) begin
            e.rdy[s] = 1'b1;
            e.vec[s] = v;
            if (early) e.early[s] = cycle;
          end
        end

        gone = squash_hit(in.squash, e.uop.tid, e.uop.robid);
        if (gone || (e.a == PART_DONE && e.b == PART_DONE)) begin
          freed[queue_of(e.uop.port)][e.uop.tid]++;
          left.push_back('{tid: e.uop.tid, robid: e.uop.robid, squashed: gone});
        end else begin
          keep.push_back(e);
        end
      end
      entries = keep;

      // Dispatch writes
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        rn_uop_t u = in.ds_uop[k];
        entry_c  e;
        if (!u.valid || u.uclass == UC_NOP) continue;
        if (u.exc_valid || fp_illegal(
                u, in.fp_csr[u.tid]
            ) || squash_hit(
                in.squash, u.tid, u.robid
            )) begin
          freed[queue_of(u.port)][u.tid]++;
          continue;
        end
        e     = new();
        e.seq = next_seq++;
        e.uop = u;
        e.a   = PART_WAIT;
        e.b   = (u.uclass == UC_STORE) ? PART_WAIT : PART_DONE;
        for (int s = 0; s < 3; s++) begin
          pr_t    x = src(u, s);
          ldvec_t v;
          bit     early;
          e.early[s] = -10;
          if (!x.valid) begin
            e.rdy[s] = 1'b1;
            e.vec[s] = '0;
          end else if (u.src_in_group[s]) begin
            e.rdy[s] = 1'b0;
            e.vec[s] = '0;
          end else if (woken(x, in, v, early)) begin
            e.rdy[s] = 1'b1;
            e.vec[s] = v;
            if (early) e.early[s] = cycle;
          end else if (in.ds_rdy[k][s].ready && (in.ds_rdy[k][s].ldvec & in.cancel) == '0) begin
            e.rdy[s] = 1'b1;
            e.vec[s] = in.ds_rdy[k][s].ldvec & ~in.clear;
          end else begin
            e.rdy[s] = 1'b0;
            e.vec[s] = '0;
          end
        end
        entries.push_back(e);
      end

      // Issue registers and release counts
      foreach (iss_reg[p]) begin
        iss_reg[p] = '0;
        if (sel[p] != null && !sel_kill[p]) begin
          rn_uop_t u = sel[p].uop;
          iss_reg[p] = '{
              valid: 1'b1,
              tid: u.tid,
              robid: u.robid,
              port: u.port,
              uclass: u.uclass,
              op: u.op,
              word: u.word,
              size: u.size,
              usign: u.usign,
              rm: u.rm,
              psrc1: u.psrc1,
              psrc2: u.psrc2,
              psrc3: u.psrc3,
              pdst: u.pdst,
              imm_valid: u.imm_valid,
              imm: u.imm,
              pc: u.pc,
              rvc: u.rvc,
              pred_npc: u.pred_npc,
              ckpt_valid: u.ckpt_valid,
              ckpt_id: u.ckpt_id,
              lq_idx: u.lq_idx,
              sq_idx: u.sq_idx,
              sq_any: u.sq_any,
              store_data: sel_b[p],
              ldvec: sel_vec[p],
              rd: {sel_rd[p][2], sel_rd[p][1], sel_rd[p][0]}
          };
        end
      end
      foreach (release_reg[q, t]) release_reg[q][t] = freed[q][t];

      // Slot resolving in the next cycle
      resolving = '0;
      if (alloc_hist[1].valid && !squash_hit(in.squash, alloc_hist[1].tid, alloc_hist[1].robid))
        resolving = ldvec_t'(1) << alloc_hist[1].slot;
      alloc_hist[1] = alloc_hist[0];
      if (squash_hit(in.squash, alloc_hist[1].tid, alloc_hist[1].robid)) alloc_hist[1].valid = 1'b0;
      alloc_hist[0] = alloc_now;
      if (squash_hit(in.squash, alloc_now.tid, alloc_now.robid)) alloc_hist[0].valid = 1'b0;

      foreach (last_head[t]) last_head[t] = int'(in.rob_head[t]);

      // Forget claims in the past
      foreach (alu2_claim[c]) if (c <= cycle) alu2_claim.delete(c);
      foreach (fp1_claim[c]) if (c <= cycle) fp1_claim.delete(c);
      cycle++;
    endfunction

    function int count(int q);
      int n = 0;
      foreach (entries[i]) if (queue_of(entries[i].uop.port) == q) n++;
      return n;
    endfunction
  endclass

endpackage
