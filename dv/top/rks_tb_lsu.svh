// Rakvere-SMT load-store unit model

typedef struct packed {
  bit live;
  int robid;
  bit amo;
  int waiting_sq;
} rks_tb_lq_entry_t;

typedef struct packed {
  bit        addr_valid;
  bit        data_valid;
  bit        exc;
  bit        released;
  int        robid;
  bit [63:0] addr;
  int        size;
  bit [63:0] data;
  longint    drain_cycle;
} rks_tb_sq_entry_t;

typedef struct packed {
  bit        valid;
  int        tid;
  int        lq_idx;
  int        kind;
  bit [63:0] data;
  bit        exc_valid;
  int        exc_cause;
  bit [63:0] tval;
} rks_tb_ld_rsp_t;

typedef struct packed {
  bit        valid;
  int        tid;
  int        sq_idx;
  bit        exc_valid;
  int        exc_cause;
  bit [63:0] tval;
} rks_tb_st_rsp_t;

typedef struct packed {
  bit        valid;
  int        tid;
  int        lq_idx;
  longint    ready_cycle;
  bit [63:0] addr;
  int        size;
  bit        usign;
  int        sq_idx;
  bit        sq_any;
  bit        arrived;
} rks_tb_fill_t;

class rks_tb_lsu;
  localparam int LQ_SIZE = LQ_PER_THREAD;
  localparam int SQ_SIZE = SQ_PER_THREAD;

  virtual rks_tb_lsu_if        vif;
  rks_tb_cfg                   cfg;
  rks_tb_rng                   rng;
  rks_tb_log                   log;
  rks_tb_fe                    fe;
  rks_tb_flow                  flow;
  rks_tb_scoreboard            sb;

  // Queues and interrupt sources per thread
  rks_tb_lq_entry_t            lq                 [NUM_THREADS] [LQ_SIZE];
  int                          lq_head            [NUM_THREADS];
  rks_tb_sq_entry_t            sq                 [NUM_THREADS] [SQ_SIZE];
  int                          sq_release         [NUM_THREADS];
  int                          sq_drain           [NUM_THREADS];
  bit                          release_ready      [NUM_THREADS];
  bit                          drain_now          [NUM_THREADS];
  bit                          reservation_valid  [NUM_THREADS];
  bit                   [63:0] reservation_addr   [NUM_THREADS];
  bit                   [63:0] msip               [NUM_THREADS];
  bit                   [63:0] mtimecmp           [NUM_THREADS];
  bit                          irq_ext            [NUM_THREADS];
  bit                   [63:0] cold_start         [NUM_THREADS];
  bit                   [63:0] cold_end           [NUM_THREADS];
  bit                   [ 2:0] irq_out            [NUM_THREADS];

  // Result pipes and fills
  rks_tb_ld_rsp_t              ld_pipe            [   RSP_PIPE];
  rks_tb_st_rsp_t              st_pipe            [   RSP_PIPE];
  bit                          ld_issue_history   [   RSP_PIPE];
  rks_tb_fill_t                fills              [  MAX_FILLS];
  rks_tb_ld_rsp_t              ld_out;
  rks_tb_st_rsp_t              st_out;
  bit                          fill_pending_out;
  bit                          gap_open;
  longint                      gap_start;
  longint                      gap_deadline;
  longint                      gap_violations;
  bit                   [ 2:0] pending_history;
  bit                          pending_at         [   RSP_PIPE];
  longint                      last_select;
  int                          viol_valid_out;
  int                          viol_tid_out;
  int                          viol_lq_out;

  // Counts for the report
  longint                      fills_sent;
  longint                      misses_sent;
  longint                      releases;
  longint                      violations;
  longint                      pending_cycles;
  longint                      pending_rises;
  longint                      pending_rises_busy;
  longint                      gap_lengths        [          4];
  longint                      pending_idle_after [          4];
  longint                      hold_cycles;
  longint                      hold_arrivals;

  function new(virtual rks_tb_lsu_if vif, rks_tb_cfg cfg, rks_tb_rng rng, rks_tb_log log);
    this.vif = vif;
    this.cfg = cfg;
    this.rng = rng;
    this.log = log;
  endfunction

  function void reset();
    longint entry;
    longint halt;
    longint start;
    longint stop;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < LQ_SIZE; i++) begin
        lq[t][i] = '0;
        lq[t][i].waiting_sq = -1;
      end
      for (int i = 0; i < SQ_SIZE; i++) sq[t][i] = '0;
      lq_head[t] = 0;
      sq_release[t] = 0;
      sq_drain[t] = 0;
      release_ready[t] = t < cfg.threads;
      drain_now[t] = 1'b0;
      reservation_valid[t] = 1'b0;
      reservation_addr[t] = '0;
      msip[t] = '0;
      mtimecmp[t] = t < cfg.threads ? '1 : '0;
      irq_ext[t] = 1'b0;
      irq_out[t] = '0;
      cold_start[t] = '0;
      cold_end[t] = '0;
      if (cfg.programs[t] != "") begin
        tb_dpi_image(t, entry, halt, start, stop);
        cold_start[t] = start;
        cold_end[t]   = stop;
      end
    end
    for (int p = 0; p < RSP_PIPE; p++) begin
      ld_pipe[p] = '0;
      st_pipe[p] = '0;
      ld_issue_history[p] = 1'b0;
    end
    for (int i = 0; i < MAX_FILLS; i++) fills[i] = '0;
    ld_out = '0;
    st_out = '0;
    fill_pending_out = 1'b0;
    for (int p = 0; p < RSP_PIPE; p++) pending_at[p] = 1'b0;
    last_select = 0;
    gap_open = 1'b0;
    pending_history = '0;
    viol_valid_out = 0;
  endfunction

  static function int size_bytes(int size);
    return 1 << size;
  endfunction

  function bit in_cold(int t, bit [63:0] addr);
    return addr >= cold_start[t] && addr < cold_end[t];
  endfunction

  // Build load data from memory and older stores, youngest first. Returns 0
  // when a matching store's data part has not issued, and names that entry.
  function bit load_value(int t, bit [63:0] addr, int size, bit usign, bit sq_any, int sq_idx,
                          output bit [63:0] value, output int wait_entry);
    int        bytes;
    bit [63:0] memory;
    bit [ 7:0] data        [8];
    bit        have        [8];
    int        idx;
    int        store_bytes;
    bit [63:0] a;
    bit [63:0] v;

    bytes  = size_bytes(size);
    memory = tb_dpi_mem_read(addr, bytes);
    for (int i = 0; i < 8; i++) begin
      data[i] = memory[8*i+:8];
      have[i] = 1'b0;
    end
    value = '0;
    wait_entry = -1;

    // Walk back to the oldest undrained store
    if (sq_any) begin
      idx = sq_idx;
      for (int k = 0; k < SQ_SIZE; k++) begin
        if (!sq[t][idx].addr_valid) break;
        store_bytes = size_bytes(sq[t][idx].size);
        for (int i = 0; i < bytes; i++) begin
          a = addr + 64'(i);
          if (!have[i] && a >= sq[t][idx].addr && a < sq[t][idx].addr + 64'(store_bytes)) begin
            if (!sq[t][idx].data_valid) begin
              wait_entry = idx;
              return 1'b0;
            end
            data[i] = 8'(sq[t][idx].data >> (8 * (a - sq[t][idx].addr)));
            have[i] = 1'b1;
          end
        end
        if (idx == sq_drain[t]) break;
        idx = (idx + SQ_SIZE - 1) % SQ_SIZE;
      end
    end

    v = '0;
    for (int i = bytes - 1; i >= 0; i--) v = (v << 8) | 64'(data[i]);
    value = usign ? v : sext(v, 8 * bytes);
    return 1'b1;
  endfunction

  function int lq_age(int t, int idx);
    return (idx - lq_head[t] + LQ_SIZE) % LQ_SIZE;
  endfunction

  // Load or AMO issue; the result is due four cycles later
  function void load_issue(bit valid, load_req_t req);
    int                    t;
    int                    slot;
    bit             [63:0] addr;
    int                    bytes;
    bit             [63:0] value;
    int                    wait_entry;
    bit                    forwarded;
    bit                    miss;
    rks_tb_ld_rsp_t        r;

    slot = int'((log.cycle + 4) % RSP_PIPE);
    ld_issue_history[log.cycle%RSP_PIPE] = valid;
    ld_pipe[slot] = '0;

    // Count fill-pending cycles, rises and rises in a cycle that issued a load
    pending_history = {pending_history[1:0], fill_pending_out};
    if (pending_history[0]) begin
      pending_cycles++;
      if (!pending_history[1]) begin
        pending_rises++;
        pending_rises_busy += longint'(ld_issue_history[(log.cycle+RSP_PIPE-1)%RSP_PIPE]);
      end
    end

    // Count pending cycles c followed by an empty load cycle in c + 1, c + 2 and c + 3
    for (int d = 1; d <= 3; d++) begin
      if (pending_history[d-1] && !valid) pending_idle_after[d]++;
    end

    // Fill pending seen high at the end of cycle c: the load port must be idle
    // in one of the cycles c + 1 to c + fill_gap
    if (!gap_open && fill_pending_out) begin
      gap_open = 1'b1;
      gap_start = log.cycle - 1;
      gap_deadline = log.cycle + cfg.fill_gap - 1;
    end
    if (gap_open && !valid) begin
      gap_open = 1'b0;
      gap_lengths[log.cycle-gap_start<4?log.cycle-gap_start : 0]++;
    end else if (gap_open && log.cycle >= gap_deadline) begin
      gap_violations++;
      gap_lengths[0]++;
      if (gap_violations == 1) begin
        log.error($sformatf(
                  "loads issued in every one of the %0d cycles after ld_fill_pending_i was high",
                  cfg.fill_gap
                  ));
      end
      gap_open = 1'b0;
    end
    if (!valid) return;
    last_select = log.cycle - 3;

    t = int'(req.tid);
    if (t >= cfg.threads || !fe.used[t]) begin
      log.error($sformatf("load issue of idle thread %0d", t));
      return;
    end
    flow.load_issue(t, int'(req.robid));
    addr = req.base + sext(64'(req.imm), 32);
    bytes = size_bytes(int'(req.size));
    r = '0;
    r.valid = 1'b1;
    r.tid = t;
    r.lq_idx = int'(req.lq_idx);
    lq[t][req.lq_idx].live = 1'b1;
    lq[t][req.lq_idx].robid = int'(req.robid);
    lq[t][req.lq_idx].amo = req.amo;
    lq[t][req.lq_idx].waiting_sq = -1;

    // Report exceptions in the response, with no fill
    if (req.amo) addr = req.base;
    if ((addr & 64'(bytes - 1)) != 0) begin
      r.kind = LD_HIT;
      r.exc_valid = 1'b1;
      r.exc_cause = (req.amo && req.amo_op != AMO_LR) ? EXC_STORE_MISALIGNED : EXC_LOAD_MISALIGNED;
      r.tval = addr;
      ld_pipe[slot] = r;
      return;
    end
    if (tb_dpi_mem_ok(addr, bytes) == 0) begin
      r.kind = LD_HIT;
      r.exc_valid = 1'b1;
      r.exc_cause = (req.amo && req.amo_op != AMO_LR) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
      r.tval = addr;
      ld_pipe[slot] = r;
      return;
    end

    // Run atomics at issue, which is at the head of their thread
    if (req.amo) begin
      r.kind = LD_HIT;
      r.data = amo(t, addr, bytes, req.amo_op, req.amo_operand);
      ld_pipe[slot] = r;
      return;
    end

    forwarded = load_value(t, addr, int'(req.size), req.usign, req.sq_any, int'(req.sq_idx), value,
                           wait_entry);
    miss = !forwarded || in_cold(t, addr);
    if (!miss) miss = rng.chance(cfg.miss);
    if (!miss) begin
      r.kind = LD_HIT;
      r.data = value;
      ld_pipe[slot] = r;

      // Name the load in the cycle of its hit result, which is before it can commit
      if (rng.chance_permille(cfg.viol) && viol_valid_out == 0) begin
        viol_valid_out = 6;
        violations++;
        viol_tid_out = t;
        viol_lq_out  = int'(req.lq_idx);
      end
      return;
    end

    // Send the fill after the memory latency, or once the store data issued
    r.kind = LD_MISS;
    ld_pipe[slot] = r;
    misses_sent++;
    for (int i = 0; i < MAX_FILLS; i++) begin
      if (!fills[i].valid) begin
        fills[i].valid = 1'b1;
        fills[i].tid = t;
        fills[i].lq_idx = int'(req.lq_idx);
        fills[i].ready_cycle = log.cycle + 4 + (forwarded ? cfg.miss_latency : 2);
        fills[i].addr = addr;
        fills[i].size = int'(req.size);
        fills[i].usign = req.usign;
        fills[i].sq_idx = int'(req.sq_idx);
        fills[i].sq_any = req.sq_any;
        fills[i].arrived = 1'b0;
        lq[t][req.lq_idx].waiting_sq = forwarded ? -1 : wait_entry;
        return;
      end
    end
    log.error($sformatf("more than %0d fills outstanding", MAX_FILLS));
  endfunction

  function bit [63:0] amo(int t, bit [63:0] addr, int bytes, amo_op_e op, bit [63:0] operand);
    bit [63:0] old;
    bit [63:0] result;
    bit [63:0] a, b, ua, ub, w;
    bit ok;
    old = tb_dpi_mem_read(addr, bytes);
    result = sext(old, 8 * bytes);
    if (op == AMO_LR) begin
      reservation_valid[t] = 1'b1;
      reservation_addr[t]  = addr;
    end else if (op == AMO_SC) begin
      ok = reservation_valid[t] && reservation_addr[t] == addr;
      if (ok) tb_dpi_mem_write(addr, bytes, operand);
      result = ok ? 64'd0 : 64'd1;
      reservation_valid[t] = 1'b0;
    end else begin
      a  = sext(old, 8 * bytes);
      b  = sext(operand, 8 * bytes);
      ua = bytes == 4 ? 64'(old[31:0]) : old;
      ub = bytes == 4 ? 64'(operand[31:0]) : operand;
      case (op)
        AMO_SWAP: w = operand;
        AMO_ADD:  w = old + operand;
        AMO_XOR:  w = old ^ operand;
        AMO_AND:  w = old & operand;
        AMO_OR:   w = old | operand;
        AMO_MIN:  w = $signed(a) < $signed(b) ? old : operand;
        AMO_MAX:  w = $signed(a) > $signed(b) ? old : operand;
        AMO_MINU: w = ua < ub ? old : operand;
        default:  w = ua > ub ? old : operand;
      endcase
      tb_dpi_mem_write(addr, bytes, w);
    end
    return result;
  endfunction

  // Address or data part of a store; the response to an address part is due four cycles later
  function void store_issue(bit valid, store_req_t req);
    int                    t;
    int                    slot;
    int                    idx;
    bit             [63:0] addr;
    int                    bytes;
    rks_tb_st_rsp_t        r;

    slot = int'((log.cycle + 4) % RSP_PIPE);
    st_pipe[slot] = '0;
    if (!valid) return;
    t   = int'(req.tid);
    idx = int'(req.sq_idx);
    if (t >= cfg.threads || !fe.used[t]) begin
      log.error($sformatf("store issue of idle thread %0d", t));
      return;
    end
    if (sq[t][idx].released) begin
      log.error($sformatf("store part for released SQ entry %0d of thread %0d", idx, t));
      return;
    end
    flow.store_part(t, int'(req.robid), req.data_part);
    if (req.data_part) begin
      if (sq[t][idx].data_valid) begin
        log.error($sformatf("second data part for SQ entry %0d of thread %0d", idx, t));
      end
      sq[t][idx].data_valid = 1'b1;
      sq[t][idx].data = req.data;
      return;
    end
    if (sq[t][idx].addr_valid) begin
      log.error($sformatf("second address part for SQ entry %0d of thread %0d", idx, t));
    end
    addr = req.base + sext(64'(req.imm), 32);
    bytes = size_bytes(int'(req.size));
    sq[t][idx].addr_valid = 1'b1;
    sq[t][idx].robid = int'(req.robid);
    sq[t][idx].addr = addr;
    sq[t][idx].size = int'(req.size);
    r = '0;
    r.valid = 1'b1;
    r.tid = t;
    r.sq_idx = idx;
    if ((addr & 64'(bytes - 1)) != 0) begin
      r.exc_valid = 1'b1;
      r.exc_cause = EXC_STORE_MISALIGNED;
      r.tval = addr;
    end else if (tb_dpi_mem_ok(
            addr, bytes
        ) == 0 && !(tb_dpi_is_clint(
            addr
        ) != 0 && tb_dpi_is_clint(
            addr + 64'(bytes) - 1
        ) != 0)) begin
      r.exc_valid = 1'b1;
      r.exc_cause = EXC_STORE_ACCESS;
      r.tval = addr;
    end
    sq[t][idx].exc = r.exc_valid;
    st_pipe[slot]  = r;
  endfunction

  // Write the thread's oldest stores to memory and hand them to the store check
  function void release_stores(int t, int released);
    int        idx;
    int        bytes;
    bit [63:0] data;
    if (released == 0) return;
    if (!release_ready[t]) begin
      log.error($sformatf(
                "thread %0d released %0d stores while st_release_ready_i was low", t, released));
    end
    for (int k = 0; k < released; k++) begin
      idx = sq_release[t];
      if (!sq[t][idx].addr_valid || !sq[t][idx].data_valid || sq[t][idx].exc ||
          sq[t][idx].released) begin
        log.error($sformatf(
                  "thread %0d released SQ entry %0d before it completed (address %0d, data %0d, exception %0d)",
                  t,
                  idx,
                  sq[t][idx].addr_valid,
                  sq[t][idx].data_valid,
                  sq[t][idx].exc
                  ));
      end
      bytes = size_bytes(sq[t][idx].size);
      data  = bytes == 8 ? sq[t][idx].data : sq[t][idx].data & ((64'd1 << (8 * bytes)) - 1);
      if (tb_dpi_is_clint(sq[t][idx].addr) != 0) begin
        if (sq[t][idx].addr == CLINT_MSIP + 4 * 64'(t)) begin
          msip[t] = data & 1;
        end else if (sq[t][idx].addr == CLINT_MTIMECMP + 8 * 64'(t)) begin
          mtimecmp[t] = data;
        end
      end else if (tb_dpi_mem_ok(sq[t][idx].addr, bytes) != 0) begin
        tb_dpi_mem_write(sq[t][idx].addr, bytes, data);
      end
      sq[t][idx].released = 1'b1;
      sq[t][idx].drain_cycle = log.cycle + 1 + rng.below(cfg.drain_delay + 1);
      sb.store_seen(t, sq[t][idx].addr, sq[t][idx].size, data);
      sq_release[t] = (sq_release[t] + 1) % SQ_SIZE;
      releases++;
    end
    sb.check_stores(t);
  endfunction

  // Drop younger LQ and SQ entries and their pending results
  function void squash(lsu_squash_t squash);
    int t;
    int first;
    int idx;
    if (!squash.valid) return;
    t = int'(squash.tid);
    if (!squash.lq_none) begin
      first = lq_age(t, int'(squash.lq_tail));
      for (int i = 0; i < LQ_SIZE; i++) begin
        if (lq[t][i].live && lq_age(t, i) >= first) begin
          lq[t][i].live = 1'b0;
          lq[t][i].waiting_sq = -1;
          for (int p = 0; p < RSP_PIPE; p++) begin
            if (ld_pipe[p].valid && ld_pipe[p].tid == t && ld_pipe[p].lq_idx == i) begin
              ld_pipe[p].valid = 1'b0;
            end
          end
          for (int f = 0; f < MAX_FILLS; f++) begin
            if (fills[f].valid && fills[f].tid == t && fills[f].lq_idx == i) begin
              fills[f].valid = 1'b0;
            end
          end
        end
      end
    end
    if (!squash.sq_none) begin
      if (sq[t][squash.sq_tail].released) begin
        log.error($sformatf("squash of thread %0d names released SQ entry %0d", t, squash.sq_tail));
        return;
      end
      first = (int'(squash.sq_tail) - sq_release[t] + SQ_SIZE) % SQ_SIZE;
      for (int k = first; k < SQ_SIZE; k++) begin
        idx = (sq_release[t] + k) % SQ_SIZE;
        if (sq[t][idx].released) break;
        sq[t][idx] = '0;
        for (int p = 0; p < RSP_PIPE; p++) begin
          if (st_pipe[p].valid && st_pipe[p].tid == t && st_pipe[p].sq_idx == idx) begin
            st_pipe[p].valid = 1'b0;
          end
        end
      end
    end
  endfunction

  // Retire the LQ entry of a committed load
  function void retire(int t, int robid);
    for (int i = 0; i < LQ_SIZE; i++) begin
      if (lq[t][i].live && lq[t][i].robid == robid) begin
        lq[t][i].live = 1'b0;
        lq_head[t] = (i + 1) % LQ_SIZE;
      end
    end
  endfunction

  // Fill-pending figures, and a failure when too few rises met a busy load port
  function void report_fill_pending();
    $display(
        "INFO: fill pending: high in %0d cycles, %0d rises, %0d of them in a cycle that issued a load",
        pending_cycles, pending_rises, pending_rises_busy);
    $display(
        "INFO: fill pending: first empty load cycle after a pending cycle c: c + 1 x%0d, c + 2 x%0d, c + 3 x%0d, none by c + %0d x%0d",
        gap_lengths[1], gap_lengths[2], gap_lengths[3], cfg.fill_gap, gap_lengths[0]);
    $display(
        "INFO: fill pending: of %0d pending cycles c, load port empty in c + 1 x%0d, c + 2 x%0d, c + 3 x%0d",
        pending_cycles, pending_idle_after[1], pending_idle_after[2], pending_idle_after[3]);
    if (cfg.min_fill_pending > 0) begin
      $display(
          "INFO: target: %0d fill-pending rises in a cycle that issued a load, required at least %0d",
          pending_rises_busy, cfg.min_fill_pending);
      if (pending_rises_busy < cfg.min_fill_pending) begin
        log.error(
            "too few fill-pending rises while loads stream, so the test did not reach its state");
      end
    end
  endfunction

  function int live_loads(int t);
    int n = 0;
    for (int i = 0; i < LQ_SIZE; i++) n += int'(lq[t][i].live);
    return n;
  endfunction

  // Hold cycles of the fill-hold knob: one phase of a period counted from the select
  // cycle of the last load issued, which is a cycle in which the load port held a loan
  function bit hold_cycle(longint now);
    longint since;
    if (cfg.fill_hold_period <= 0) return 1'b0;
    since = now - last_select;
    return int'(since % longint'(cfg.fill_hold_period)) == cfg.fill_hold_phase;
  endfunction

  // Choose the results of the next cycle: a hit or miss due, else a ready fill. With the
  // fill-hold knob, the data of a fill arrive only in a hold cycle, one fill a cycle and
  // too late to be placed in it, so the fill is pending in that cycle and goes out in the
  // next free result cycle.
  function void choose_results();
    longint        now;
    bit            slot_free;
    bit            waiting_fill;
    bit            hold;
    bit            arrival;
    bit     [63:0] value;
    int            wait_entry;

    now = log.cycle;
    ld_out = ld_pipe[now%RSP_PIPE];
    ld_pipe[now%RSP_PIPE].valid = 1'b0;
    if (ld_out.valid && !lq[ld_out.tid][ld_out.lq_idx].live) ld_out.valid = 1'b0;
    slot_free = !ld_issue_history[(now+RSP_PIPE-4)%RSP_PIPE];
    waiting_fill = 1'b0;
    hold = hold_cycle(now);
    arrival = 1'b0;
    hold_cycles += longint'(hold);
    for (int i = 0; i < MAX_FILLS; i++) begin
      if (!fills[i].valid || fills[i].ready_cycle > now) continue;

      // A fill waiting for store data becomes ready once the data part issued
      if (!load_value(
              fills[i].tid,
              fills[i].addr,
              fills[i].size,
              fills[i].usign,
              fills[i].sq_any,
              fills[i].sq_idx,
              value,
              wait_entry
          )) begin
        continue;
      end

      // Let one fill arrive in a hold cycle and none in another
      if (cfg.fill_hold_period > 0 && !fills[i].arrived) begin
        if (hold && !arrival) begin
          fills[i].arrived = 1'b1;
          arrival = 1'b1;
          hold_arrivals++;
          waiting_fill = 1'b1;
        end
        continue;
      end
      if (slot_free && !ld_out.valid) begin
        ld_out = '0;
        ld_out.valid = 1'b1;
        ld_out.tid = fills[i].tid;
        ld_out.lq_idx = fills[i].lq_idx;
        ld_out.kind = LD_FILL;
        ld_out.data = value;
        fills[i].valid = 1'b0;
        lq[fills[i].tid][fills[i].lq_idx].waiting_sq = -1;
        fills_sent++;
      end else begin
        waiting_fill = 1'b1;
      end
    end
    fill_pending_out = waiting_fill;
    pending_at[now%RSP_PIPE] = waiting_fill;

    // Store responses
    st_out = st_pipe[now%RSP_PIPE];
    st_pipe[now%RSP_PIPE].valid = 1'b0;

    // Count the violation down to the hit's result cycle
    if (viol_valid_out > 0) begin
      viol_valid_out--;
      if (viol_valid_out == 1 && !lq[viol_tid_out][viol_lq_out].live) viol_valid_out = 0;
    end
  endfunction

  // Release backpressure, drains and interrupt lines, all from flops
  function void choose_thread_inputs(int t);
    longint now;
    bit     timer;
    int     divider;
    now = log.cycle;
    release_ready[t] = !rng.chance(cfg.release_block);
    drain_now[t] = 1'b0;
    if (sq[t][sq_drain[t]].released && sq[t][sq_drain[t]].drain_cycle <= now) begin
      sq[t][sq_drain[t]] = '0;
      sq_drain[t] = (sq_drain[t] + 1) % SQ_SIZE;
      drain_now[t] = 1'b1;
      flow.drained(t);
    end

    // Bit 2 external, bit 1 software, bit 0 timer
    divider = cfg.mtime_divider > 0 ? cfg.mtime_divider : 1;
    timer   = 64'(now / divider) >= mtimecmp[t];
    if (rng.chance(cfg.ext_irq)) irq_ext[t] = !irq_ext[t];
    irq_out[t] = {irq_ext[t], msip[t][0], timer};
  endfunction

  function void drive();
    load_rsp_t                         ld_rsp;
    load_viol_t                        ld_viol;
    store_rsp_t                        st_rsp;
    logic       [NUM_THREADS-1:0]      ready;
    logic       [NUM_THREADS-1:0]      drain;
    logic       [NUM_THREADS-1:0][2:0] irq;

    ld_rsp = '0;
    ld_rsp.tid = tid_t'(ld_out.tid);
    ld_rsp.lq_idx = lq_idx_t'(ld_out.lq_idx);
    ld_rsp.kind = load_kind_e'(ld_out.kind);
    ld_rsp.data = ld_out.data;
    ld_rsp.exc_valid = ld_out.exc_valid;
    ld_rsp.exc_cause = exc_cause_e'(ld_out.exc_cause);
    ld_rsp.tval = ld_out.tval;
    ld_viol.tid = tid_t'(viol_tid_out);
    ld_viol.lq_idx = lq_idx_t'(viol_lq_out);
    st_rsp = '0;
    st_rsp.tid = tid_t'(st_out.tid);
    st_rsp.sq_idx = sq_idx_t'(st_out.sq_idx);
    st_rsp.exc_valid = st_out.exc_valid;
    st_rsp.exc_cause = exc_cause_e'(st_out.exc_cause);
    st_rsp.tval = st_out.tval;
    for (int t = 0; t < NUM_THREADS; t++) begin
      ready[t] = release_ready[t];
      drain[t] = drain_now[t];
      irq[t]   = irq_out[t];
    end
    vif.cb.ld_rsp_valid <= ld_out.valid;
    vif.cb.ld_rsp <= ld_rsp;
    vif.cb.ld_fill_pending <= fill_pending_out;
    vif.cb.ld_viol_valid <= viol_valid_out == 1;
    vif.cb.ld_viol <= ld_viol;
    vif.cb.st_rsp_valid <= st_out.valid;
    vif.cb.st_rsp <= st_rsp;
    vif.cb.st_release_ready <= ready;
    vif.cb.st_drain <= drain;
    vif.cb.irq <= irq;
  endfunction

  function void drive_idle();
    vif.cb.ld_rsp_valid <= 1'b0;
    vif.cb.ld_rsp <= '0;
    vif.cb.ld_fill_pending <= 1'b0;
    vif.cb.ld_viol_valid <= 1'b0;
    vif.cb.ld_viol <= '0;
    vif.cb.st_rsp_valid <= 1'b0;
    vif.cb.st_rsp <= '0;
    vif.cb.st_release_ready <= '0;
    vif.cb.st_drain <= '0;
    vif.cb.irq <= '0;
  endfunction
endclass
