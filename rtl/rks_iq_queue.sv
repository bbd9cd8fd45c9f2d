// Issue queue with age matrix

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_iq_queue
  import rks_pkg::*;
#(
    parameter int unsigned NUM_QPORTS  = 2,
    parameter port_e       PORT0       = PORT_ALU0,
    parameter port_e       PORT1       = PORT_ALU1,
    parameter int unsigned NUM_WAKE_IN = NUM_WAKE + NUM_LATE_WAKE
) (
    input logic clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Dispatch writes, already filtered for this queue
    input logic     [RENAME_WIDTH-1:0]      wr_valid_i,
    input rn_uop_t  [RENAME_WIDTH-1:0]      wr_uop_i,
    input src_rdy_t [RENAME_WIDTH-1:0][2:0] wr_rdy_i,
    // Source woken by an ALU, multiply, divide or load wakeup in this cycle
    input logic     [RENAME_WIDTH-1:0][2:0] wr_early_i,

    input squash_t                   squash_i,
    input robid_t  [NUM_THREADS-1:0] rob_head_i,
    input wakeup_t [NUM_WAKE_IN-1:0] wakeup_i,
    input ldvec_t                    ld_clear_i,
    input ldvec_t                    ld_cancel_i,
    // Shadow slot that resolves in the next cycle
    input ldvec_t                    resolve_next_i,
    input logic                      fill_pending_i,
    // Threads in their restore cycle, whose branches and jumps wait
    input tmask_t                    br_hold_i,

    // Write-slot gates: ALU2 single-cycle, multiply, divide; FP1 short, divide
    input logic [2:0] alu2_free_i,
    input logic [1:0] fp1_free_i,

    // Read ports lent in this cycle: ALU ports lent away, counts lent to a
    // borrowing port
    input logic [NUM_QPORTS-1:0][1:0] alu_lent_i,
    input logic [NUM_QPORTS-1:0][1:0] loan_int_i,
    input logic [NUM_QPORTS-1:0][1:0] loan_fp_i,
    // The first borrowing port of this cycle's loans is short, or the load
    // port was kept first for a refused load (assertions only)
    input logic                       loan_short_i,
    input logic                       loan_kept_i,

    // Selects, which always have their read ports
    output logic   [NUM_QPORTS-1:0]      sel_valid_o,
    output issue_t [NUM_QPORTS-1:0]      sel_uop_o,
    output logic   [NUM_QPORTS-1:0]      sel_kill_o,
    // The selected uop wakes its consumers in this cycle
    output logic   [NUM_QPORTS-1:0]      sel_wake_o,
    output logic   [NUM_QPORTS-1:0][2:0] sel_need_o,

    // Demand and busy ports for the loans of the next cycle
    output logic [NUM_QPORTS-1:0][1:0] dem_int_o,
    output logic [NUM_QPORTS-1:0][1:0] dem_fp_o,
    output logic [NUM_QPORTS-1:0][1:0] busy_o,
    output logic [NUM_QPORTS-1:0]      alu_wait_o,

    // A single-cycle ALU2 uop waited in the cycle before
    output logic short_wait_o,

    // ALU read ports that no queued or dispatched uop of the port reads
    output logic [NUM_QPORTS-1:0][1:0] idle_o,

    // The load port's age-matrix select found a load, before fill-pending
    output logic load_found_o,

    output logic [NUM_THREADS-1:0][IQ_CNT_W-1:0] freed_o,
    output logic [NUM_QPORTS-1:0][NUM_THREADS-1:0] sel_leave_o,

    // Shadow bits of the waiting and held entries, and the entries a cancel
    // returns to waiting, for cover properties
    output ldvec_t shadow_vec_o,
    output logic [IQ_SIZE-1:0] replay_o,
    output logic replay_again_o
);

  typedef enum logic [1:0] {
    PART_WAIT = 2'd0,
    PART_HELD = 2'd2,
    PART_DONE = 2'd3
  } part_e;

  localparam int unsigned NumSrc = 3;
  localparam bit HasLoad = PORT0 == PORT_LOAD;
  localparam bit HasAlu2 = PORT0 == PORT_ALU2;
  localparam bit HasFp1 = (NUM_QPORTS > 1) && (PORT1 == PORT_FP1);

  // Entry state
  logic   [     IQ_SIZE-1:0]              valid_q;
  logic   [     IQ_SIZE-1:0]              valid_d;
  issue_t                                 uop_q          [     IQ_SIZE];
  issue_t                                 uop_d          [     IQ_SIZE];
  logic   [     IQ_SIZE-1:0]              serialize_q;
  logic   [     IQ_SIZE-1:0]              serialize_d;
  logic   [     IQ_SIZE-1:0]              at_head_q;
  logic   [     IQ_SIZE-1:0]              at_head_d;
  part_e                                  part_a_q       [     IQ_SIZE];
  part_e                                  part_a_d       [     IQ_SIZE];
  part_e                                  part_b_q       [     IQ_SIZE];
  part_e                                  part_b_d       [     IQ_SIZE];
  logic   [      NumSrc-1:0]              rdy_q          [     IQ_SIZE];
  logic   [      NumSrc-1:0]              rdy_d          [     IQ_SIZE];
  ldvec_t                                 vec_q          [     IQ_SIZE] [NumSrc];
  ldvec_t                                 vec_d          [     IQ_SIZE] [NumSrc];
  logic   [     IQ_SIZE-1:0][ NumSrc-1:0] byp1_q;
  logic   [     IQ_SIZE-1:0][ NumSrc-1:0] byp1_d;
  logic   [     IQ_SIZE-1:0][ NumSrc-1:0] byp2_q;
  logic   [     IQ_SIZE-1:0][ NumSrc-1:0] byp2_d;
  logic   [     IQ_SIZE-1:0][IQ_SIZE-1:0] older;
  ldvec_t                                 resolve_q;

  // Per-entry view of this cycle
  pr_t                                    src_pr         [     IQ_SIZE] [NumSrc];
  logic   [     IQ_SIZE-1:0][ NumSrc-1:0] src_valid;
  logic   [     IQ_SIZE-1:0][ NumSrc-1:0] src_fp;
  logic   [     IQ_SIZE-1:0]              kill;
  logic   [     IQ_SIZE-1:0]              is_store;
  logic   [     IQ_SIZE-1:0]              is_fp;
  logic   [     IQ_SIZE-1:0]              is_alu_port;
  logic   [     IQ_SIZE-1:0]              port_idx;
  logic   [      NumSrc-1:0]              src_ok         [     IQ_SIZE];
  ldvec_t                                 src_vec        [     IQ_SIZE] [NumSrc];
  ldvec_t                                 a_vec          [     IQ_SIZE];
  ldvec_t                                 a_vec_raw      [     IQ_SIZE];
  ldvec_t                                 a_pend         [     IQ_SIZE];
  ldvec_t                                 b_pend         [     IQ_SIZE];
  logic   [     IQ_SIZE-1:0]              drop_a;
  logic   [     IQ_SIZE-1:0]              drop_b;
  logic   [     IQ_SIZE-1:0]              wake_ok;
  logic   [     IQ_SIZE-1:0]              a_ready;
  logic   [     IQ_SIZE-1:0]              a_open;
  logic   [     IQ_SIZE-1:0]              a_raw;
  logic   [     IQ_SIZE-1:0]              fp_div;
  logic   [     IQ_SIZE-1:0]              b_raw;
  logic   [     IQ_SIZE-1:0]              fit_a;
  logic   [     IQ_SIZE-1:0]              fit_b;
  logic   [     IQ_SIZE-1:0]              a_req;
  logic   [     IQ_SIZE-1:0]              b_req;
  logic   [     IQ_SIZE-1:0][ NumSrc-1:0] need_a;
  logic   [     IQ_SIZE-1:0][ NumSrc-1:0] need_b;
  logic   [     IQ_SIZE-1:0]              st_block;
  logic   [     IQ_SIZE-1:0]              st_pending;
  logic   [     IQ_SIZE-1:0]              br_held;
  logic   [  NUM_QPORTS-1:0][IQ_SIZE-1:0] req;
  logic   [  NUM_QPORTS-1:0][IQ_SIZE-1:0] req_addr;
  logic   [  NUM_QPORTS-1:0][IQ_SIZE-1:0] age_grant;
  logic   [  NUM_QPORTS-1:0][IQ_SIZE-1:0] grant;
  logic   [  NUM_QPORTS-1:0]              fill_block;
  logic   [     IQ_SIZE-1:0]              grant_a;
  logic   [     IQ_SIZE-1:0]              grant_b;
  logic   [     IQ_SIZE-1:0]              leave_now;
  logic   [     IQ_SIZE-1:0]              leave_if_taken;
  logic                                   short_wait_q;

  // Dispatch slot allocation
  logic   [RENAME_WIDTH-1:0][IQ_SIZE-1:0] wr_onehot;
  issue_t                                 wr_iss         [RENAME_WIDTH];
  logic   [     IQ_SIZE-1:0]              wr_any;

  function automatic port_e qport(int unsigned p);
    return (p == 0) ? PORT0 : PORT1;
  endfunction

  // Payload kept in an entry; store_data and ldvec are filled at select.
  // Rename-only fields of the uop are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic issue_t to_issue(rn_uop_t uop);
    issue_t iss;
    iss            = '0;
    iss.valid      = 1'b1;
    iss.tid        = uop.tid;
    iss.robid      = uop.robid;
    iss.port       = uop.port;
    iss.uclass     = uop.uclass;
    iss.op         = uop.op;
    iss.word       = uop.word;
    iss.size       = uop.size;
    iss.usign      = uop.usign;
    iss.rm         = uop.rm;
    iss.psrc1      = uop.psrc1;
    iss.psrc2      = uop.psrc2;
    iss.psrc3      = uop.psrc3;
    iss.pdst       = uop.pdst;
    iss.imm_valid  = uop.imm_valid;
    iss.imm        = uop.imm;
    iss.pc         = uop.pc;
    iss.rvc        = uop.rvc;
    iss.pred_npc   = uop.pred_npc;
    iss.ckpt_valid = uop.ckpt_valid;
    iss.ckpt_id    = uop.ckpt_id;
    iss.lq_idx     = uop.lq_idx;
    iss.sq_idx     = uop.sq_idx;
    iss.sq_any     = uop.sq_any;
    return iss;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode entries
  always_comb begin
    for (int i = 0; i < IQ_SIZE; i++) begin
      kill[i] = valid_q[i] && squash_hit(squash_i, uop_q[i].tid, uop_q[i].robid);
      is_store[i] = uop_q[i].uclass == UC_STORE;
      is_fp[i] = (uop_q[i].port == PORT_FP0) || (uop_q[i].port == PORT_FP1);
      is_alu_port[i] = (uop_q[i].port == PORT_ALU0) || (uop_q[i].port == PORT_ALU1) ||
                       (uop_q[i].port == PORT_ALU2);
      port_idx[i] = (NUM_QPORTS > 1) && (uop_q[i].port == PORT1);
      src_pr[i][0] = uop_q[i].psrc1;
      src_pr[i][1] = uop_q[i].psrc2;
      src_pr[i][2] = uop_q[i].psrc3;
      for (int s = 0; s < NumSrc; s++) begin
        src_valid[i][s] = src_pr[i][s].valid;
        src_fp[i][s]    = src_pr[i][s].rclass == RC_FP;
        src_ok[i][s]    = rdy_q[i][s] && ((vec_q[i][s] & ld_cancel_i) == '0);
        src_vec[i][s]   = vec_q[i][s] & ~ld_clear_i;
      end
      if (is_store[i]) begin
        a_vec[i]     = src_vec[i][0];
        a_vec_raw[i] = vec_q[i][0];
      end else begin
        a_vec[i]     = src_vec[i][0] | src_vec[i][1] | src_vec[i][2];
        a_vec_raw[i] = vec_q[i][0] | vec_q[i][1] | vec_q[i][2];
      end

      // Bits that stay pending past this cycle, from flops only, so that the
      // clear and cancel of rks_replay stay out of the requests
      a_pend[i] = a_vec_raw[i] & ~resolve_q;
      b_pend[i] = vec_q[i][1] & ~resolve_q;

      // A part selected with a bit that this cycle does not clear is dropped
      // behind the select, a speculative uop only for a cancelled bit
      if ((uop_q[i].uclass == UC_ALU) || (uop_q[i].uclass == UC_MUL)) begin
        drop_a[i] = (a_vec[i] & ld_cancel_i) != '0;
      end else begin
        drop_a[i] = a_vec[i] != '0;
      end
      drop_b[i] = src_vec[i][1] != '0;

      // Wake at the select unless dropped; multiplies and divides wake later
      wake_ok[i] = uop_q[i].pdst.valid && !drop_a[i] &&
                   !((uop_q[i].port == PORT_ALU2) &&
                     ((uop_q[i].uclass == UC_MUL) || (uop_q[i].uclass == UC_DIV)));
    end
  end

  // Compare every entry with its thread's ROB head one cycle ahead, so that
  // the head pointer of rks_rob stays out of the requests. A serializing uop
  // then requests from the cycle after it reaches the head. The head cannot
  // move past an entry that has not issued, so a registered match stays true.
  always_comb begin
    for (int i = 0; i < IQ_SIZE; i++) begin
      at_head_d[i] = uop_q[i].robid == rob_head_i[uop_q[i].tid];
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        if (wr_onehot[k][i]) begin
          at_head_d[i] = wr_uop_i[k].robid == rob_head_i[wr_uop_i[k].tid];
        end
      end
    end
  end

  // Stores whose address part is not yet taken, for load ordering
  always_comb begin
    for (int j = 0; j < IQ_SIZE; j++) begin
      st_pending[j] = valid_q[j] && is_store[j] && (part_a_q[j] == PART_WAIT);
    end
    for (int i = 0; i < IQ_SIZE; i++) begin
      logic [IQ_SIZE-1:0] same_thread;
      for (int j = 0; j < IQ_SIZE; j++) begin
        same_thread[j] = uop_q[j].tid == uop_q[i].tid;
      end
      st_block[i] = (older[i] & st_pending & same_thread) != '0;
    end
  end

  // Hold branches and jumps of a restoring thread for one cycle
  always_comb begin
    for (int i = 0; i < IQ_SIZE; i++) begin
      br_held[i] = br_hold_i[uop_q[i].tid] && (uop_q[i].uclass inside {UC_BRANCH, UC_JAL, UC_JALR});
    end
  end

  // Requests apart from the read ports
  always_comb begin
    for (int i = 0; i < IQ_SIZE; i++) begin
      logic spec_ok;
      logic head_ok;
      logic gate;
      logic srcs_a;
      spec_ok = (uop_q[i].uclass == UC_ALU) || (uop_q[i].uclass == UC_MUL);
      head_ok = !serialize_q[i] || at_head_q[i];
      srcs_a  = is_store[i] ? rdy_q[i][0] : (&rdy_q[i]);

      // Decode the write-slot gates only in the queue that holds their port
      if (HasAlu2) begin
        if (uop_q[i].uclass == UC_MUL) begin
          gate = alu2_free_i[1] && !short_wait_q;
        end else if (uop_q[i].uclass == UC_DIV) begin
          gate = alu2_free_i[2];
        end else begin
          gate = alu2_free_i[0];
        end
      end else if (HasFp1 && port_idx[i]) begin
        gate = (uop_q[i].uclass == UC_FP_DIV) ? fp1_free_i[1] : fp1_free_i[0];
      end else begin
        gate = 1'b1;
      end

      a_ready[i] = valid_q[i] && (part_a_q[i] == PART_WAIT) && srcs_a &&
                   (spec_ok || (a_pend[i] == '0)) && head_ok &&
                   ((uop_q[i].port != PORT_LOAD) || !st_block[i]);
      a_open[i] = a_ready[i] && gate && !br_held[i];
      b_raw[i] = valid_q[i] && is_store[i] && (part_b_q[i] == PART_WAIT) &&
                 rdy_q[i][1] && (b_pend[i] == '0);
    end
  end

  // Let only the oldest ready FP divide request. A younger one that fits the
  // read ports would otherwise take the divider each time it frees while the
  // oldest waits for its ports, and the oldest could wait without a bound.
  always_comb begin
    for (int i = 0; i < IQ_SIZE; i++) begin
      fp_div[i] = HasFp1 && port_idx[i] && (uop_q[i].uclass == UC_FP_DIV);
    end
    for (int i = 0; i < IQ_SIZE; i++) begin
      a_raw[i] = a_open[i] && !(fp_div[i] && ((a_ready & fp_div & older[i]) != '0));
    end
  end

  // Read needs, fit to this cycle's loans, and the next cycle's demand
  rks_iq_need #(
      .NUM_QPORTS(NUM_QPORTS)
  ) u_need (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .src_valid_i(src_valid),
      .src_fp_i   (src_fp),
      .byp1_i     (byp1_q),
      .byp2_i     (byp2_q),
      .is_store_i (is_store),
      .is_fp_i    (is_fp),
      .is_alu_i   (is_alu_port),
      .port_idx_i (port_idx),
      .a_live_i   (a_ready),
      .b_live_i   (b_raw),
      .a_req_i    (a_raw & ~kill),
      .alu_lent_i (alu_lent_i),
      .loan_int_i (loan_int_i),
      .loan_fp_i  (loan_fp_i),
      .need_a_o   (need_a),
      .need_b_o   (need_b),
      .fit_a_o    (fit_a),
      .fit_b_o    (fit_b),
      .dem_int_o  (dem_int_o),
      .dem_fp_o   (dem_fp_o),
      .busy_o     (busy_o),
      .wait_o     (alu_wait_o)
  );

  // Find the ALU read ports that no waiting entry and no uop at DS reads, so
  // that no ALU uop can request them in the next cycle
  always_comb begin
    for (int p = 0; p < NUM_QPORTS; p++) begin
      idle_o[p] = '0;
      if ((qport(p) == PORT_ALU0) || (qport(p) == PORT_ALU1) || (qport(p) == PORT_ALU2)) begin
        idle_o[p] = '1;
        for (int i = 0; i < IQ_SIZE; i++) begin
          if (valid_q[i] && (part_a_q[i] == PART_WAIT) && (uop_q[i].port == qport(p))) begin
            idle_o[p] = idle_o[p] & ~src_valid[i][1:0];
          end
        end
        for (int k = 0; k < RENAME_WIDTH; k++) begin
          if (wr_uop_i[k].valid && (wr_uop_i[k].port == qport(p))) begin
            idle_o[p] = idle_o[p] & ~{wr_uop_i[k].psrc2.valid, wr_uop_i[k].psrc1.valid};
          end
        end
      end
    end
  end

  // Requests of each port. On the store port any address part goes ahead of
  // older data parts, because loads wait for older store addresses.
  always_comb begin
    a_req = a_raw & fit_a;
    b_req = b_raw & fit_b;
    for (int p = 0; p < NUM_QPORTS; p++) begin
      for (int i = 0; i < IQ_SIZE; i++) begin
        req[p][i] = (uop_q[i].port == qport(p)) && (a_req[i] || b_req[i]);
      end
      req_addr[p] = (qport(p) == PORT_STORE) ? (req[p] & a_req & is_store) : '0;
    end
  end

  rks_iq_age #(
      .NUM_QPORTS(NUM_QPORTS)
  ) u_age (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_onehot_i(wr_onehot),
      .valid_i    (valid_q),
      .req_i      (req),
      .req_first_i(req_addr),
      .grant_o    (age_grant),
      .older_o    (older)
  );

  // Apply fill-pending to the load port after the age select, so that the
  // late input reaches only the grant and stays out of the requests
  always_comb begin
    for (int p = 0; p < NUM_QPORTS; p++) begin
      fill_block[p] = HasLoad && (p == 0) && fill_pending_i;
      grant[p]      = fill_block[p] ? '0 : age_grant[p];
    end
  end

  assign load_found_o = HasLoad && (age_grant[0] != '0);

  // Address part first when both parts of a store are ready
  always_comb begin
    grant_a = '0;
    grant_b = '0;
    for (int i = 0; i < IQ_SIZE; i++) begin
      logic granted;
      granted = 1'b0;
      for (int p = 0; p < NUM_QPORTS; p++) begin
        granted = granted || grant[p][i];
      end
      grant_a[i] = granted && a_req[i];
      grant_b[i] = granted && !a_req[i];
    end
  end

  // Hold back multiplies and ALU2's read-port loans in the cycle after a
  // ready single-cycle ALU2 uop was not selected. Without it, multiplies
  // selected in every cycle claim every write slot that uop needs.
  if (HasAlu2) begin : g_short_wait
    logic [IQ_SIZE-1:0] single;
    logic               short_ready;
    logic               short_sel;

    always_comb begin
      for (int i = 0; i < IQ_SIZE; i++) begin
        single[i] = (uop_q[i].uclass != UC_MUL) && (uop_q[i].uclass != UC_DIV);
      end
    end

    assign short_ready = (a_ready & ~kill & single) != '0;
    assign short_sel   = (grant_a & single) != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        short_wait_q <= 1'b0;
      end else begin
        short_wait_q <= short_ready && !short_sel;
      end
    end
  end else begin : g_no_short_wait
    assign short_wait_q = 1'b0;
  end

  assign short_wait_o = short_wait_q;

  // Payload of the selected uops. A killed entry may be selected in the squash
  // cycle, and a part in the cycle that cancels one of its bits. sel_kill_o
  // lets the stage registers behind the select drop both.
  always_comb begin
    for (int p = 0; p < NUM_QPORTS; p++) begin
      sel_valid_o[p] = grant[p] != '0;
      sel_kill_o[p]  = (grant[p] & (kill | (grant_a & drop_a) | (grant_b & drop_b))) != '0;
      sel_wake_o[p]  = (grant[p] & grant_a & wake_ok) != '0;
      sel_uop_o[p]   = '0;
      sel_need_o[p]  = '0;
      for (int i = 0; i < IQ_SIZE; i++) begin
        if (grant[p][i]) begin
          sel_uop_o[p]            = sel_uop_o[p] | uop_q[i];
          sel_uop_o[p].store_data = grant_b[i];
          sel_uop_o[p].ldvec      = grant_b[i] ? '0 : a_vec[i];
          sel_need_o[p]           = sel_need_o[p] | (grant_b[i] ? need_b[i] : need_a[i]);
        end
      end
      sel_uop_o[p].valid = sel_valid_o[p];
    end
  end

  // Free entries for dispatch, taken in slot order
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      wr_iss[k] = to_issue(wr_uop_i[k]);
    end
  end

  always_comb begin
    logic [IQ_SIZE-1:0] avail;
    avail  = ~valid_q;
    wr_any = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      wr_onehot[k] = '0;
      if (wr_valid_i[k]) begin
        for (int i = IQ_SIZE - 1; i >= 0; i--) begin
          if (avail[i]) begin
            wr_onehot[k]    = '0;
            wr_onehot[k][i] = 1'b1;
          end
        end
      end
      avail  = avail & ~wr_onehot[k];
      wr_any = wr_any | wr_onehot[k];
    end
  end

  // Next state of every entry
  always_comb begin
    valid_d     = valid_q;
    uop_d       = uop_q;
    serialize_d = serialize_q;
    part_a_d    = part_a_q;
    part_b_d    = part_b_q;
    rdy_d       = rdy_q;
    vec_d       = vec_q;
    byp1_d      = '0;
    byp2_d      = byp1_q;

    for (int i = 0; i < IQ_SIZE; i++) begin
      // Apply the masks of this cycle, then the wakeups. No wakeup carries a
      // bit of this cycle's clear or cancel, and late wakeups carry no vector,
      // so the merge is a single AND-OR of the early vectors.
      for (int s = 0; s < NumSrc; s++) begin
        logic   woken;
        logic   early;
        ldvec_t wake_vec;
        woken    = 1'b0;
        early    = 1'b0;
        wake_vec = '0;
        for (int w = 0; w < NUM_WAKE_IN; w++) begin
          if (wakeup_i[w].valid && (wakeup_i[w].rclass == src_pr[i][s].rclass) &&
              (wakeup_i[w].preg == src_pr[i][s].preg)) begin
            woken = 1'b1;
            if (w < NUM_WAKE) begin
              early    = 1'b1;
              wake_vec = wake_vec | wakeup_i[w].ldvec;
            end
          end
        end
        if (!src_ok[i][s]) begin
          rdy_d[i][s]  = woken;
          vec_d[i][s]  = wake_vec;
          byp1_d[i][s] = early;
        end else begin
          vec_d[i][s] = src_vec[i][s];
        end
      end

      // Part A: the whole uop, or the store address. A dropped part waits
      // again.
      unique case (part_a_q[i])
        PART_WAIT: begin
          if (grant_a[i] && !drop_a[i]) begin
            if (is_alu_port[i]) begin
              part_a_d[i] = (a_vec[i] != '0) ? PART_HELD : PART_DONE;
            end else begin
              part_a_d[i] = PART_DONE;
            end
          end
        end
        PART_HELD: begin
          if ((a_vec_raw[i] & ld_cancel_i) != '0) begin
            part_a_d[i] = PART_WAIT;
          end else if (a_vec[i] == '0) begin
            part_a_d[i] = PART_DONE;
          end
        end
        default: part_a_d[i] = part_a_q[i];
      endcase

      // Part B: the store data
      if ((part_b_q[i] == PART_WAIT) && grant_b[i] && !drop_b[i]) begin
        part_b_d[i] = PART_DONE;
      end

      if (kill[i] || ((part_a_d[i] == PART_DONE) && (part_b_d[i] == PART_DONE))) begin
        valid_d[i] = 1'b0;
      end
    end

    // Count what leaves, keeping the select and fill-pending out of the
    // count. An entry that can request is never done without a select, so the
    // entries that leave unselected follow from their part states alone. A
    // selected entry that leaves is reported per port in sel_leave_o, from
    // the age-matrix select, and rks_iq applies fill-pending and adds it last.
    for (int i = 0; i < IQ_SIZE; i++) begin
      logic a_idle_done;
      logic selected;
      logic a_done;
      logic b_done;
      a_idle_done = (part_a_q[i] == PART_DONE) ||
                    ((part_a_q[i] == PART_HELD) && ((a_vec_raw[i] & ld_cancel_i) == '0) &&
                     (a_vec[i] == '0));
      leave_now[i] = valid_q[i] && (kill[i] || (a_idle_done && (part_b_q[i] == PART_DONE)));

      // A granted entry takes its part A exactly when that part requests
      selected = a_req[i] ? !drop_a[i] : !drop_b[i];
      a_done = a_req[i] ? (!is_alu_port[i] || (a_vec[i] == '0)) : (part_a_q[i] == PART_DONE);
      b_done = !a_req[i] || (part_b_q[i] == PART_DONE);
      leave_if_taken[i] = valid_q[i] && !kill[i] && selected && a_done && b_done;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      freed_o[t] = '0;
      for (int i = 0; i < IQ_SIZE; i++) begin
        if (leave_now[i] && (uop_q[i].tid == tid_t'(t))) begin
          freed_o[t] = freed_o[t] + 1'b1;
        end
      end
      for (int p = 0; p < NUM_QPORTS; p++) begin
        sel_leave_o[p][t] = 1'b0;
        for (int i = 0; i < IQ_SIZE; i++) begin
          if (leave_if_taken[i] && age_grant[p][i] && (uop_q[i].tid == tid_t'(t))) begin
            sel_leave_o[p][t] = 1'b1;
          end
        end
      end
    end

    // Write the dispatched uops
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      for (int i = 0; i < IQ_SIZE; i++) begin
        if (wr_onehot[k][i]) begin
          valid_d[i]     = 1'b1;
          uop_d[i]       = wr_iss[k];
          serialize_d[i] = wr_uop_i[k].serialize;
          byp1_d[i]      = wr_early_i[k];
          byp2_d[i]      = '0;
          part_a_d[i]    = PART_WAIT;
          part_b_d[i]    = (wr_uop_i[k].uclass == UC_STORE) ? PART_WAIT : PART_DONE;
          for (int s = 0; s < NumSrc; s++) begin
            rdy_d[i][s] = wr_rdy_i[k][s].ready;
            vec_d[i][s] = wr_rdy_i[k][s].ldvec;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      part_a_q    <= '{default: PART_DONE};
      part_b_q    <= '{default: PART_DONE};
      rdy_q       <= '{default: '0};
      vec_q       <= '{default: '0};
      byp1_q      <= '0;
      byp2_q      <= '0;
      serialize_q <= '0;
      at_head_q   <= '0;
      resolve_q   <= '0;
    end else begin
      valid_q     <= valid_d;
      part_a_q    <= part_a_d;
      part_b_q    <= part_b_d;
      rdy_q       <= rdy_d;
      vec_q       <= vec_d;
      byp1_q      <= byp1_d;
      byp2_q      <= byp2_d;
      serialize_q <= serialize_d;
      at_head_q   <= at_head_d;
      resolve_q   <= resolve_next_i;
    end
  end

  // Payload is data only, qualified by valid_q
  always_ff @(posedge clk_i) begin
    uop_q <= uop_d;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [$clog2(RENAME_WIDTH + 1)-1:0] wr_count;
  logic [IQ_CNT_W-1:0] free_count;
  always_comb begin
    wr_count   = '0;
    free_count = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      wr_count = wr_count + wr_valid_i[k];
    end
    for (int i = 0; i < IQ_SIZE; i++) begin
      free_count = free_count + !valid_q[i];
    end
  end

  `RKS_ASSERT_INV(a_write_fits, IQ_CNT_W'(wr_count) <= free_count)
  `RKS_ASSERT_INV(a_write_free_entry, (wr_any & valid_q) == '0)
  `RKS_ASSERT_INV(a_resolving_slot_resolves, (resolve_q & ~(ld_clear_i | ld_cancel_i)) == '0)

  // Find the part that each port would select with every read port it needs,
  // and count the cycles in a row in which it is passed over. Killed entries
  // take part, because they still request in the squash cycle and can be
  // selected there.
  logic [NUM_QPORTS-1:0][IQ_SIZE-1:0] oldest;
  logic [   IQ_SIZE-1:0]              passed;
  logic [           3:0]              passed_q[IQ_SIZE];

  always_comb begin
    for (int p = 0; p < NUM_QPORTS; p++) begin
      logic [IQ_SIZE-1:0] raw;
      logic [IQ_SIZE-1:0] raw_addr;
      for (int i = 0; i < IQ_SIZE; i++) begin
        raw[i] = (uop_q[i].port == qport(p)) && !fill_block[p] && (a_raw[i] || b_raw[i]);
      end
      raw_addr = (qport(p) == PORT_STORE) ? (raw & a_raw & is_store) : '0;
      for (int i = 0; i < IQ_SIZE; i++) begin
        oldest[p][i] = (raw_addr != '0) ? (raw_addr[i] && ((raw_addr & older[i]) == '0)) :
                                          (raw[i] && ((raw & older[i]) == '0));
      end
    end
    for (int i = 0; i < IQ_SIZE; i++) begin
      passed[i] = oldest[port_idx[i]][i] && !grant_a[i] && !grant_b[i];
    end
  end

  // A store or FP part does not count a cycle whose loans may have ranked the
  // load port first for a refused load, that is, one with fill-pending high
  // in any of the four cycles before the decision. The pause follows the
  // input, not keep_q, so a load port kept without a refusal is caught.
  logic [IQ_SIZE-1:0] kept_paused;
  logic [        4:0] fill_hist_q;
  logic               fill_recent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_hist_q <= '0;
    end else begin
      fill_hist_q <= {fill_hist_q[3:0], fill_pending_i};
    end
  end

  assign fill_recent = fill_hist_q[4:1] != '0;

  always_comb begin
    for (int i = 0; i < IQ_SIZE; i++) begin
      kept_paused[i] = fill_recent && !is_alu_port[i] && (uop_q[i].port != PORT_LOAD);
    end
  end

  `RKS_ASSERT_INV(a_kept_after_fill, !loan_kept_i || fill_recent)

  // A borrowing part also does not count a cycle whose loans left the first
  // port short, as for its ready-wait bound
  logic [IQ_SIZE-1:0] pass_paused;

  always_comb begin
    for (int i = 0; i < IQ_SIZE; i++) begin
      pass_paused[i] = kept_paused[i] || (loan_short_i && !is_alu_port[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '{default: '0};
    end else begin
      for (int i = 0; i < IQ_SIZE; i++) begin
        if (!passed[i]) begin
          passed_q[i] <= '0;
        end else if (!pass_paused[i] && (passed_q[i] != '1)) begin
          passed_q[i] <= passed_q[i] + 1'b1;
        end
      end
    end
  end

  // An ALU uop is passed over at most twice in a row for a lent port
  localparam int unsigned AluLendWaitMax = 2;

  for (genvar i = 0; i < IQ_SIZE; i++) begin : g_wait_assert
    `RKS_ASSERT_INV(a_read_port_wait_bounded,
                    !valid_q[i] || is_alu_port[i] || (32'(passed_q[i]) <= RR_REFUSE_MAX))
    `RKS_ASSERT_INV(a_alu_lend_wait_bounded,
                    !valid_q[i] || !is_alu_port[i] || (32'(passed_q[i]) <= AluLendWaitMax))
  end

  // Count the cycles in a row in which the oldest ready part A of a port is
  // not selected. Ready ignores the write slots, dividers, fill-pending, read
  // ports and restore hold; killed entries count as older ready parts. A
  // branch or jump held in its thread's restore cycle ends its count there. A
  // load skips the cycles in which it fits its loan and fill-pending refuses
  // it, and counts every other cycle. A borrowing part skips cycles whose
  // loans left the first port short, and a store or FP part those that kept
  // the load port first. Store parts keep the pass-over bound.
  localparam int unsigned ShortWaitMax = 4;
  localparam int unsigned MulWaitMax = 12;
  localparam int unsigned ShortRunMax = 5;

  logic        [IQ_SIZE-1:0] ready_oldest;
  logic        [IQ_SIZE-1:0] ready_waiting;
  logic        [IQ_SIZE-1:0] ready_paused;
  logic        [        6:0] ready_wait_q  [IQ_SIZE];
  int unsigned               ready_wait_max[IQ_SIZE];

  always_comb begin
    for (int i = 0; i < IQ_SIZE; i++) begin
      logic [IQ_SIZE-1:0] same_port;
      for (int j = 0; j < IQ_SIZE; j++) begin
        same_port[j] = uop_q[j].port == uop_q[i].port;
      end
      ready_oldest[i] = a_ready[i] && ((a_ready & same_port & older[i]) == '0);
      ready_waiting[i] = ready_oldest[i] && !kill[i] && !grant_a[i] && !is_store[i] && !br_held[i];
      ready_paused[i] = ready_waiting[i] && !is_alu_port[i] &&
                        (loan_short_i || kept_paused[i] ||
                         ((uop_q[i].port == PORT_LOAD) && fill_pending_i && fit_a[i]));
      unique case (uop_q[i].port)
        PORT_ALU0, PORT_ALU1: ready_wait_max[i] = AluLendWaitMax;
        PORT_ALU2: begin
          if (uop_q[i].uclass == UC_MUL) begin
            ready_wait_max[i] = MulWaitMax;
          end else if (uop_q[i].uclass == UC_DIV) begin
            // A divide can miss a lent port in its first ready cycle while a
            // younger divide that fits takes the divider, and then it waits
            // for the whole of that divide
            ready_wait_max[i] = DIV_LATENCY;
          end else begin
            ready_wait_max[i] = ShortWaitMax;
          end
        end
        PORT_FP1: begin
          if (uop_q[i].uclass == UC_FP_DIV) begin
            ready_wait_max[i] = FPDIV_LATENCY - 1 + RR_REFUSE_MAX;
          end else begin
            ready_wait_max[i] = 2 * RR_REFUSE_MAX;
          end
        end
        PORT_LOAD: ready_wait_max[i] = RR_REFUSE_MAX + 1;
        default: ready_wait_max[i] = RR_REFUSE_MAX;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_wait_q <= '{default: '0};
    end else begin
      for (int i = 0; i < IQ_SIZE; i++) begin
        if (!ready_waiting[i]) begin
          ready_wait_q[i] <= '0;
        end else if (!ready_paused[i] && (ready_wait_q[i] != '1)) begin
          ready_wait_q[i] <= ready_wait_q[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < IQ_SIZE; i++) begin : g_ready_wait_assert
    `RKS_ASSERT_INV(a_ready_wait_bounded,
                    !valid_q[i] || (32'(ready_wait_q[i]) <= ready_wait_max[i]))
  end

  // Count the cycles in a row with a single-cycle ALU2 uop waiting
  if (HasAlu2) begin : g_short_run
    logic [2:0] short_run_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        short_run_q <= '0;
      end else if (!short_wait_q) begin
        short_run_q <= '0;
      end else if (short_run_q != '1) begin
        short_run_q <= short_run_q + 1'b1;
      end
    end

    `RKS_ASSERT_INV(a_short_wait_bounded, 32'(short_run_q) <= ShortRunMax)
  end
`endif

  // Cover-property views
  always_comb begin
    shadow_vec_o = '0;
    for (int i = 0; i < IQ_SIZE; i++) begin
      replay_o[i] = valid_q[i] && !kill[i] &&
                    ((part_a_q[i] == PART_HELD) || grant_a[i]) &&
                    ((a_vec_raw[i] & ld_cancel_i) != '0);
      if (valid_q[i]) begin
        shadow_vec_o = shadow_vec_o | vec_q[i][0] | vec_q[i][1] | vec_q[i][2];
      end
    end
  end

`ifndef SYNTHESIS
  logic [IQ_SIZE-1:0] replayed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replayed_q <= '0;
    end else begin
      replayed_q <= (replayed_q | replay_o) & ~wr_any;
    end
  end

  assign replay_again_o = (replay_o & replayed_q) != '0;
`else
  assign replay_again_o = 1'b0;
`endif

  // ---------------------------------------------------------------------------
  // Replay rule
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [IQ_SIZE-1:0][NumSrc-1:0] replay_woken;
  logic [IQ_SIZE-1:0][NumSrc-1:0] replay_woken_q;
  logic [IQ_SIZE-1:0][NumSrc-1:0] replay_hit;
  logic [IQ_SIZE-1:0][NumSrc-1:0] replay_hit_q;
  logic [IQ_SIZE-1:0][NumSrc-1:0] replay_need_a;

  // Find the sources that a wakeup names and those that a cancel hits
  always_comb begin
    for (int i = 0; i < IQ_SIZE; i++) begin
      for (int s = 0; s < NumSrc; s++) begin
        replay_woken[i][s] = 1'b0;
        for (int w = 0; w < NUM_WAKE_IN; w++) begin
          if (wakeup_i[w].valid && src_valid[i][s] &&
              (wakeup_i[w].rclass == src_pr[i][s].rclass) &&
              (wakeup_i[w].preg == src_pr[i][s].preg)) begin
            replay_woken[i][s] = valid_q[i] && !kill[i] && !wr_any[i];
          end
        end
        replay_hit[i][s] = valid_q[i] && rdy_q[i][s] && ((vec_q[i][s] & ld_cancel_i) != '0);
      end
      replay_need_a[i] = is_store[i] ? NumSrc'(1) : '1;
    end
  end

  // Keep a cancelled source marked until a wakeup names it again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_woken_q <= '0;
      replay_hit_q   <= '0;
    end else begin
      replay_woken_q <= replay_woken;
      replay_hit_q   <= (replay_hit_q | replay_hit) & ~replay_woken;
      for (int i = 0; i < IQ_SIZE; i++) begin
        if (wr_any[i]) begin
          replay_hit_q[i] <= '0;
        end
      end
    end
  end

  for (genvar i = 0; i < IQ_SIZE; i++) begin : g_replay_assert
    // A part is dropped behind the select only for a bit of the cycle's cancel
    `RKS_ASSERT_INV(a_drop_cancelled,
                    !(grant_a[i] && drop_a[i]) || ((a_vec_raw[i] & ld_cancel_i) != '0))
    `RKS_ASSERT_INV(a_drop_data_cancelled,
                    !(grant_b[i] && drop_b[i]) || ((vec_q[i][1] & ld_cancel_i) != '0))

    // A held part returns to waiting only for a bit of the cycle's cancel
    `RKS_ASSERT_INV(a_replay_cancelled,
                    !(valid_q[i] && !wr_any[i] && (part_a_q[i] == PART_HELD) &&
                      (part_a_d[i] == PART_WAIT)) || ((a_vec_raw[i] & ld_cancel_i) != '0))

    // A source that a cancel hit is not selected before a wakeup names it
    `RKS_ASSERT_INV(a_replay_waits_wake,
                    !(grant_a[i] && !kill[i]) || ((replay_hit_q[i] & replay_need_a[i]) == '0))
    `RKS_ASSERT_INV(a_replay_data_waits_wake, !(grant_b[i] && !kill[i]) || !replay_hit_q[i][1])

    // A source named by a wakeup is ready in the next cycle
    `RKS_ASSERT_INV(a_wake_sets_ready, (replay_woken_q[i] & ~rdy_q[i]) == '0)
  end
`endif

endmodule
