// Rakvere-SMT front-end model

class rks_tb_fe;
  virtual rks_tb_fe_if        vif;
  rks_tb_cfg                  cfg;
  rks_tb_rng                  rng;
  rks_tb_log                  log;
  rks_tb_flow                 flow;
  rks_tb_stats                stats;
  rks_tb_cap                  cap;

  // Thread state
  bit                         used           [ NUM_THREADS];
  int                         credits        [ NUM_THREADS];
  bit                  [63:0] fetch_pc       [ NUM_THREADS];
  bit                         fetch_stopped  [ NUM_THREADS];
  longint                     resume_cycle   [ NUM_THREADS];
  dec_uop_t                   queue          [ NUM_THREADS] [ FE_QUEUE];
  bit                         injected       [ NUM_THREADS] [ FE_QUEUE];
  bit                  [63:0] injected_target[ NUM_THREADS] [ FE_QUEUE];
  int                         head           [ NUM_THREADS];
  int                         count          [ NUM_THREADS];
  bit                  [63:0] ras            [ NUM_THREADS] [RAS_DEPTH];
  int                         ras_top        [ NUM_THREADS];
  longint                     starved_until  [ NUM_THREADS];
  bit                         held           [ NUM_THREADS];
  bit                  [63:0] held_target    [ NUM_THREADS];
  bit                  [63:0] held_pc        [ NUM_THREADS];
  bit                  [63:0] halt           [ NUM_THREADS];
  longint                     credit_starved [ NUM_THREADS];

  // Slots of the next cycle
  bit                         slot_valid     [RENAME_WIDTH];
  dec_uop_t                   slot_uop       [RENAME_WIDTH];

  function new(virtual rks_tb_fe_if vif, rks_tb_cfg cfg, rks_tb_rng rng, rks_tb_log log);
    this.vif = vif;
    this.cfg = cfg;
    this.rng = rng;
    this.log = log;
  endfunction

  function void reset();
    longint entry;
    longint halt_pc;
    longint cold_start;
    longint cold_end;
    for (int t = 0; t < NUM_THREADS; t++) begin
      used[t] = t < cfg.threads && cfg.programs[t] != "";
      credits[t] = t < cfg.threads ? cfg.rb_depth : 0;
      resume_cycle[t] = cfg.fe_start;
      fetch_pc[t] = '0;
      halt[t] = '0;
      if (used[t]) begin
        tb_dpi_image(t, entry, halt_pc, cold_start, cold_end);
        fetch_pc[t] = entry;
        halt[t] = halt_pc;
      end
      fetch_stopped[t] = !used[t];
      head[t] = 0;
      count[t] = 0;
      ras_top[t] = 0;
      starved_until[t] = 0;
      held[t] = 1'b0;
      held_target[t] = '0;
      held_pc[t] = '0;
      for (int i = 0; i < FE_QUEUE; i++) begin
        queue[t][i] = '0;
        injected[t][i] = 1'b0;
        injected_target[t][i] = '0;
      end
      for (int i = 0; i < RAS_DEPTH; i++) ras[t][i] = '0;
    end
    for (int s = 0; s < RENAME_WIDTH; s++) slot_valid[s] = 1'b0;
  endfunction

  static function bit is_link(int idx);
    return idx == 1 || idx == 5;
  endfunction

  // Unpack a register specifier from the decoder, x0 made valid when asked
  function areg_t areg(int packed_reg);
    areg_t r;
    r.valid = packed_reg[6] || (cfg.x0_valid != 0 && packed_reg[7]);
    r.rclass = reg_class_e'(packed_reg[5]);
    r.idx = packed_reg[4:0];
    return r;
  endfunction

  // Decode along the predicted path until the queue is full
  function void fill(int t);
    while (used[t] && !fetch_stopped[t] && count[t] < FE_QUEUE &&
           log.cycle >= resume_cycle[t]) begin
      int              slot;
      bit       [63:0] pc;
      dec_uop_t        u;
      int rvc, insn, uclass, op, word, size, usign, rm;
      int src1, src2, src3, dst, imm_valid, imm, exc_valid, exc_cause;
      int serialize, ckpt_req;
      bit [63:0] seq, offset, npc, correct;
      bit inject, hit, taken, ret;

      slot = (head[t] + count[t]) % FE_QUEUE;
      pc   = fetch_pc[t];
      if (pc == halt[t]) begin
        fetch_stopped[t] = 1'b1;
        return;
      end

      // Present an access fault at a PC outside memory and stop there
      if (tb_dpi_fetch(
              pc,
              rvc,
              insn,
              uclass,
              op,
              word,
              size,
              usign,
              rm,
              src1,
              src2,
              src3,
              dst,
              imm_valid,
              imm,
              exc_valid,
              exc_cause,
              serialize,
              ckpt_req
          ) == 0) begin
        u = '0;
        u.pc = pc;
        u.uclass = UC_NOP;
        u.exc_valid = 1'b1;
        u.exc_cause = EXC_INSN_ACCESS;
        u.pred_npc = pc + 64'd4;
        u.tid = tid_t'(t);
        queue[t][slot] = u;
        count[t]++;
        fetch_stopped[t] = 1'b1;
        return;
      end
      u = '0;
      u.tid = tid_t'(t);
      u.pc = pc;
      u.rvc = rvc[0];
      u.insn = insn;
      u.uclass = uop_class_e'(uclass[3:0]);
      u.op = op[4:0];
      u.word = word[0];
      u.size = mem_size_e'(size[1:0]);
      u.usign = usign[0];
      u.rm = rm[2:0];
      u.src1 = areg(src1);
      u.src2 = areg(src2);
      u.src3 = areg(src3);
      u.dst = areg(dst);
      u.imm_valid = imm_valid[0];
      u.imm = imm;
      u.exc_valid = exc_valid[0];
      u.exc_cause = exc_cause_e'(exc_cause[4:0]);
      u.serialize = serialize[0];
      u.ckpt_req = ckpt_req[0];
      seq = pc + (u.rvc ? 64'd2 : 64'd4);
      offset = sext(64'(imm), 32);
      npc = seq;

      // Draw every injection, so that the thread mask leaves the random sequence alone
      inject = cfg.mispredict_threads[t];
      hit = 1'b0;
      correct = '0;
      case (u.uclass)
        UC_BRANCH: begin
          taken = offset[63];
          if (rng.chance_permille(cfg.mispredict) && inject) begin
            correct = taken ? pc + offset : seq;
            taken = !taken;
            hit = 1'b1;
          end
          npc = taken ? pc + offset : seq;
        end
        UC_JAL: begin
          npc = pc + offset;
          if (rng.chance_permille(cfg.jal_mispredict) && inject) begin
            correct = npc;
            npc = seq;
            hit = 1'b1;
          end
          if (dst[6] && is_link(dst & 31)) begin
            ras[t][ras_top[t]%RAS_DEPTH] = seq;
            ras_top[t]++;
          end
        end
        UC_JALR: begin
          ret = src1[6] && is_link(src1 & 31) && !(dst[6] && is_link(dst & 31));
          if (ret && ras_top[t] > 0) begin
            ras_top[t]--;
            npc = ras[t][ras_top[t]%RAS_DEPTH];
          end
          if (rng.chance_permille(cfg.mispredict) && inject) begin
            hit = npc != seq;
            correct = npc;
            npc = seq;
          end
          if (dst[6] && is_link(dst & 31)) begin
            ras[t][ras_top[t]%RAS_DEPTH] = seq;
            ras_top[t]++;
          end
        end
        default: ;
      endcase
      u.pred_npc = npc;
      queue[t][slot] = u;
      injected[t][slot] = hit;
      injected_target[t][slot] = correct;
      count[t]++;
      fetch_pc[t] = npc;

      // Hold the wrong path, as a front end would after a miss on the predicted path
      if (hit && cfg.hold_wrong_path != 0) begin
        fetch_stopped[t] = 1'b1;
        held[t] = 1'b1;
        held_target[t] = correct;
        held_pc[t] = pc;
        return;
      end
      if (u.exc_valid) begin
        fetch_stopped[t] = 1'b1;
        return;
      end
    end
  endfunction

  // Choose the decode slots of the next cycle
  function void choose_slots();
    int candidates[NUM_THREADS];
    int n;
    int t;

    for (int u = 0; u < cfg.threads; u++) begin
      fill(u);
      if (starved_until[u] <= log.cycle) begin
        if (rng.chance(cfg.starve)) begin
          starved_until[u] = log.cycle + 1 + rng.below(cfg.starve_length + 1);
        end
      end
    end
    for (int u = 0; u < cfg.threads; u++) begin
      if (used[u] && count[u] > 0 && credits[u] == 0 && log.cycle >= resume_cycle[u]) begin
        credit_starved[u]++;
      end
    end

    for (int s = 0; s < RENAME_WIDTH; s++) begin
      slot_valid[s] = 1'b0;
      if (rng.chance(cfg.slot_empty)) continue;
      n = 0;
      for (int u = 0; u < cfg.threads; u++) begin
        if (count[u] > 0 && credits[u] > 0 && starved_until[u] <= log.cycle &&
            log.cycle >= resume_cycle[u]) begin
          candidates[n++] = u;
        end
      end
      if (n == 0) continue;

      // A thread resuming after a redirect goes first, so recovery is measured from R + 2
      t = candidates[rng.below(n)];
      for (int i = 0; i < n; i++) begin
        if (resume_cycle[candidates[i]] == log.cycle) begin
          t = candidates[i];
          stats.presented_on_time[t] = 1'b1;
          break;
        end
      end
      slot_uop[s]   = queue[t][head[t]];
      slot_valid[s] = 1'b1;
      flow.present(t, slot_uop[s], injected[t][head[t]], injected_target[t][head[t]]);
      cap.present(t, slot_uop[s]);
      stats.present(t, slot_uop[s], injected[t][head[t]], injected_target[t][head[t]]);
      head[t] = (head[t] + 1) % FE_QUEUE;
      count[t]--;
      credits[t]--;
    end
  endfunction

  function void credit(int t, int returned);
    credits[t] += returned;
    if (credits[t] > cfg.rb_depth) begin
      log.error($sformatf(
                "thread %0d holds %0d decode credits, more than the rename buffer depth %0d",
                t,
                credits[t],
                cfg.rb_depth
                ));
      credits[t] = cfg.rb_depth;
    end
  endfunction

  // Drop the thread's uops and fetch from the new PC, from the next cycle on
  function void redirect(int t, bit [63:0] pc);
    held[t] = 1'b0;
    head[t] = 0;
    count[t] = 0;
    fetch_pc[t] = pc;
    fetch_stopped[t] = 1'b0;
    resume_cycle[t] = log.cycle + 1 + cfg.turnaround;
  endfunction

  // Release a hold whose injected branch turned out to be predicted right,
  // because no redirect will come for it
  function bit release_hold(int t, bit [63:0] pc, bit [63:0] model_pc);
    if (held[t] && pc == held_pc[t] && model_pc == fetch_pc[t]) begin
      held[t] = 1'b0;
      fetch_stopped[t] = 1'b0;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function void drive();
    logic     [RENAME_WIDTH-1:0] valid;
    dec_uop_t [RENAME_WIDTH-1:0] uops;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      valid[s] = slot_valid[s];
      uops[s]  = slot_valid[s] ? slot_uop[s] : '0;
    end
    vif.cb.dec_valid <= valid;
    vif.cb.dec_uop   <= uops;
  endfunction

  function void drive_idle();
    vif.cb.dec_valid <= '0;
    vif.cb.dec_uop   <= '0;
  endfunction
endclass
