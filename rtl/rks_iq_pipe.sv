// Issue wakeups, multiply and load pipes, write slots

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_iq_pipe
  import rks_pkg::*;
(
    input logic clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Selects of this cycle; a killed select wakes but enters no pipe. Only
    // the ports with a pipe read their select and kill.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic   [NUM_PORTS-1:0] sel_valid_i,
    input issue_t [NUM_PORTS-1:0] sel_uop_i,
    input logic   [NUM_PORTS-1:0] sel_kill_i,
    // Only the ALU ports wake at the select
    input logic   [NUM_PORTS-1:0] sel_wake_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input squash_t      squash_i,
    input ldvec_t       ld_clear_i,
    input ldvec_t       ld_cancel_i,
    input shadow_free_t shadow_free_i,

    output wakeup_t       [NUM_WAKE-1:0] wakeup_o,
    output shadow_alloc_t                shadow_alloc_o,
    // Shadow slot that resolves in the next cycle
    output ldvec_t                       resolve_next_o,

    // Write-slot gates: ALU2 single-cycle, multiply, divide; FP1 short, divide
    output logic [2:0] alu2_free_o,
    output logic [1:0] fp1_free_o
);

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

  typedef struct packed {
    logic   valid;
    tid_t   tid;
    robid_t robid;
    ldvec_t slot;
  } resolve_pipe_t;

  logic       [Alu2SlotDiv:0] alu2_res_q;
  logic       [Alu2SlotDiv:0] alu2_res_d;
  logic       [  DivCntW-1:0] div_cnt_q;
  logic       [  DivCntW-1:0] div_cnt_d;
  wake_pipe_t                 div_q;
  wake_pipe_t                 div_d;
  wake_pipe_t [  MulStages:1] mul_q;
  wake_pipe_t [  MulStages:1] mul_d;
  load_pipe_t [ LoadStages:1] load_q;
  load_pipe_t [ LoadStages:1] load_d;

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
      wakeup_o[p].valid  = sel_wake_i[p];
      wakeup_o[p].rclass = sel_uop_i[p].pdst.rclass;
      wakeup_o[p].preg   = sel_uop_i[p].pdst.preg;
      wakeup_o[p].ldvec  = sel_uop_i[p].ldvec;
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
    alu2           = sel_uop_i[PORT_ALU2];
    ld             = sel_uop_i[PORT_LOAD];

    mul_d[1]       = '0;
    mul_d[1].valid = sel_valid_i[PORT_ALU2] && !sel_kill_i[PORT_ALU2] && (alu2.uclass == UC_MUL);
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
    load_d[1].valid  = sel_valid_i[PORT_LOAD] && !sel_kill_i[PORT_LOAD] &&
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
  // Shadow-slot resolution
  // ---------------------------------------------------------------------------
  resolve_pipe_t [2:1] resolve_q;
  resolve_pipe_t [2:1] resolve_d;

  // Track each allocated slot to its resolution, which the LSU's fixed latency
  // places three cycles after the allocation. A squashed load is dropped,
  // because its slot may be cleared earlier and taken again before then.
  always_comb begin
    resolve_d[1].valid = shadow_alloc_o.valid &&
        !squash_hit(squash_i, shadow_alloc_o.tid, shadow_alloc_o.robid);
    resolve_d[1].tid = shadow_alloc_o.tid;
    resolve_d[1].robid = shadow_alloc_o.robid;
    resolve_d[1].slot = ldvec_t'(1) << shadow_alloc_o.slot;
    resolve_d[2] = resolve_q[1];
    resolve_d[2].valid = resolve_q[1].valid &&
        !squash_hit(squash_i, resolve_q[1].tid, resolve_q[1].robid);
    resolve_next_o = '0;
    if (resolve_q[2].valid && !squash_hit(squash_i, resolve_q[2].tid, resolve_q[2].robid)) begin
      resolve_next_o = resolve_q[2].slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_q <= '0;
    end else begin
      resolve_q <= resolve_d;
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
    alu2           = sel_uop_i[PORT_ALU2];

    alu2_free_o[0] = !alu2_res_q[Alu2SlotAlu];
    alu2_free_o[1] = !alu2_res_q[Alu2SlotMul];
    alu2_free_o[2] = !alu2_res_q[Alu2SlotDiv] && (div_cnt_q == '0);

    alu2_res_d     = alu2_res_q >> 1;
    div_cnt_d      = (div_cnt_q != '0) ? div_cnt_q - 1'b1 : '0;
    div_d          = div_q;
    if (div_q.valid && (squash_hit(
            squash_i, div_q.tid, div_q.robid
        ) || (div_cnt_q == DivCntW'(1)))) begin
      div_d.valid = 1'b0;
    end

    if (sel_valid_i[PORT_ALU2]) begin
      unique case (alu2.uclass)
        UC_MUL:  alu2_res_d[Alu2SlotMul-1] = 1'b1;
        UC_DIV: begin
          alu2_res_d[Alu2SlotDiv-1] = 1'b1;
          div_cnt_d                 = DivCntW'(DIV_LATENCY - 1);
          div_d.valid               = !sel_kill_i[PORT_ALU2];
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
      fp1_free_o[0] = !fp1_res_q[Fp1SlotMisc];
      fp1_free_o[1] = !fp1_res_q[Fp1SlotDiv] && (fpdiv_cnt_q == '0);

      fp1_res_d = fp1_res_q >> 1;
      fpdiv_cnt_d = (fpdiv_cnt_q != '0) ? fpdiv_cnt_q - 1'b1 : '0;

      if (sel_valid_i[PORT_FP1]) begin
        if (sel_uop_i[PORT_FP1].uclass == UC_FP_DIV) begin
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
    assign fp1_claim_taken = sel_valid_i[PORT_FP1] &&
        ((sel_uop_i[PORT_FP1].uclass == UC_FP_DIV) ? fp1_res_q[Fp1SlotDiv] :
                                                    fp1_res_q[Fp1SlotMisc]);
    `RKS_ASSERT_INV(a_fp1_slot_once, !fp1_claim_taken)
`endif
  end else begin : g_no_fp1_slots
    assign fp1_free_o = '0;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic alu2_claim_taken;
  logic alu2_wake_clash;
  always_comb begin
    alu2_claim_taken = 1'b0;
    if (sel_valid_i[PORT_ALU2]) begin
      unique case (sel_uop_i[PORT_ALU2].uclass)
        UC_MUL:  alu2_claim_taken = alu2_res_q[Alu2SlotMul];
        UC_DIV:  alu2_claim_taken = alu2_res_q[Alu2SlotDiv] || (div_cnt_q != '0);
        default: alu2_claim_taken = alu2_res_q[Alu2SlotAlu];
      endcase
    end
    alu2_wake_clash =
        (sel_valid_i[PORT_ALU2] && (sel_uop_i[PORT_ALU2].uclass != UC_MUL) &&
         (sel_uop_i[PORT_ALU2].uclass != UC_DIV) && mul_q[MulStages].valid) ||
        (mul_q[MulStages].valid && div_q.valid && (div_cnt_q == DivCntW'(1)));
  end

  `RKS_ASSERT_INV(a_alu2_slot_once, !alu2_claim_taken)
  `RKS_ASSERT_INV(a_alu2_one_result, !alu2_wake_clash)
  `RKS_ASSERT_INV(a_shadow_slot_offered,
                  !load_q[LoadStages].valid || shadow_free_i.valid || squash_hit(
                  squash_i, load_q[LoadStages].tid, load_q[LoadStages].robid))
`endif

endmodule
