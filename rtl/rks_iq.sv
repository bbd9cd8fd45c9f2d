// Issue queues, wakeup and select

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_iq
  import rks_pkg::*;
(
    input  logic                                                             clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rn_uop_t       [ RENAME_WIDTH-1:0]                                ds_uop_i,
    input  src_rdy_t      [ RENAME_WIDTH-1:0][            2:0]               ds_rdy_i,
    input  squash_t                                                          squash_i,
    input  robid_t        [  NUM_THREADS-1:0]                                rob_head_i,
    output issue_t        [    NUM_PORTS-1:0]                                iss_o,
    input  fp_csr_t       [  NUM_THREADS-1:0]                                fp_csr_i,
    output wakeup_t       [     NUM_WAKE-1:0]                                wakeup_o,
    input  wakeup_t       [NUM_LATE_WAKE-1:0]                                late_wakeup_i,
    input  shadow_free_t                                                     shadow_free_i,
    output shadow_alloc_t                                                    shadow_alloc_o,
    input  ldvec_t                                                           ld_clear_i,
    input  ldvec_t                                                           ld_cancel_i,
    input  logic                                                             fill_pending_i,
    output logic          [       NUM_IQ-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_release_o
);

  localparam int unsigned NumWakeIn = NUM_WAKE + NUM_LATE_WAKE;
  localparam int unsigned WakeAlu2 = 2;
  localparam int unsigned WakeLoad = 3;

  // Result cycles relative to select
  localparam int unsigned Alu2SlotAlu = 3;
  localparam int unsigned Alu2SlotMul = 2 + MUL_LATENCY;
  localparam int unsigned Alu2SlotDiv = 2 + DIV_LATENCY;
  localparam int unsigned Fp1SlotMisc = 3 + FP1_LATENCY;
  localparam int unsigned Fp1SlotDiv = 3 + FPDIV_LATENCY;
  localparam int unsigned MulStages = MUL_LATENCY - 1;
  localparam int unsigned LoadStages = LOAD_LATENCY + 1;
  localparam int unsigned DivCntW = $clog2(DIV_LATENCY);
  localparam int unsigned FpDivCntW = $clog2(FPDIV_LATENCY);

  typedef struct packed {
    logic   valid;
    tid_t   tid;
    robid_t robid;
    pr_t    pdst;
    ldvec_t ldvec;
  } wake_pipe_t;

  typedef struct packed {
    logic    valid;
    tid_t    tid;
    robid_t  robid;
    lq_idx_t lq_idx;
    pr_t     pdst;
  } load_pipe_t;

  // ---------------------------------------------------------------------------
  // Nets
  // ---------------------------------------------------------------------------
  wakeup_t    [   NumWakeIn-1:0]                                    wake_all;
  src_rdy_t   [RENAME_WIDTH-1:0][             2:0]                  wr_rdy;
  logic       [RENAME_WIDTH-1:0][             2:0]                  wr_early;
  logic       [      NUM_IQ-1:0][RENAME_WIDTH-1:0]                  wr_valid;
  logic       [      NUM_IQ-1:0][ NUM_THREADS-1:0][   IQ_CNT_W-1:0] freed;
  logic       [      NUM_IQ-1:0][             1:0][NUM_THREADS-1:0] sel_leave;
  logic       [      NUM_IQ-1:0][ NUM_THREADS-1:0][   IQ_CNT_W-1:0] ds_drop;
  logic       [      NUM_IQ-1:0][ NUM_THREADS-1:0][   IQ_CNT_W-1:0] release_q;
  logic       [   NUM_PORTS-1:0]                                    sel_valid;
  logic       [   NUM_PORTS-1:0]                                    sel_kill;
  issue_t     [   NUM_PORTS-1:0]                                    sel_uop;
  logic       [   NUM_PORTS-1:0][             2:0]                  sel_need;
  logic       [   NUM_PORTS-1:0]                                    retry_wait;
  logic       [   NUM_PORTS-1:0]                                    port_grant;
  rd_port_t   [   NUM_PORTS-1:0][             2:0]                  sel_rd;
  issue_t     [   NUM_PORTS-1:0]                                    iss_q;
  logic       [      NUM_IQ-1:0]                                    retry_pend;
  ldvec_t     [      NUM_IQ-1:0]                                    shadow_vec;
  logic       [      NUM_IQ-1:0][     IQ_SIZE-1:0]                  replay;
  logic       [      NUM_IQ-1:0]                                    replay_again;
  logic                                                             retry_any_q;

  logic       [             2:0]                                    alu2_free;
  logic       [             1:0]                                    fp1_free;
  logic       [   Alu2SlotDiv:0]                                    alu2_res_q;
  logic       [   Alu2SlotDiv:0]                                    alu2_res_d;
  logic       [     DivCntW-1:0]                                    div_cnt_q;
  logic       [     DivCntW-1:0]                                    div_cnt_d;
  wake_pipe_t                                                       div_q;
  wake_pipe_t                                                       div_d;
  wake_pipe_t [     MulStages:1]                                    mul_q;
  wake_pipe_t [     MulStages:1]                                    mul_d;
  load_pipe_t [    LoadStages:1]                                    load_q;
  load_pipe_t [    LoadStages:1]                                    load_d;

  // Issue port of each queue port; INT1 has only one
  function automatic port_e rr_port(iq_e q, logic k);
    unique case (q)
      IQ_INT0: return k ? PORT_ALU1 : PORT_ALU0;
      IQ_INT1: return PORT_ALU2;
      IQ_MEM:  return k ? PORT_STORE : PORT_LOAD;
      default: return k ? PORT_FP1 : PORT_FP0;
    endcase
  endfunction

  function automatic iq_e queue_of(port_e port);
    unique case (port)
      PORT_ALU0, PORT_ALU1:  return IQ_INT0;
      PORT_ALU2:             return IQ_INT1;
      PORT_LOAD, PORT_STORE: return IQ_MEM;
      default:               return IQ_FP;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Dispatch: scoreboard read ORed with this cycle's wakeups, masks applied
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int w = 0; w < NUM_WAKE; w++) begin
      wake_all[w] = wakeup_o[w];
    end
    for (int w = 0; w < NUM_LATE_WAKE; w++) begin
      wake_all[NUM_WAKE+w] = late_wakeup_i[w];
    end
  end

  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      pr_t [2:0] srcs;
      srcs = {ds_uop_i[k].psrc3, ds_uop_i[k].psrc2, ds_uop_i[k].psrc1};
      for (int s = 0; s < 3; s++) begin
        pr_t    src;
        logic   woken;
        logic   early;
        ldvec_t wake_vec;
        src      = srcs[s];
        woken    = 1'b0;
        early    = 1'b0;
        wake_vec = '0;
        for (int w = 0; w < NumWakeIn; w++) begin
          if (wake_all[w].valid && ((wake_all[w].ldvec & ld_cancel_i) == '0) &&
              (wake_all[w].rclass == src.rclass) && (wake_all[w].preg == src.preg)) begin
            woken    = 1'b1;
            early    = early || (w < NUM_WAKE);
            wake_vec = wake_vec | (wake_all[w].ldvec & ~ld_clear_i);
          end
        end
        wr_early[k][s] = src.valid && !ds_uop_i[k].src_in_group[s] && early;
        if (!src.valid) begin
          wr_rdy[k][s] = '{ready: 1'b1, ldvec: '0};
        end else if (ds_uop_i[k].src_in_group[s]) begin
          wr_rdy[k][s] = '{ready: 1'b0, ldvec: '0};
        end else if (woken) begin
          wr_rdy[k][s] = '{ready: 1'b1, ldvec: wake_vec};
        end else if (ds_rdy_i[k][s].ready && ((ds_rdy_i[k][s].ldvec & ld_cancel_i) == '0)) begin
          wr_rdy[k][s] = '{ready: 1'b1, ldvec: ds_rdy_i[k][s].ldvec & ~ld_clear_i};
        end else begin
          wr_rdy[k][s] = '{ready: 1'b0, ldvec: '0};
        end
      end
    end
  end

  // Queue writes; a uop killed here, carrying an exception or raising the FP
  // illegal-instruction check releases its reserved entry through
  // iq_release_o instead. Without FP an FP uop reserved no entry.
  always_comb begin
    wr_valid = '0;
    ds_drop  = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      iq_e  queue;
      logic drop;
      queue = queue_of(ds_uop_i[k].port);
      drop = ds_uop_i[k].exc_valid || fp_illegal(ds_uop_i[k], fp_csr_i[ds_uop_i[k].tid]) ||
          squash_hit(squash_i, ds_uop_i[k].tid, ds_uop_i[k].robid);
      if (ds_uop_i[k].valid && (ds_uop_i[k].uclass != UC_NOP) && (int'(queue) < NUM_IQ)) begin
        if (drop) begin
          ds_drop[queue][ds_uop_i[k].tid] = ds_drop[queue][ds_uop_i[k].tid] + 1'b1;
        end else begin
          wr_valid[queue][k] = 1'b1;
        end
      end
    end
  end

  // Leave ALU1's read ports idle while a refused part waits, so that the
  // part finds two free integer read ports whenever it is presented again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_any_q <= 1'b0;
    end else begin
      retry_any_q <= |retry_pend;
    end
  end

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  rks_iq_queue #(
      .NUM_QPORTS(2),
      .PORT0     (PORT_ALU0),
      .PORT1     (PORT_ALU1)
  ) u_int0 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (wr_valid[IQ_INT0]),
      .wr_uop_i      (ds_uop_i),
      .wr_rdy_i      (wr_rdy),
      .wr_early_i    (wr_early),
      .squash_i      (squash_i),
      .rob_head_i    (rob_head_i),
      .wakeup_i      (wake_all),
      .ld_clear_i    (ld_clear_i),
      .ld_cancel_i   (ld_cancel_i),
      .fill_pending_i(fill_pending_i),
      .retry_any_i   (retry_any_q),
      .alu2_free_i   (alu2_free),
      .fp1_free_i    (fp1_free),
      .sel_valid_o   (sel_valid[PORT_ALU1:PORT_ALU0]),
      .sel_uop_o     (sel_uop[PORT_ALU1:PORT_ALU0]),
      .sel_kill_o    (sel_kill[PORT_ALU1:PORT_ALU0]),
      .sel_need_o    (sel_need[PORT_ALU1:PORT_ALU0]),
      .retry_wait_o  (retry_wait[PORT_ALU1:PORT_ALU0]),
      .grant_i       (port_grant[PORT_ALU1:PORT_ALU0]),
      .freed_o       (freed[IQ_INT0]),
      .sel_leave_o   (sel_leave[IQ_INT0]),
      .retry_pend_o  (retry_pend[IQ_INT0]),
      .shadow_vec_o  (shadow_vec[IQ_INT0]),
      .replay_o      (replay[IQ_INT0]),
      .replay_again_o(replay_again[IQ_INT0])
  );

  rks_iq_queue #(
      .NUM_QPORTS(1),
      .PORT0     (PORT_ALU2),
      .PORT1     (PORT_ALU2)
  ) u_int1 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (wr_valid[IQ_INT1]),
      .wr_uop_i      (ds_uop_i),
      .wr_rdy_i      (wr_rdy),
      .wr_early_i    (wr_early),
      .squash_i      (squash_i),
      .rob_head_i    (rob_head_i),
      .wakeup_i      (wake_all),
      .ld_clear_i    (ld_clear_i),
      .ld_cancel_i   (ld_cancel_i),
      .fill_pending_i(fill_pending_i),
      .retry_any_i   (retry_any_q),
      .alu2_free_i   (alu2_free),
      .fp1_free_i    (fp1_free),
      .sel_valid_o   (sel_valid[PORT_ALU2]),
      .sel_uop_o     (sel_uop[PORT_ALU2]),
      .sel_kill_o    (sel_kill[PORT_ALU2]),
      .sel_need_o    (sel_need[PORT_ALU2]),
      .retry_wait_o  (retry_wait[PORT_ALU2]),
      .grant_i       (port_grant[PORT_ALU2]),
      .freed_o       (freed[IQ_INT1]),
      .sel_leave_o   (sel_leave[IQ_INT1][0]),
      .retry_pend_o  (retry_pend[IQ_INT1]),
      .shadow_vec_o  (shadow_vec[IQ_INT1]),
      .replay_o      (replay[IQ_INT1]),
      .replay_again_o(replay_again[IQ_INT1])
  );

  assign sel_leave[IQ_INT1][1] = '0;

  rks_iq_queue #(
      .NUM_QPORTS(2),
      .PORT0     (PORT_LOAD),
      .PORT1     (PORT_STORE)
  ) u_mem (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (wr_valid[IQ_MEM]),
      .wr_uop_i      (ds_uop_i),
      .wr_rdy_i      (wr_rdy),
      .wr_early_i    (wr_early),
      .squash_i      (squash_i),
      .rob_head_i    (rob_head_i),
      .wakeup_i      (wake_all),
      .ld_clear_i    (ld_clear_i),
      .ld_cancel_i   (ld_cancel_i),
      .fill_pending_i(fill_pending_i),
      .retry_any_i   (retry_any_q),
      .alu2_free_i   (alu2_free),
      .fp1_free_i    (fp1_free),
      .sel_valid_o   (sel_valid[PORT_STORE:PORT_LOAD]),
      .sel_uop_o     (sel_uop[PORT_STORE:PORT_LOAD]),
      .sel_kill_o    (sel_kill[PORT_STORE:PORT_LOAD]),
      .sel_need_o    (sel_need[PORT_STORE:PORT_LOAD]),
      .retry_wait_o  (retry_wait[PORT_STORE:PORT_LOAD]),
      .grant_i       (port_grant[PORT_STORE:PORT_LOAD]),
      .freed_o       (freed[IQ_MEM]),
      .sel_leave_o   (sel_leave[IQ_MEM]),
      .retry_pend_o  (retry_pend[IQ_MEM]),
      .shadow_vec_o  (shadow_vec[IQ_MEM]),
      .replay_o      (replay[IQ_MEM]),
      .replay_again_o(replay_again[IQ_MEM])
  );

  if (HAS_FP) begin : g_fp
    rks_iq_queue #(
        .NUM_QPORTS(2),
        .PORT0     (PORT_FP0),
        .PORT1     (PORT_FP1)
    ) u_fp (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .wr_valid_i    (wr_valid[NUM_IQ-1]),
        .wr_uop_i      (ds_uop_i),
        .wr_rdy_i      (wr_rdy),
        .wr_early_i    (wr_early),
        .squash_i      (squash_i),
        .rob_head_i    (rob_head_i),
        .wakeup_i      (wake_all),
        .ld_clear_i    (ld_clear_i),
        .ld_cancel_i   (ld_cancel_i),
        .fill_pending_i(fill_pending_i),
        .retry_any_i   (retry_any_q),
        .alu2_free_i   (alu2_free),
        .fp1_free_i    (fp1_free),
        .sel_valid_o   (sel_valid[NUM_PORTS-1:NUM_PORTS-2]),
        .sel_uop_o     (sel_uop[NUM_PORTS-1:NUM_PORTS-2]),
        .sel_kill_o    (sel_kill[NUM_PORTS-1:NUM_PORTS-2]),
        .sel_need_o    (sel_need[NUM_PORTS-1:NUM_PORTS-2]),
        .retry_wait_o  (retry_wait[NUM_PORTS-1:NUM_PORTS-2]),
        .grant_i       (port_grant[NUM_PORTS-1:NUM_PORTS-2]),
        .freed_o       (freed[NUM_IQ-1]),
        .sel_leave_o   (sel_leave[NUM_IQ-1]),
        .retry_pend_o  (retry_pend[NUM_IQ-1]),
        .shadow_vec_o  (shadow_vec[NUM_IQ-1]),
        .replay_o      (replay[NUM_IQ-1]),
        .replay_again_o(replay_again[NUM_IQ-1])
    );
  end

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------
  rks_iq_read u_read (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .sel_valid_i(sel_valid),
      .sel_uop_i  (sel_uop),
      .sel_need_i (sel_need),
      .retry_i    (retry_wait),
      .grant_o    (port_grant),
      .rd_o       (sel_rd)
  );

  // ---------------------------------------------------------------------------
  // Wakeups
  // ---------------------------------------------------------------------------
  // Single-cycle ALU results wake in the select cycle; ALU2 also carries the
  // multiply and divide wakeups, which its write-slot vector keeps apart
  always_comb begin
    // The thread and ROB id of the pipe are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    wake_pipe_t mul_out;
    /* verilator lint_on UNUSEDSIGNAL */
    mul_out = mul_q[MulStages];
    for (int p = 0; p < NUM_ALU; p++) begin
      wakeup_o[p].valid  = sel_valid[p] && sel_uop[p].pdst.valid &&
                           !((port_e'(p) == PORT_ALU2) && ((sel_uop[p].uclass == UC_MUL) ||
                                                  (sel_uop[p].uclass == UC_DIV)));
      wakeup_o[p].rclass = sel_uop[p].pdst.rclass;
      wakeup_o[p].preg = sel_uop[p].pdst.preg;
      wakeup_o[p].ldvec = sel_uop[p].ldvec;
    end

    if (mul_out.valid && ((mul_out.ldvec & ld_cancel_i) == '0)) begin
      wakeup_o[WakeAlu2].valid  = mul_out.pdst.valid;
      wakeup_o[WakeAlu2].rclass = mul_out.pdst.rclass;
      wakeup_o[WakeAlu2].preg   = mul_out.pdst.preg;
      wakeup_o[WakeAlu2].ldvec  = mul_out.ldvec & ~ld_clear_i;
    end else if (div_q.valid && (div_cnt_q == DivCntW'(1))) begin
      wakeup_o[WakeAlu2].valid  = div_q.pdst.valid;
      wakeup_o[WakeAlu2].rclass = div_q.pdst.rclass;
      wakeup_o[WakeAlu2].preg   = div_q.pdst.preg;
      wakeup_o[WakeAlu2].ldvec  = '0;
    end

    // Speculative load wakeup with a shadow slot
    wakeup_o[WakeLoad] = '0;
    shadow_alloc_o     = '0;
    if (load_q[LoadStages].valid && shadow_free_i.valid) begin
      wakeup_o[WakeLoad].valid  = 1'b1;
      wakeup_o[WakeLoad].rclass = load_q[LoadStages].pdst.rclass;
      wakeup_o[WakeLoad].preg   = load_q[LoadStages].pdst.preg;
      wakeup_o[WakeLoad].ldvec  = ldvec_t'(1) << shadow_free_i.slot;
      shadow_alloc_o.valid      = 1'b1;
      shadow_alloc_o.slot       = shadow_free_i.slot;
      shadow_alloc_o.tid        = load_q[LoadStages].tid;
      shadow_alloc_o.robid      = load_q[LoadStages].robid;
      shadow_alloc_o.lq_idx     = load_q[LoadStages].lq_idx;
    end
  end

  // Multiply and load pipes, killed by squash and by cancel
  always_comb begin
    // Only the fields the pipes carry are read
    /* verilator lint_off UNUSEDSIGNAL */
    issue_t alu2;
    issue_t ld;
    /* verilator lint_on UNUSEDSIGNAL */
    alu2           = sel_uop[PORT_ALU2];
    ld             = sel_uop[PORT_LOAD];

    mul_d[1]       = '0;
    mul_d[1].valid = sel_valid[PORT_ALU2] && !sel_kill[PORT_ALU2] && (alu2.uclass == UC_MUL);
    mul_d[1].tid   = alu2.tid;
    mul_d[1].robid = alu2.robid;
    mul_d[1].pdst  = alu2.pdst;
    mul_d[1].ldvec = alu2.ldvec;
    for (int k = 2; k <= MulStages; k++) begin
      mul_d[k] = mul_q[k-1];
      mul_d[k].valid = mul_q[k-1].valid && !squash_hit(squash_i, mul_q[k-1].tid, mul_q[k-1].robid)
          && ((mul_q[k-1].ldvec & ld_cancel_i) == '0);
      mul_d[k].ldvec = mul_q[k-1].ldvec & ~ld_clear_i;
    end

    load_d[1] = '0;
    load_d[1].valid  = sel_valid[PORT_LOAD] && port_grant[PORT_LOAD] && !sel_kill[PORT_LOAD] &&
                       (ld.uclass == UC_LOAD) && ld.pdst.valid;
    load_d[1].tid = ld.tid;
    load_d[1].robid = ld.robid;
    load_d[1].lq_idx = ld.lq_idx;
    load_d[1].pdst = ld.pdst;
    for (int k = 2; k <= LoadStages; k++) begin
      load_d[k] = load_q[k-1];
      load_d[k].valid = load_q[k-1].valid &&
          !squash_hit(squash_i, load_q[k-1].tid, load_q[k-1].robid);
    end
  end

  // ---------------------------------------------------------------------------
  // Write-slot reservation and divider occupancy
  // ---------------------------------------------------------------------------
  always_comb begin
    // Only the class and the destination are read
    /* verilator lint_off UNUSEDSIGNAL */
    issue_t alu2;
    /* verilator lint_on UNUSEDSIGNAL */
    alu2         = sel_uop[PORT_ALU2];

    alu2_free[0] = !alu2_res_q[Alu2SlotAlu];
    alu2_free[1] = !alu2_res_q[Alu2SlotMul];
    alu2_free[2] = !alu2_res_q[Alu2SlotDiv] && (div_cnt_q == '0);

    alu2_res_d   = alu2_res_q >> 1;
    div_cnt_d    = (div_cnt_q != '0) ? div_cnt_q - 1'b1 : '0;
    div_d        = div_q;
    if (div_q.valid && (squash_hit(
            squash_i, div_q.tid, div_q.robid
        ) || (div_cnt_q == DivCntW'(1)))) begin
      div_d.valid = 1'b0;
    end

    if (sel_valid[PORT_ALU2]) begin
      unique case (alu2.uclass)
        UC_MUL:  alu2_res_d[Alu2SlotMul-1] = 1'b1;
        UC_DIV: begin
          alu2_res_d[Alu2SlotDiv-1] = 1'b1;
          div_cnt_d                 = DivCntW'(DIV_LATENCY - 1);
          div_d.valid               = !sel_kill[PORT_ALU2];
          div_d.tid                 = alu2.tid;
          div_d.robid               = alu2.robid;
          div_d.pdst                = alu2.pdst;
          div_d.ldvec               = '0;
        end
        default: alu2_res_d[Alu2SlotAlu-1] = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alu2_res_q <= '0;
      div_cnt_q  <= '0;
      div_q      <= '0;
      mul_q      <= '0;
      load_q     <= '0;
    end else begin
      alu2_res_q <= alu2_res_d;
      div_cnt_q  <= div_cnt_d;
      div_q      <= div_d;
      mul_q      <= mul_d;
      load_q     <= load_d;
    end
  end

  if (HAS_FP) begin : g_fp1_slots
    logic [ Fp1SlotDiv:0] fp1_res_q;
    logic [ Fp1SlotDiv:0] fp1_res_d;
    logic [FpDivCntW-1:0] fpdiv_cnt_q;
    logic [FpDivCntW-1:0] fpdiv_cnt_d;

    always_comb begin
      fp1_free[0] = !fp1_res_q[Fp1SlotMisc];
      fp1_free[1] = !fp1_res_q[Fp1SlotDiv] && (fpdiv_cnt_q == '0);

      fp1_res_d   = fp1_res_q >> 1;
      fpdiv_cnt_d = (fpdiv_cnt_q != '0) ? fpdiv_cnt_q - 1'b1 : '0;

      // A part refused its read ports books nothing
      if (sel_valid[PORT_FP1] && port_grant[PORT_FP1]) begin
        if (sel_uop[PORT_FP1].uclass == UC_FP_DIV) begin
          fp1_res_d[Fp1SlotDiv-1] = 1'b1;
          fpdiv_cnt_d             = FpDivCntW'(FPDIV_LATENCY - 1);
        end else begin
          fp1_res_d[Fp1SlotMisc-1] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fp1_res_q   <= '0;
        fpdiv_cnt_q <= '0;
      end else begin
        fp1_res_q   <= fp1_res_d;
        fpdiv_cnt_q <= fpdiv_cnt_d;
      end
    end

`ifndef SYNTHESIS
    logic fp1_claim_taken;
    assign fp1_claim_taken = sel_valid[PORT_FP1] && port_grant[PORT_FP1] &&
        ((sel_uop[PORT_FP1].uclass == UC_FP_DIV) ? fp1_res_q[Fp1SlotDiv] :
                                                    fp1_res_q[Fp1SlotMisc]);
    `RKS_ASSERT_INV(a_fp1_slot_once, !fp1_claim_taken)
`endif
  end else begin : g_no_fp1_slots
    assign fp1_free = '0;
  end

  // ---------------------------------------------------------------------------
  // Issue registers and release counts
  // ---------------------------------------------------------------------------
  // Add the selected entries that got their read ports last, because the
  // grant is known late in the cycle
  logic [NUM_IQ-1:0][NUM_THREADS-1:0][1:0] rr_taken;

  always_comb begin
    for (int q = 0; q < NUM_IQ; q++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        rr_taken[q][t] = '0;
        for (int k = 0; k < 2; k++) begin
          if (sel_leave[q][k][t] && port_grant[rr_port(iq_e'(q), k[0])]) begin
            rr_taken[q][t] = rr_taken[q][t] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_q     <= '0;
      release_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        iss_q[p]       <= sel_uop[p];
        iss_q[p].valid <= sel_valid[p] && port_grant[p] && !sel_kill[p];
        iss_q[p].rd    <= sel_rd[p];
      end
      for (int q = 0; q < NUM_IQ; q++) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          release_q[q][t] <= freed[q][t] + ds_drop[q][t] + IQ_CNT_W'(rr_taken[q][t]);
        end
      end
    end
  end

  assign iss_o        = iss_q;
  assign iq_release_o = release_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic alu2_claim_taken;
  logic alu2_wake_clash;
  always_comb begin
    alu2_claim_taken = 1'b0;
    if (sel_valid[PORT_ALU2]) begin
      unique case (sel_uop[PORT_ALU2].uclass)
        UC_MUL:  alu2_claim_taken = alu2_res_q[Alu2SlotMul];
        UC_DIV:  alu2_claim_taken = alu2_res_q[Alu2SlotDiv] || (div_cnt_q != '0);
        default: alu2_claim_taken = alu2_res_q[Alu2SlotAlu];
      endcase
    end
    alu2_wake_clash =
        (sel_valid[PORT_ALU2] && (sel_uop[PORT_ALU2].uclass != UC_MUL) &&
         (sel_uop[PORT_ALU2].uclass != UC_DIV) && mul_q[MulStages].valid) ||
        (mul_q[MulStages].valid && div_q.valid && (div_cnt_q == DivCntW'(1)));
  end

  `RKS_ASSERT_INV(a_alu2_slot_once, !alu2_claim_taken)
  `RKS_ASSERT_INV(a_alu2_one_result, !alu2_wake_clash)
  `RKS_ASSERT_INV(a_shadow_slot_offered,
                  !load_q[LoadStages].valid || shadow_free_i.valid || squash_hit(
                  squash_i, load_q[LoadStages].tid, load_q[LoadStages].robid))
  `RKS_ASSERT_INV(a_no_spec_select, !sel_valid[PORT_LOAD] || (sel_uop[PORT_LOAD].ldvec == '0))
  `RKS_ASSERT_INV(a_no_load_in_fill_gap, !fill_pending_i || !sel_valid[PORT_LOAD])
`endif

  // ---------------------------------------------------------------------------
  // Cover properties
  // ---------------------------------------------------------------------------
  logic [$clog2(NUM_IQ * IQ_SIZE + 1)-1:0] replay_count;

  always_comb begin
    replay_count = '0;
    for (int q = 0; q < NUM_IQ; q++) begin
      for (int i = 0; i < IQ_SIZE; i++) begin
        replay_count = replay_count + replay[q][i];
      end
    end
  end

  `RKS_COVER(c_replay_none, (ld_cancel_i != '0) && (replay_count == '0))
  `RKS_COVER(c_replay_one, (ld_cancel_i != '0) && (replay_count == 1))
  `RKS_COVER(c_replay_many, (ld_cancel_i != '0) && (replay_count >= 4))
  `RKS_COVER(c_replay_again, replay_again != '0)
  `RKS_COVER(c_shadow_hit_int0, (shadow_vec[IQ_INT0] & ld_clear_i) != '0)
  `RKS_COVER(c_shadow_hit_int1, (shadow_vec[IQ_INT1] & ld_clear_i) != '0)
  `RKS_COVER(c_shadow_hit_mem, (shadow_vec[IQ_MEM] & ld_clear_i) != '0)
  `RKS_COVER(c_shadow_miss_int0, (shadow_vec[IQ_INT0] & ld_cancel_i) != '0)
  `RKS_COVER(c_shadow_miss_int1, (shadow_vec[IQ_INT1] & ld_cancel_i) != '0)
  `RKS_COVER(c_shadow_miss_mem, (shadow_vec[IQ_MEM] & ld_cancel_i) != '0)

  if (HAS_FP) begin : g_fp_cover
    `RKS_COVER(c_shadow_hit_fp, (shadow_vec[NUM_IQ-1] & ld_clear_i) != '0)
    `RKS_COVER(c_shadow_miss_fp, (shadow_vec[NUM_IQ-1] & ld_cancel_i) != '0)
  end

endmodule
