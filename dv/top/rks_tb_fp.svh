// Rakvere-SMT FP pipe model

typedef struct packed {
  bit        valid;
  bit [63:0] data;
  bit [4:0]  fflags;
} rks_tb_fp_result_t;

typedef struct packed {
  bit       valid;
  int       op;
  int       rm;
  bit [4:0] fflags;
} rks_tb_fp_issued_t;

typedef struct packed {
  bit        valid;
  longint    cycle;
  int        kind;
  bit        chain;
  bit [63:0] data;
} rks_tb_fp_recent_t;

class rks_tb_fp;
  localparam int FP_PORTS = 2;
  localparam int FP_RING = 32;
  localparam int FP_RECENT = 16;
  localparam int FP_DISTANCE = 64;

  // Producer kinds and consumer kinds of a dependent pair
  localparam int CHAIN_FP0 = 0;
  localparam int CHAIN_FP1 = 1;
  localparam int CHAIN_DIVIDE = 2;
  localparam int CHAIN_PRODUCERS = 3;
  localparam int CHAIN_TWO_SOURCES = 0;
  localparam int CHAIN_THREE_SOURCES = 1;
  localparam int CHAIN_CONSUMERS = 2;

  virtual rks_tb_fp_if vif;
  rks_tb_cfg           cfg;
  rks_tb_log           log;
  rks_tb_fe            fe;

  rks_tb_fp_result_t   pipe          [       FP_PORTS] [        FP_RING];
  rks_tb_fp_result_t   out           [       FP_PORTS];
  rks_tb_fp_issued_t   issued        [    NUM_THREADS] [            256];
  longint              div_cycle;
  longint              requests      [       FP_PORTS];
  longint              divides;

  // Request-to-request distances of dependent FP uops by the producer's kind and
  // the consumer's FP source count
  rks_tb_fp_recent_t   recent        [    NUM_THREADS] [      FP_RECENT];
  int                  recent_head   [    NUM_THREADS];
  longint              chain_distance[CHAIN_PRODUCERS] [CHAIN_CONSUMERS] [FP_DISTANCE];

  function new(virtual rks_tb_fp_if vif, rks_tb_cfg cfg, rks_tb_log log);
    this.vif = vif;
    this.cfg = cfg;
    this.log = log;
  endfunction

  function void reset();
    for (int p = 0; p < FP_PORTS; p++) begin
      for (int i = 0; i < FP_RING; i++) pipe[p][i] = '0;
      out[p] = '0;
      requests[p] = 0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < 256; i++) issued[t][i] = '0;
      for (int i = 0; i < FP_RECENT; i++) recent[t][i] = '0;
      recent_head[t] = 0;
    end
    div_cycle = -1;
    divides   = 0;
  endfunction

  static function bit int_result(fp_op_e op);
    return op inside {FP_EQ, FP_LT, FP_LE, FP_CLASS, FP_MV_X_F, FP_CVT_X_F};
  endfunction

  // Operations with FP operands and an FP result
  static function bit chain_op(fp_op_e op);
    return op inside {FP_ADD, FP_SUB, FP_MUL, FP_MADD, FP_MSUB, FP_NMSUB, FP_NMADD, FP_SGNJ,
                      FP_SGNJN, FP_SGNJX, FP_MIN, FP_MAX, FP_DIV, FP_SQRT};
  endfunction

  static function int producer_kind(int port, fp_op_e op);
    if (op == FP_DIV || op == FP_SQRT) return CHAIN_DIVIDE;
    return port == 0 ? CHAIN_FP0 : CHAIN_FP1;
  endfunction

  static function int consumer_kind(fp_op_e op);
    return op inside {FP_MADD, FP_MSUB, FP_NMSUB, FP_NMADD} ? CHAIN_THREE_SOURCES :
           CHAIN_TWO_SOURCES;
  endfunction

  static function int producer_latency(int kind);
    return kind == CHAIN_FP0 ? FP0_LATENCY : kind == CHAIN_FP1 ? FP1_LATENCY : FPDIV_LATENCY;
  endfunction

  // A request whose operand is the result of one of the thread's recent requests
  // depends on the latest such request. Distances are counted only between chain
  // operations, whose values a test program keeps apart.
  function void measure_chain(int t, int port, fp_req_t req, bit [63:0] result);
    rks_tb_fp_recent_t r;
    int                at;
    int                distance;
    bit                chain;
    chain = chain_op(req.op);
    for (int k = 1; k <= FP_RECENT && chain; k++) begin
      r = recent[t][(recent_head[t]-k+FP_RECENT)%FP_RECENT];
      if (!r.valid || (r.data != req.a && r.data != req.b && r.data != req.c)) continue;
      if (r.chain) begin
        distance = int'(log.cycle - r.cycle);
        chain_distance[r.kind][consumer_kind(
            req.op
        )][distance<FP_DISTANCE?distance : FP_DISTANCE-1]++;
      end
      break;
    end
    at = recent_head[t];
    recent[t][at] = '{
        valid: 1'b1,
        cycle: log.cycle,
        kind: producer_kind(port, req.op),
        chain: chain,
        data: result
    };
    recent_head[t] = (at + 1) % FP_RECENT;
  endfunction

  // A request in cycle c is answered in c + latency, whatever the block does later
  function void issue(int port, bit valid, fp_req_t req);
    int                t;
    bit                divide;
    int                latency;
    int                slot;
    longint            result;
    rks_tb_fp_result_t r;
    if (!valid) return;
    t = int'(req.tid);
    if (t >= cfg.threads || !fe.used[t]) begin
      log.error($sformatf("FP port %0d issue of idle thread %0d", port, t));
      return;
    end
    if (int'(req.op) > int'(FP_CVT_F_X)) begin
      log.error($sformatf("FP port %0d issue of unknown operation %0d", port, req.op));
      return;
    end

    // Check the operation's port, its resolved rounding mode and result class
    if ((int'(req.op) <= int'(FP_NMADD)) != (port == 0)) begin
      log.error($sformatf("FP operation %0d issued to port %0d", req.op, port));
    end
    if (tb_dpi_fpu_uses_rm(int'(req.op)) != 0 && req.rm > 3'd4) begin
      log.error($sformatf(
                "FP port %0d operation %0d issued with rounding mode %0d", port, req.op, req.rm));
    end
    if (req.pdst.valid && req.pdst.rclass != (int_result(req.op) ? RC_INT : RC_FP)) begin
      log.error($sformatf(
                "FP port %0d operation %0d writes register class %0d", port, req.op, req.pdst.rclass
                ));
    end
    divide  = req.op == FP_DIV || req.op == FP_SQRT;
    latency = port == 0 ? FP0_LATENCY : divide ? FPDIV_LATENCY : FP1_LATENCY;
    if (divide) begin
      if (div_cycle >= 0 && log.cycle - div_cycle < FPDIV_LATENCY) begin
        log.error($sformatf(
                  "FP divide or square root issued %0d cycles after the previous one",
                  log.cycle - div_cycle
                  ));
      end
      div_cycle = log.cycle;
      divides++;
    end
    slot = int'((log.cycle + latency) % FP_RING);
    if (pipe[port][slot].valid) begin
      log.error($sformatf("FP port %0d: two results fall in cycle %0d", port, log.cycle + latency));
    end
    r.valid = 1'b1;
    r.fflags = 5'(rks_fpu_dpi(
        int'(req.op),
        int'(req.dbl),
        int'(req.rm),
        int'(req.word),
        int'(req.usign),
        req.a,
        req.b,
        req.c,
        result
    ));
    r.data = result;
    pipe[port][slot] = r;
    measure_chain(t, port, req, result);
    issued[t][int'(req.robid)%256] = '{
        valid: 1'b1,
        op: int'(req.op),
        rm: int'(req.rm),
        fflags: r.fflags
    };
    requests[port]++;
  endfunction

  // A retiring FP operation was issued with the model's operation and resolved
  // rounding mode, and the pipe's flags for it are the model's
  function void commit(int t, int robid, bit [63:0] pc, int uclass, int fp_op, int fp_rm,
                       int fflags);
    rks_tb_fp_issued_t seen;
    if (!(uclass inside {UC_FP_FMA, UC_FP_MISC, UC_FP_DIV})) return;
    seen = issued[t][robid%256];
    issued[t][robid%256].valid = 1'b0;
    if (!seen.valid) begin
      log.error($sformatf(
                "thread %0d pc 0x%0h: FP operation retired without an FP port request", t, pc));
      return;
    end
    if (seen.op != fp_op) begin
      log.error($sformatf(
                "thread %0d pc 0x%0h: FP port request of operation %0d, expected %0d",
                t,
                pc,
                seen.op,
                fp_op
                ));
    end else if (tb_dpi_fpu_uses_rm(seen.op) != 0 && seen.rm != fp_rm) begin
      log.error($sformatf(
                "thread %0d pc 0x%0h: FP port request with rounding mode %0d, expected %0d",
                t,
                pc,
                seen.rm,
                fp_rm
                ));
    end
    if (int'(seen.fflags) != fflags) begin
      log.error($sformatf(
                "thread %0d pc 0x%0h: FP port returned fflags 0x%h, expected 0x%h",
                t,
                pc,
                seen.fflags,
                8'(fflags)
                ));
    end
  endfunction

  function void choose_results();
    for (int p = 0; p < FP_PORTS; p++) begin
      out[p] = pipe[p][log.cycle%FP_RING];
      pipe[p][log.cycle%FP_RING] = '0;
    end
  endfunction

  function void drive();
    logic    [1:0] valid;
    fp_rsp_t [1:0] rsp;
    for (int p = 0; p < FP_PORTS; p++) begin
      valid[p] = out[p].valid;
      rsp[p].data = out[p].data;
      rsp[p].fflags = out[p].fflags;
    end
    vif.cb.fp_rsp_valid <= valid;
    vif.cb.fp_rsp <= rsp;
  endfunction

  function void drive_idle();
    vif.cb.fp_rsp_valid <= '0;
    vif.cb.fp_rsp <= '0;
  endfunction

  function void report();
    $display("INFO: FP requests: %0d on port 0, %0d on port 1 (%0d divides and square roots)",
             requests[0], requests[1], divides);
  endfunction
endclass
