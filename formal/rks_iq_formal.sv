// Issue queue wait-bound harness

`include "rks_defines.svh"

module rks_iq_formal
  import rks_pkg::*;
#(
    // ALU ports whose busy read ports may be lent: 2 (ALU0 and ALU1) under
    // the shared-port rule, 3 on revisions where ALU2 can be the victim
    parameter int unsigned LEND_VICTIMS = 2,
    // Leave out squashes, load speculation, late wakeups and fill pending,
    // for short counterexamples
    parameter bit QUIET = 1'b0
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input rn_uop_t      [ RENAME_WIDTH-1:0]      ds_uop_i,
    input src_rdy_t     [ RENAME_WIDTH-1:0][2:0] ds_rdy_i,
    input squash_t                               squash_i,
    input robid_t       [  NUM_THREADS-1:0]      rob_head_i,
    input fp_csr_t      [  NUM_THREADS-1:0]      fp_csr_i,
    input wakeup_t      [NUM_LATE_WAKE-1:0]      late_wakeup_i,
    input shadow_free_t                          shadow_free_i,
    input ldvec_t                                ld_clear_i,
    input ldvec_t                                ld_cancel_i,
    input logic                                  fill_pending_i,
    // Choice of the tracked uop
    input logic                                  track_i,
    input logic         [              1:0]      track_slot_i
);

  localparam int unsigned CountW = 6;
  localparam int unsigned WaitW = 8;
  localparam int unsigned Alu2Horizon = DIV_LATENCY + 2;

  issue_t        [NUM_PORTS-1:0]                                iss;
  wakeup_t       [ NUM_WAKE-1:0]                                wakeup;
  shadow_alloc_t                                                shadow_alloc;
  logic          [   NUM_IQ-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_release;

  rks_iq u_iq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ds_uop_i      (ds_uop_i),
      .ds_rdy_i      (ds_rdy_i),
      .squash_i      (squash_i),
      .rob_head_i    (rob_head_i),
      .iss_o         (iss),
      .fp_csr_i      (fp_csr_i),
      .wakeup_o      (wakeup),
      .late_wakeup_i (late_wakeup_i),
      .shadow_free_i (shadow_free_i),
      .shadow_alloc_o(shadow_alloc),
      .ld_clear_i    (ld_clear_i),
      .ld_cancel_i   (ld_cancel_i),
      .fill_pending_i(fill_pending_i),
      .iq_release_o  (iq_release)
  );

  function automatic iq_e queue_of(port_e port);
    unique case (port)
      PORT_ALU0, PORT_ALU1:  return IQ_INT0;
      PORT_ALU2:             return IQ_INT1;
      PORT_LOAD, PORT_STORE: return IQ_MEM;
      default:               return IQ_FP;
    endcase
  endfunction

  // Hold reset for the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Queue room and shadow slots, as admission and rks_replay keep them
  // ---------------------------------------------------------------------------
  logic   [NUM_IQ-1:0][IQ_CNT_W:0] occ_q = '0;
  logic   [NUM_IQ-1:0][IQ_CNT_W:0] reserve;
  logic   [NUM_IQ-1:0][IQ_CNT_W:0] released;
  logic                            release_ok;
  ldvec_t                          busy_q = '0;

  // Count what DS reserves and what the queues release, dropped uops included
  always_comb begin
    reserve  = '0;
    released = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (ds_uop_i[k].valid && (ds_uop_i[k].uclass != UC_NOP) && (int'(queue_of(
              ds_uop_i[k].port
          )) < NUM_IQ)) begin
        reserve[queue_of(ds_uop_i[k].port)] = reserve[queue_of(ds_uop_i[k].port)] + 1'b1;
      end
    end
    for (int q = 0; q < NUM_IQ; q++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        released[q] = released[q] + iq_release[q][t];
      end
    end
    release_ok = 1'b1;
    for (int q = 0; q < NUM_IQ; q++) begin
      release_ok = release_ok && (released[q] <= occ_q[q]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NUM_IQ; q++) begin
      occ_q[q] <= occ_q[q] + reserve[q] - released[q];
    end
    busy_q <= (busy_q | (shadow_alloc.valid ? ldvec_t'(1) << shadow_alloc.slot : '0)) &
        ~(ld_clear_i | ld_cancel_i);
  end

  // ---------------------------------------------------------------------------
  // Tracked uop
  // ---------------------------------------------------------------------------
  // One uop written at DS with every source ready and no load dependency.
  // Its waits are counted only once every entry that was in its queue at its
  // DS cycle has left, so that it is its port's oldest part from then on.
  logic chosen_q = 1'b0;
  logic pend_q = 1'b0;
  tid_t t_tid_q;
  robid_t t_robid_q;
  port_e t_port_q;
  uop_class_e t_class_q;
  logic t_alu_q;
  logic choose;
  logic seen;
  logic live;
  logic gate;
  logic req_q = 1'b0;
  logic live_q = 1'b0;
  logic held_one_q = 1'b0;
  logic held_two_q = 1'b0;
  logic pass;
  logic no_req;

  function automatic logic eligible(int k);
    logic ok;
    ok = ds_uop_i[k].valid && !ds_uop_i[k].exc_valid && !ds_uop_i[k].serialize &&
        !squash_hit(squash_i, ds_uop_i[k].tid, ds_uop_i[k].robid);
    unique case (ds_uop_i[k].uclass)
      UC_ALU:   ok = ok && (ds_uop_i[k].port inside {PORT_ALU0, PORT_ALU1, PORT_ALU2});
      UC_MUL:   ok = ok && (ds_uop_i[k].port == PORT_ALU2);
      UC_DIV:   ok = ok && (ds_uop_i[k].port == PORT_ALU2);
      UC_LOAD:  ok = ok && (ds_uop_i[k].port == PORT_LOAD) && !ds_uop_i[k].sq_any;
      UC_STORE: ok = ok && (ds_uop_i[k].port == PORT_STORE);
      default:  ok = 1'b0;
    endcase
    for (int j = 0; j < k; j++) begin
      if (ds_uop_i[j].valid && (ds_uop_i[j].uclass != UC_NOP) && (queue_of(
              ds_uop_i[j].port
          ) == queue_of(
              ds_uop_i[k].port
          ))) begin
        ok = 1'b0;
      end
    end
    ok = ok && (!ds_uop_i[k].psrc1.valid || (ds_rdy_i[k][0].ready && ds_rdy_i[k][0].ldvec == '0));
    ok = ok && (!ds_uop_i[k].psrc2.valid || (ds_rdy_i[k][1].ready && ds_rdy_i[k][1].ldvec == '0));
    ok = ok && (!ds_uop_i[k].psrc3.valid || (ds_rdy_i[k][2].ready && ds_rdy_i[k][2].ldvec == '0));
    ok = ok && (ds_uop_i[k].src_in_group == '0);
    return ok;
  endfunction

  assign choose = started_q && !chosen_q && track_i && eligible(int'(track_slot_i));

  // The select of the previous cycle shows in the issue register
  assign seen = pend_q && iss[t_port_q].valid && (iss[t_port_q].tid == t_tid_q) &&
      (iss[t_port_q].robid == t_robid_q) &&
      ((t_port_q != PORT_STORE) || !iss[t_port_q].store_data);
  assign live = pend_q && !seen;

  // Requests apart from the read-port gate
  always_comb begin
    unique case (t_port_q)
      PORT_ALU2: gate = t_alu_q && u_iq.alu2_free[0];
      PORT_LOAD: gate = !fill_pending_i;
      default:   gate = 1'b1;
    endcase
  end

  logic [IQ_SIZE-1:0] queue_valid    [NUM_IQ];
  logic [IQ_SIZE-1:0] older_q = '0;
  logic [IQ_SIZE-1:0] t_queue_valid;
  logic               alone;
  logic               alone_q = 1'b0;

  assign queue_valid[IQ_INT0] = u_iq.u_int0.valid_q;
  assign queue_valid[IQ_INT1] = u_iq.u_int1.valid_q;
  assign queue_valid[IQ_MEM]  = u_iq.u_mem.valid_q;
  assign t_queue_valid        = queue_valid[queue_of(t_port_q)];
  assign alone                = (older_q & t_queue_valid) == '0;

  // A cycle in which an older entry is still queued is not counted
  assign pass                 = req_q && !seen && alone_q;
  assign no_req               = live_q && !req_q;

  always_ff @(posedge clk_i) begin
    if (choose) begin
      chosen_q  <= 1'b1;
      pend_q    <= 1'b1;
      t_tid_q   <= ds_uop_i[track_slot_i].tid;
      t_robid_q <= ds_uop_i[track_slot_i].robid;
      t_port_q  <= ds_uop_i[track_slot_i].port;
      t_class_q <= ds_uop_i[track_slot_i].uclass;
      t_alu_q   <= ds_uop_i[track_slot_i].uclass == UC_ALU;
    end else if (seen) begin
      pend_q <= 1'b0;
    end
    if (choose) begin
      older_q <= queue_valid[queue_of(ds_uop_i[track_slot_i].port)];
    end else begin
      older_q <= older_q & t_queue_valid;
    end
    req_q      <= live && gate;
    live_q     <= live;
    alone_q    <= alone;
    held_one_q <= &u_iq.u_read.hold_q[LEND_VICTIMS-1:0];
    held_two_q <= held_one_q;
  end

  // ---------------------------------------------------------------------------
  // Pass-over counts
  // ---------------------------------------------------------------------------
  logic [CountW-1:0] alu_total_q = '0;
  logic [CountW-1:0] alu_run_q = '0;
  logic [CountW-1:0] mem_run_q = '0;
  logic [ WaitW-1:0] ready_wait_q = '0;
  logic [ WaitW-1:0] wait_bound;
  logic              t_mem;

  assign t_mem = (t_port_q == PORT_LOAD) || (t_port_q == PORT_STORE);

  // Ready-wait bounds of the formal build; store parts have only the
  // pass-over bound
  always_comb begin
    unique case (t_class_q)
      UC_ALU:  wait_bound = (t_port_q == PORT_ALU2) ? WaitW'(4) : WaitW'(2);
      UC_MUL:  wait_bound = WaitW'(12);
      UC_DIV:  wait_bound = WaitW'(DIV_LATENCY);
      UC_LOAD: wait_bound = WaitW'(RR_REFUSE_MAX);
      default: wait_bound = '1;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (pass && t_alu_q && (alu_total_q != '1)) begin
      alu_total_q <= alu_total_q + 1'b1;
    end
    if (pass && t_alu_q && (alu_run_q != '1)) begin
      alu_run_q <= alu_run_q + 1'b1;
    end else if (no_req) begin
      alu_run_q <= '0;
    end

    // Decisions made while every port that may lend busy ports was held
    // are left out
    if (pass && t_mem && !held_two_q && (mem_run_q != '1)) begin
      mem_run_q <= mem_run_q + 1'b1;
    end else if (no_req) begin
      mem_run_q <= '0;
    end

    // Cycles in a row in which the part is ready and not selected. A load
    // counts only cycles with fill_pending_i low, and the held decisions are
    // left out for it as above.
    if (live_q && !seen && alone_q) begin
      if ((t_port_q == PORT_LOAD) && !req_q) begin
        ready_wait_q <= '0;
      end else if (((t_port_q != PORT_LOAD) || !held_two_q) && (ready_wait_q != '1)) begin
        ready_wait_q <= ready_wait_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ALU2 write slots and divider, from the issue register
  // ---------------------------------------------------------------------------
  // A uop in the issue register was selected in the cycle before, so its
  // result reaches the WB flop 2 (single-cycle), 4 (multiply) or
  // DIV_LATENCY + 1 (divide) cycles from now
  logic [Alu2Horizon:0] wb_due_q = '0;
  logic [Alu2Horizon:0] wb_claim;
  logic [          7:0] div_gap_q = '1;
  logic                 fill_q = 1'b0;
  logic                 alu2_issue;
  logic                 div_issue;

  assign alu2_issue = iss[PORT_ALU2].valid;
  assign div_issue  = alu2_issue && (iss[PORT_ALU2].uclass == UC_DIV);

  always_comb begin
    wb_claim = '0;
    if (alu2_issue) begin
      unique case (iss[PORT_ALU2].uclass)
        UC_MUL:  wb_claim[4] = 1'b1;
        UC_DIV:  wb_claim[DIV_LATENCY+1] = 1'b1;
        default: wb_claim[2] = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    wb_due_q <= (wb_due_q | wb_claim) >> 1;
    if (div_issue) begin
      div_gap_q <= 8'd1;
    end else if (div_gap_q != '1) begin
      div_gap_q <= div_gap_q + 1'b1;
    end
    fill_q <= fill_pending_i;
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  always_comb begin
    assume (rst_ni == started_q);

    // DS writes one group of one thread, from slot 0, with integer registers
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (ds_uop_i[k].valid) begin
        assume (ds_uop_i[k].tid == ds_uop_i[0].tid);
        if (k > 0) begin
          assume (ds_uop_i[k-1].valid);
        end
        assume (ds_uop_i[k].uclass inside {UC_ALU, UC_BRANCH, UC_JAL, UC_JALR, UC_MUL, UC_DIV,
                                           UC_LOAD, UC_STORE, UC_AMO, UC_CSR, UC_SYSTEM,
                                           UC_NOP});
        unique case (ds_uop_i[k].uclass)
          UC_ALU: assume (ds_uop_i[k].port inside {PORT_ALU0, PORT_ALU1, PORT_ALU2});
          UC_BRANCH, UC_JAL, UC_JALR, UC_CSR, UC_SYSTEM: assume (ds_uop_i[k].port == PORT_ALU0);
          UC_MUL, UC_DIV: assume (ds_uop_i[k].port == PORT_ALU2);
          UC_LOAD, UC_AMO: assume (ds_uop_i[k].port == PORT_LOAD);
          UC_STORE: assume (ds_uop_i[k].port == PORT_STORE);
          default: ;
        endcase
        assume (ds_uop_i[k].serialize == (ds_uop_i[k].uclass inside {UC_CSR, UC_SYSTEM, UC_AMO}));
        assume (ds_uop_i[k].psrc1.rclass == RC_INT);
        assume (ds_uop_i[k].psrc2.rclass == RC_INT);
        assume (ds_uop_i[k].psrc3.rclass == RC_INT);
        assume (ds_uop_i[k].pdst.rclass == RC_INT);
        if (k == 0) begin
          assume (ds_uop_i[k].src_in_group == '0);
        end
        for (int s = 0; s < 3; s++) begin
          assume ((ds_rdy_i[k][s].ldvec & ~busy_q) == '0);
        end
      end
    end

    // Admission reserved room for every uop with a queue
    for (int q = 0; q < NUM_IQ; q++) begin
      assume (occ_q[q] + reserve[q] <= (IQ_CNT_W + 1)'(IQ_SIZE));
    end

    if (QUIET) begin
      assume (!squash_i.valid);
      assume (ld_clear_i == '0);
      assume (ld_cancel_i == '0);
      assume (!shadow_free_i.valid);
      assume (!fill_pending_i);
      for (int w = 0; w < NUM_LATE_WAKE; w++) begin
        assume (!late_wakeup_i[w].valid);
      end
    end

    // Fills and other late wakeups are not speculative
    for (int w = 0; w < NUM_LATE_WAKE; w++) begin
      assume (late_wakeup_i[w].ldvec == '0);
    end

    // rks_replay offers a free slot and resolves only busy slots, once
    if (shadow_free_i.valid) begin
      assume (!busy_q[shadow_free_i.slot]);
    end
    assume ((ld_clear_i & ~busy_q) == '0);
    assume ((ld_cancel_i & ~busy_q) == '0);
    assume ((ld_clear_i & ld_cancel_i) == '0);

    // The tracked uop is never squashed and shares its identity with no
    // other uop of its port while it waits
    if (pend_q) begin
      assume (!squash_hit(squash_i, t_tid_q, t_robid_q));
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        assume (!ds_uop_i[k].valid || (ds_uop_i[k].port != t_port_q) ||
                (ds_uop_i[k].tid != t_tid_q) || (ds_uop_i[k].robid != t_robid_q));
      end
    end
    if (choose) begin
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        if (k != int'(track_slot_i)) begin
          assume (!ds_uop_i[k].valid || (ds_uop_i[k].port != ds_uop_i[track_slot_i].port) ||
                  (ds_uop_i[k].robid != ds_uop_i[track_slot_i].robid));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started_q) begin
      // An ALU uop is passed over for a lent read port at most two cycles in
      // a row, and an ALU2 uop at most once
      a_alu_lend_run : assert (alu_run_q <= CountW'(2));
      a_alu2_lend_once : assert ((t_port_q != PORT_ALU2) || (alu_total_q <= CountW'(1)));

      // A load or store address part is passed over at most RR_REFUSE_MAX
      // cycles in a row, apart from held decisions
      a_mem_wait_run : assert (mem_run_q <= CountW'(RR_REFUSE_MAX));

      // A ready part with no older ready part of its port is selected within
      // the bound of its kind
      a_ready_wait_alu :
      assert (!t_alu_q || (t_port_q == PORT_ALU2) || (ready_wait_q <= wait_bound));
      a_ready_wait_short :
      assert (!t_alu_q || (t_port_q != PORT_ALU2) || (ready_wait_q <= wait_bound));
      a_ready_wait_mul : assert ((t_class_q != UC_MUL) || (ready_wait_q <= wait_bound));
      a_ready_wait_div : assert ((t_class_q != UC_DIV) || (ready_wait_q <= wait_bound));
      a_ready_wait_load : assert ((t_class_q != UC_LOAD) || (ready_wait_q <= wait_bound));

      // ALU2 writes one result a cycle, and one divide is in flight
      a_alu2_one_write : assert ((wb_due_q & wb_claim) == '0);
      a_div_gap : assert (!div_issue || (div_gap_q >= 8'(DIV_LATENCY)));

      // No load is selected in a cycle with a fill pending
      a_fill_gap : assert (!fill_q || !iss[PORT_LOAD].valid);

      // A queue releases no more entries than DS reserved in it
      a_release_reserved : assert (release_ok);
    end
  end

  // Show that each wait is reachable
  always_comb begin
    if (started_q) begin
      cover (seen && t_alu_q && (t_port_q != PORT_ALU2) && (alu_run_q == CountW'(2)));
      cover (seen && t_mem && (mem_run_q == CountW'(RR_REFUSE_MAX)));
      cover (seen && (t_port_q == PORT_LOAD));
      cover (seen && (t_port_q == PORT_STORE));
      cover (seen && t_alu_q && (t_port_q == PORT_ALU2) && (ready_wait_q >= WaitW'(2)));
      cover (seen && (t_class_q == UC_MUL) && (ready_wait_q >= WaitW'(3)));
      cover (fill_q && live && (t_port_q == PORT_LOAD));
    end
  end

endmodule
