// Rename reference model

package tb_rks_rename_model_pkg;
  import rks_pkg::*;

  localparam int unsigned BufMax = RB_DEPTH + RENAME_WIDTH;

  // Expected results of one RN1 cycle
  class rn1_result;
    logic                           valid;
    logic                           live;
    tid_t                           tid;
    int unsigned                    count;
    int unsigned                    int_pops;
    int unsigned                    fp_pops;
    int unsigned                    loads;
    int unsigned                    stores;
    rn_uop_t     [RENAME_WIDTH-1:0] uop;
    preg_alloc_t [RENAME_WIDTH-1:0] alloc;
    ckpt_take_t                     take;
    int unsigned                    in_group_srcs;
  endclass

  class rename_model;
    // Rename buffers in program order
    dec_uop_t    buffer       [ NUM_THREADS] [BufMax];
    int unsigned buffer_count [ NUM_THREADS];

    // Speculative maps indexed by architectural register number
    preg_t       int_map      [ NUM_THREADS] [    32];
    preg_t       fp_map       [ NUM_THREADS] [    32];

    // Group between RN0 and RN1
    logic        rn1_valid;
    tid_t        rn1_tid;
    int unsigned rn1_count;
    port_e       rn1_port     [RENAME_WIDTH];
    dec_uop_t    rn1_uop      [RENAME_WIDTH];

    // Map after the whole RN1 group, written at the clock edge
    preg_t       rn1_int_after[          32];
    preg_t       rn1_fp_after [          32];

    // Credits due in the next cycle
    int unsigned credit_next  [ NUM_THREADS];

    function new();
      reset();
    endfunction

    function void reset();
      for (int t = 0; t < NUM_THREADS; t++) begin
        buffer_count[t] = 0;
        credit_next[t]  = 0;
        for (int i = 0; i < 32; i++) begin
          int_map[t][i] = (i >= 1 && i <= NUM_AREG_INT) ? preg_t'(t * NUM_AREG_INT + i - 1) : '0;
          fp_map[t][i]  = preg_t'(t * 32 + i);
        end
      end
      rn1_valid = 1'b0;
    endfunction

    // Resource needs of one uop
    static function rb_need_t need_of(dec_uop_t uop);
      rb_need_t need;
      need = '0;
      need.valid = 1'b1;
      need.int_dst = uop.dst.valid && uop.dst.rclass == RC_INT && uop.dst.idx != 0;
      need.fp_dst = HAS_FP && uop.dst.valid && uop.dst.rclass == RC_FP;
      case (uop.uclass)
        UC_BRANCH, UC_JAL, UC_JALR, UC_CSR, UC_SYSTEM: need.steer = STEER_ALU0;
        UC_MUL, UC_DIV: need.steer = STEER_ALU2;
        UC_ALU: need.steer = STEER_ANY;
        UC_LOAD, UC_STORE, UC_AMO: need.steer = STEER_MEM;
        UC_FP_FMA: need.steer = STEER_FP0;
        UC_FP_MISC, UC_FP_DIV: need.steer = STEER_FP1;
        default: need.steer = STEER_NONE;
      endcase
      need.load = uop.uclass == UC_LOAD || uop.uclass == UC_AMO;
      need.store = uop.uclass == UC_STORE;
      need.ckpt = uop.ckpt_req;
      need.serialize = uop.serialize;
      return need;
    endfunction

    // Read the current map
    function preg_t lookup(tid_t tid, areg_t areg);
      if (areg.rclass == RC_FP) return fp_map[tid][areg.idx];
      return int_map[tid][areg.idx];
    endfunction

    // Rename the RN1 group one uop after another
    function rn1_result rn1_eval(squash_t squash, preg_t fl_int[RENAME_WIDTH],
                                 preg_t fl_fp[RENAME_WIDTH], robid_t rob_tail, part_t part,
                                 lq_idx_t lq_tail, sq_idx_t sq_tail, logic sq_any, logic ckpt_avail,
                                 ckpt_id_t ckpt_id);
      rn1_result r = new();
      preg_t     work_int   [32];
      preg_t     work_fp    [32];
      logic      written_int[32];
      logic      written_fp [32];
      // A group whose thread is squashed in this cycle still drives its pops,
      // allocations, take and summary, but enters neither DS nor the map
      r.valid = rn1_valid;
      r.live = rn1_valid && !(squash.valid && squash.tid == rn1_tid);
      r.tid = rn1_tid;
      r.count = rn1_count;
      r.int_pops = 0;
      r.fp_pops = 0;
      r.loads = 0;
      r.stores = 0;
      r.uop = '0;
      r.alloc = '0;
      r.take = '0;
      r.in_group_srcs = 0;
      if (!r.valid) return r;
      for (int i = 0; i < 32; i++) begin
        work_int[i] = int_map[rn1_tid][i];
        work_fp[i] = fp_map[rn1_tid][i];
        written_int[i] = 1'b0;
        written_fp[i] = 1'b0;
      end
      for (int k = 0; k < int'(rn1_count); k++) begin
        dec_uop_t u = rn1_uop[k];
        rb_need_t need = need_of(u);
        rn_uop_t  o = '0;
        areg_t    src               [3];
        pr_t      psrc              [3];
        logic     in_group          [3];
        src[0] = u.src1;
        src[1] = u.src2;
        src[2] = u.src3;
        for (int j = 0; j < 3; j++) begin
          psrc[j] = '0;
          in_group[j] = 1'b0;
          psrc[j].rclass = src[j].rclass;
          if (src[j].rclass == RC_FP) begin
            psrc[j].valid = src[j].valid && HAS_FP;
            psrc[j].preg  = work_fp[src[j].idx];
            in_group[j]   = src[j].valid && written_fp[src[j].idx];
          end else begin
            psrc[j].valid = src[j].valid && src[j].idx != 0;
            psrc[j].preg  = work_int[src[j].idx];
            in_group[j]   = psrc[j].valid && written_int[src[j].idx];
          end
          if (in_group[j]) r.in_group_srcs++;
        end
        o.valid = 1'b1;
        o.tid = rn1_tid;
        o.robid = part.base | ((rob_tail + robid_t'(k)) & part.mask);
        o.pc = u.pc;
        o.rvc = u.rvc;
        o.insn = u.insn;
        o.uclass = u.uclass;
        o.op = u.op;
        o.word = u.word;
        o.size = u.size;
        o.usign = u.usign;
        o.rm = u.rm;
        o.port = rn1_port[k];
        o.psrc1 = psrc[0];
        o.psrc2 = psrc[1];
        o.psrc3 = psrc[2];
        o.src_in_group = {in_group[2], in_group[1], in_group[0]};
        o.imm_valid = u.imm_valid;
        o.imm = u.imm;
        o.pred_npc = u.pred_npc;
        o.exc_valid = u.exc_valid;
        o.exc_cause = u.exc_cause;
        o.serialize = u.serialize;
        o.lq_idx = lq_tail + lq_idx_t'(r.loads);
        o.sq_idx = sq_tail + sq_idx_t'(r.stores);
        o.sq_any = sq_any || r.stores != 0;
        o.pdst_old = (u.dst.rclass == RC_FP) ? work_fp[u.dst.idx] : work_int[u.dst.idx];
        o.adst = u.dst;
        o.adst.valid = need.int_dst || need.fp_dst;
        o.pdst.valid = need.int_dst || need.fp_dst;
        o.pdst.rclass = u.dst.rclass;
        if (need.int_dst) begin
          o.pdst.preg = fl_int[r.int_pops];
          r.int_pops++;
          work_int[u.dst.idx] = o.pdst.preg;
          written_int[u.dst.idx] = 1'b1;
        end
        if (need.fp_dst) begin
          o.pdst.preg = fl_fp[r.fp_pops];
          r.fp_pops++;
          work_fp[u.dst.idx] = o.pdst.preg;
          written_fp[u.dst.idx] = 1'b1;
        end
        if (need.int_dst || need.fp_dst) begin
          r.alloc[k].valid = 1'b1;
          r.alloc[k].tid = rn1_tid;
          r.alloc[k].rclass = need.fp_dst ? RC_FP : RC_INT;
          r.alloc[k].preg = o.pdst.preg;
        end
        if (need.load) r.loads++;
        if (need.store) r.stores++;
        if (need.ckpt) begin
          o.ckpt_valid = ckpt_avail;
          o.ckpt_none = !ckpt_avail;
          o.ckpt_id = ckpt_id;
          if (ckpt_avail) begin
            r.take.valid = 1'b1;
            r.take.tid   = rn1_tid;
            for (int i = 1; i <= NUM_AREG_INT; i++) r.take.int_map[i-1] = work_int[i];
            for (int i = 0; i < NUM_AREG_FP; i++) r.take.fp_map[i] = HAS_FP ? work_fp[i] : '0;
            r.take.robid = o.robid;
            r.take.rob_tail = part.base | ((rob_tail + robid_t'(k + 1)) & part.mask);
            r.take.lq_tail = lq_tail + lq_idx_t'(r.loads);
            r.take.sq_tail = sq_tail + sq_idx_t'(r.stores);
            r.take.slot = ($clog2(RENAME_WIDTH))'(k);
          end
        end
        r.uop[k] = o;
      end
      // Keep the map after the whole group for the clock edge
      for (int i = 0; i < 32; i++) begin
        rn1_int_after[i] = work_int[i];
        rn1_fp_after[i]  = work_fp[i];
      end
      return r;
    endfunction

    // Advance the model across one clock edge
    function void clock(rn1_result r, squash_t squash, restore_t restore, walk_t walk[WALK_WIDTH],
                        map_copy_t copy, logic dec_valid[RENAME_WIDTH],
                        dec_uop_t dec_uop[RENAME_WIDTH], pick_t pick);
      logic pick_taken;

      // Map writers, lowest priority first
      if (r.live) begin
        for (int i = 0; i < 32; i++) begin
          int_map[r.tid][i] = rn1_int_after[i];
          fp_map[r.tid][i]  = rn1_fp_after[i];
        end
      end
      for (int k = 0; k < WALK_WIDTH; k++) begin
        if (walk[k].valid && walk[k].map_write) begin
          if (walk[k].rclass == RC_FP) fp_map[walk[k].tid][walk[k].areg] = walk[k].preg_old;
          else if (walk[k].areg != 0) int_map[walk[k].tid][walk[k].areg] = walk[k].preg_old;
        end
      end
      if (restore.valid) begin
        for (int i = 1; i <= NUM_AREG_INT; i++) int_map[restore.tid][i] = restore.int_map[i-1];
        for (int i = 0; i < NUM_AREG_FP; i++) fp_map[restore.tid][i] = restore.fp_map[i];
      end
      if (copy.valid) begin
        for (int i = 1; i <= NUM_AREG_INT; i++) int_map[copy.tid][i] = copy.int_map[i-1];
        for (int i = 0; i < NUM_AREG_FP; i++) fp_map[copy.tid][i] = copy.fp_map[i];
      end

      // Move the pick into RN1
      pick_taken = pick.valid && !(squash.valid && squash.tid == pick.tid);
      for (int t = 0; t < NUM_THREADS; t++) credit_next[t] = 0;
      rn1_valid = pick_taken;
      if (pick_taken) begin
        rn1_tid   = pick.tid;
        rn1_count = pick.count;
        for (int k = 0; k < RENAME_WIDTH; k++) begin
          rn1_port[k] = pick.port[k];
          rn1_uop[k]  = buffer[pick.tid][k];
        end
        for (int i = 0; i < int'(buffer_count[pick.tid]); i++) begin
          if (i + int'(pick.count) < int'(BufMax))
            buffer[pick.tid][i] = buffer[pick.tid][i+pick.count];
        end
        buffer_count[pick.tid] -= pick.count;
        credit_next[pick.tid] = pick.count;
      end

      // Flush a squashed thread
      if (squash.valid) begin
        credit_next[squash.tid]  = buffer_count[squash.tid];
        buffer_count[squash.tid] = 0;
      end

      // Append decode slots in slot order
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        if (dec_valid[s]) begin
          tid_t t = dec_uop[s].tid;
          if (squash.valid && squash.tid == t) begin
            credit_next[t]++;
          end else begin
            buffer[t][buffer_count[t]] = dec_uop[s];
            buffer_count[t]++;
          end
        end
      end
    endfunction
  endclass

endpackage
