// Rakvere-SMT back end top level

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_top
  import rks_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Decode queue
    input  logic     [RENAME_WIDTH-1:0]               dec_valid_i,
    input  dec_uop_t [RENAME_WIDTH-1:0]               dec_uop_i,
    output logic     [ NUM_THREADS-1:0][RB_CNT_W-1:0] dec_credit_o,

    // Front-end redirect
    output redirect_t [NUM_THREADS-1:0] redirect_o,

    // Load-store unit
    output lsu_squash_t                        lsu_squash_o,
    output logic                               ld_valid_o,
    output load_req_t                          ld_req_o,
    input  logic                               ld_rsp_valid_i,
    input  load_rsp_t                          ld_rsp_i,
    input  logic                               ld_fill_pending_i,
    input  logic                               ld_viol_valid_i,
    input  load_viol_t                         ld_viol_i,
    output logic                               st_valid_o,
    output store_req_t                         st_req_o,
    input  logic                               st_rsp_valid_i,
    input  store_rsp_t                         st_rsp_i,
    output logic        [NUM_THREADS-1:0][2:0] st_release_o,
    input  logic        [NUM_THREADS-1:0]      st_release_ready_i,
    input  logic        [NUM_THREADS-1:0]      st_drain_i,

`ifdef RKS_FP
    // FP pipes
    output logic    [1:0] fp_valid_o,
    output fp_req_t [1:0] fp_req_o,
    input  logic    [1:0] fp_rsp_valid_i,
    input  fp_rsp_t [1:0] fp_rsp_i,
`endif

    // Interrupt lines: bit 2 external, bit 1 software, bit 0 timer
    input logic [NUM_THREADS-1:0][2:0] irq_i,

    // APB4 completer
    input  logic [11:0] paddr_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // Traces
    output logic          [COMMIT_WIDTH-1:0] cmt_valid_o,
    output commit_trace_t [COMMIT_WIDTH-1:0] cmt_o,
    output wb_t           [NUM_WB_TRACE-1:0] wb_trace_o,
    output rn1_sum_t                         rename_trace_o
);

  // ---------------------------------------------------------------------------
  // Nets between units
  // ---------------------------------------------------------------------------
  cfg_t                                                              cfg;
  tmask_t                                                            active;
  logic                                                              drain;
  part_t         [  NUM_THREADS-1:0]                                 part;

  rb_need_t      [  NUM_THREADS-1:0][RENAME_WIDTH-1:0]               rb_need;
  pick_t                                                             pick;
  tmask_t                                                            pick_thread;
  tmask_t                                                            elig;
  logic          [  NUM_THREADS-1:0][    ICOUNT_W-1:0]               icount;
  tid_t          [  NUM_THREADS-1:0]                                 prio;
  tmask_t                                                            resolving;
  tmask_t                                                            susp;

  preg_t         [ RENAME_WIDTH-1:0]                                 fl_int_head;
  preg_t         [ RENAME_WIDTH-1:0]                                 fl_fp_head;
  logic          [    GRP_CNT_W-1:0]                                 fl_int_pop;
  logic          [    GRP_CNT_W-1:0]                                 fl_fp_pop;
  logic          [  NUM_THREADS-1:0][   GRP_CNT_W-1:0]               int_limit;
  logic          [  NUM_THREADS-1:0][   GRP_CNT_W-1:0]               fp_limit;
  logic          [  NUM_THREADS-1:0][   GRP_CNT_W-1:0]               int_limit_unpromised;
  logic          [  NUM_THREADS-1:0][   GRP_CNT_W-1:0]               fp_limit_unpromised;
  preg_alloc_t   [ RENAME_WIDTH-1:0]                                 rn1_alloc;
  rn1_sum_t                                                          rn1_sum;
  rn_uop_t       [ RENAME_WIDTH-1:0]                                 ds_uop;
  logic          [   PREG_CNT_W-1:0]                                 int_free_count;
  logic          [   PREG_CNT_W-1:0]                                 fp_free_count;
  logic          [  NUM_THREADS-1:0][  PREG_CNT_W-1:0]               int_occ;
  logic          [  NUM_THREADS-1:0][  PREG_CNT_W-1:0]               fp_occ;

  tmask_t                                                            ckpt_avail;
  ckpt_id_t                                                          ckpt_next_id;
  ckpt_take_t                                                        ckpt_take;
  restore_t                                                          restore;
  tmask_t                                                            restore_mask;

  lq_idx_t       [  NUM_THREADS-1:0]                                 lq_tail;
  sq_idx_t       [  NUM_THREADS-1:0]                                 sq_tail;
  tmask_t                                                            sq_any;

  robid_t        [  NUM_THREADS-1:0]                                 rob_tail;
  robid_t        [  NUM_THREADS-1:0]                                 rob_head;
  logic          [  NUM_THREADS-1:0][   ROB_CNT_W-1:0]               rob_release;
  tmask_t                                                            walk_busy;
  squash_t                                                           squash;
  tmask_t                                                            squash_thread;
  commit_t       [ COMMIT_WIDTH-1:0]                                 commit;
  walk_t         [   WALK_WIDTH-1:0]                                 walk;
  map_copy_t                                                         map_copy;
  logic          [  NUM_THREADS-1:0][             2:0]               st_release;

  logic          [       NUM_IQ-1:0][ NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_release;
  src_rdy_t      [ RENAME_WIDTH-1:0][             2:0]               ds_rdy;
  issue_t        [    NUM_PORTS-1:0]                                 iss;
  fp_csr_t       [  NUM_THREADS-1:0]                                 fp_csr;
  wakeup_t       [     NUM_WAKE-1:0]                                 wakeup;
  wakeup_t       [NUM_LATE_WAKE-1:0]                                 late_wakeup;
  shadow_alloc_t                                                     shadow_alloc;
  shadow_free_t                                                      shadow_free;
  ldvec_t                                                            ld_clear;
  ldvec_t                                                            ld_cancel;

  issue_t        [      NUM_ALU-1:0]                                 ex_uop;
  operands_t     [      NUM_ALU-1:0]                                 ex_opnd;
  wb_t           [      NUM_ALU-1:0]                                 exu_wb;
  complete_t     [    NUM_PORTS-1:0]                                 complete;
  refetch_t                                                          refetch;
  br_res_t                                                           br_res;
  br_res_t                                                           br_ex;
  csr_req_t                                                          csr_req;
  csr_rsp_t                                                          csr_rsp;

  logic          [  NUM_THREADS-1:0][       ACC_W-1:0]               acc_last;
  logic          [  NUM_THREADS-1:0][            31:0]               susp_count;
  logic                                                              susp_valid;
  tid_t                                                              susp_tid;

  // ---------------------------------------------------------------------------
  // Rename
  // ---------------------------------------------------------------------------
  rks_rename u_rename (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dec_valid_i   (dec_valid_i),
      .dec_uop_i     (dec_uop_i),
      .dec_credit_o  (dec_credit_o),
      .rb_need_o     (rb_need),
      .pick_i        (pick),
      .pick_thread_i (pick_thread),
      .fl_int_head_i (fl_int_head),
      .fl_fp_head_i  (fl_fp_head),
      .fl_int_pop_o  (fl_int_pop),
      .fl_fp_pop_o   (fl_fp_pop),
      .alloc_o       (rn1_alloc),
      .rob_tail_i    (rob_tail),
      .part_i        (part),
      .lq_tail_i     (lq_tail),
      .sq_tail_i     (sq_tail),
      .sq_any_i      (sq_any),
      .ckpt_avail_i  (ckpt_avail),
      .ckpt_next_id_i(ckpt_next_id),
      .ckpt_take_o   (ckpt_take),
      .rn1_sum_o     (rn1_sum),
      .ds_uop_o      (ds_uop),
      .squash_i      (squash),
      .restore_i     (restore),
      .walk_i        (walk),
      .map_copy_i    (map_copy)
  );

  rks_free u_free (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .active_i              (active),
      .pick_i                (pick),
      .int_pop_i             (fl_int_pop),
      .fp_pop_i              (fl_fp_pop),
      .alloc_i               (rn1_alloc),
      .rn1_tid_i             (rn1_sum.tid),
      .squash_i              (squash),
      .int_head_o            (fl_int_head),
      .fp_head_o             (fl_fp_head),
      .int_limit_o           (int_limit),
      .fp_limit_o            (fp_limit),
      .int_limit_unpromised_o(int_limit_unpromised),
      .fp_limit_unpromised_o (fp_limit_unpromised),
      .commit_i              (commit),
      .walk_i                (walk),
      .restore_i             (restore),
      .int_free_o            (int_free_count),
      .fp_free_o             (fp_free_count),
      .int_occ_o             (int_occ),
      .fp_occ_o              (fp_occ)
  );

  rks_ckpt u_ckpt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .avail_o       (ckpt_avail),
      .next_id_o     (ckpt_next_id),
      .take_i        (ckpt_take),
      .alloc_i       (rn1_alloc),
      .br_ex_i       (br_ex),
      .br_res_i      (br_res),
      .squash_i      (squash),
      .walk_i        (walk),
      .restore_o     (restore),
      .restore_mask_o(restore_mask)
  );

  // ---------------------------------------------------------------------------
  // Admission, thread select and policy
  // ---------------------------------------------------------------------------
  rks_disp u_disp (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg),
      .active_i              (active),
      .drain_i               (drain),
      .rb_need_i             (rb_need),
      .int_limit_i           (int_limit),
      .fp_limit_i            (fp_limit),
      .int_limit_unpromised_i(int_limit_unpromised),
      .fp_limit_unpromised_i (fp_limit_unpromised),
      .int_free_i            (int_free_count),
      .int_occ_i             (int_occ),
      .prio_i                (prio),
      .resolving_i           (resolving),
      .susp_i                (susp),
      .iq_release_i          (iq_release),
      .rob_release_i         (rob_release),
      .walk_busy_i           (walk_busy),
      .commit_i              (commit),
      .st_release_i          (st_release),
      .st_drain_i            (st_drain_i),
      .squash_i              (squash),
      .squash_thread_i       (squash_thread),
      .restore_i             (restore),
      .br_res_i              (br_res),
      .rn1_sum_i             (rn1_sum),
      .pick_o                (pick),
      .pick_thread_o         (pick_thread),
      .elig_o                (elig),
      .icount_o              (icount),
      .lq_tail_o             (lq_tail),
      .sq_tail_o             (sq_tail),
      .sq_any_o              (sq_any),
      .lsu_squash_o          (lsu_squash_o)
  );

  rks_alloc u_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg),
      .active_i    (active),
      .int_occ_i   (int_occ),
      .icount_i    (icount),
      .elig_i      (elig),
      .pick_i      (pick),
      .alu0_rr_i   (iss[PORT_ALU0]),
      .br_res_i    (br_res),
      .prio_o      (prio),
      .resolving_o (resolving),
      .susp_o      (susp),
      .acc_last_o  (acc_last),
      .susp_count_o(susp_count),
      .susp_valid_o(susp_valid),
      .susp_tid_o  (susp_tid)
  );

  // ---------------------------------------------------------------------------
  // Schedule, register read and execute
  // ---------------------------------------------------------------------------
  rks_iq u_iq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ds_uop_i      (ds_uop),
      .ds_rdy_i      (ds_rdy),
      .squash_i      (squash),
      .rob_head_i    (rob_head),
      .iss_o         (iss),
      .fp_csr_i      (fp_csr),
      .wakeup_o      (wakeup),
      .late_wakeup_i (late_wakeup),
      .shadow_free_i (shadow_free),
      .shadow_alloc_o(shadow_alloc),
      .ld_clear_i    (ld_clear),
      .ld_cancel_i   (ld_cancel),
      .fill_pending_i(ld_fill_pending_i),
      .restore_mask_i(restore_mask),
      .iq_release_o  (iq_release)
  );

  rks_replay u_replay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .squash_i      (squash),
      .shadow_alloc_i(shadow_alloc),
      .shadow_free_o (shadow_free),
      .ld_rsp_valid_i(ld_rsp_valid_i),
      .ld_rsp_i      (ld_rsp_i),
      .ld_clear_o    (ld_clear),
      .ld_cancel_o   (ld_cancel)
  );

  rks_prf u_prf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .squash_i       (squash),
      .ds_uop_i       (ds_uop),
      .ds_rdy_o       (ds_rdy),
      .wakeup_i       (wakeup),
      .late_wakeup_o  (late_wakeup),
      .ld_clear_i     (ld_clear),
      .ld_cancel_i    (ld_cancel),
      .iss_i          (iss),
      .ex_uop_o       (ex_uop),
      .ex_opnd_o      (ex_opnd),
      .exu_wb_i       (exu_wb),
      .ld_valid_o     (ld_valid_o),
      .ld_req_o       (ld_req_o),
      .ld_rsp_valid_i (ld_rsp_valid_i),
      .ld_rsp_i       (ld_rsp_i),
      .ld_viol_valid_i(ld_viol_valid_i),
      .ld_viol_i      (ld_viol_i),
      .st_valid_o     (st_valid_o),
      .st_req_o       (st_req_o),
      .st_rsp_valid_i (st_rsp_valid_i),
      .st_rsp_i       (st_rsp_i),
`ifdef RKS_FP
      .fp_csr_i       (fp_csr),
      .fp_valid_o     (fp_valid_o),
      .fp_req_o       (fp_req_o),
      .fp_rsp_valid_i (fp_rsp_valid_i),
      .fp_rsp_i       (fp_rsp_i),
`endif
      .complete_o     (complete[NUM_PORTS-1:NUM_ALU]),
      .refetch_o      (refetch),
      .wb_trace_o     (wb_trace_o)
  );

  rks_exu u_exu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .squash_i   (squash),
      .ld_cancel_i(ld_cancel),
      .rr_uop_i   (iss[PORT_ALU0]),
      .ex_uop_i   (ex_uop),
      .ex_opnd_i  (ex_opnd),
      .wb_o       (exu_wb),
      .complete_o (complete[NUM_ALU-1:0]),
      .br_ex_o    (br_ex),
      .br_res_o   (br_res),
      .csr_req_o  (csr_req),
      .csr_rsp_i  (csr_rsp)
  );

  // ---------------------------------------------------------------------------
  // Commit and recovery
  // ---------------------------------------------------------------------------
  rks_rob u_rob (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .rn1_sum_i         (rn1_sum),
      .ds_uop_i          (ds_uop),
      .complete_i        (complete),
      .refetch_i         (refetch),
      .br_ex_i           (br_ex),
      .tail_o            (rob_tail),
      .head_o            (rob_head),
      .part_o            (part),
      .active_o          (active),
      .drain_o           (drain),
      .release_o         (rob_release),
      .squash_o          (squash),
      .squash_thread_o   (squash_thread),
      .redirect_o        (redirect_o),
      .commit_o          (commit),
      .walk_o            (walk),
      .walk_busy_o       (walk_busy),
      .map_copy_o        (map_copy),
      .st_release_o      (st_release),
      .st_release_ready_i(st_release_ready_i),
      .st_drain_i        (st_drain_i),
      .irq_i             (irq_i),
      .csr_req_i         (csr_req),
      .csr_rsp_o         (csr_rsp),
      .fp_csr_o          (fp_csr),
      .cmt_valid_o       (cmt_valid_o),
      .cmt_o             (cmt_o)
  );

  assign st_release_o = st_release;

  // Rename trace from the DS stage register: the group renamed in the previous cycle
  always_comb begin
    rename_trace_o = '0;
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      if (ds_uop[slot].valid) begin
        rename_trace_o.valid = 1'b1;
        rename_trace_o.tid   = ds_uop[slot].tid;
        rename_trace_o.count = rename_trace_o.count + 1'b1;
        if (ds_uop[slot].uclass inside {UC_LOAD, UC_AMO}) begin
          rename_trace_o.loads = rename_trace_o.loads + 1'b1;
        end
        if (ds_uop[slot].uclass == UC_STORE) begin
          rename_trace_o.stores = rename_trace_o.stores + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register bank
  // ---------------------------------------------------------------------------
  rks_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .paddr_i     (paddr_i),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .pprot_i     (pprot_i),
      .prdata_o    (prdata_o),
      .pready_o    (pready_o),
      .pslverr_o   (pslverr_o),
      .cfg_o       (cfg),
      .active_i    (active),
      .drain_i     (drain),
      .susp_valid_i(susp_valid),
      .susp_tid_i  (susp_tid),
      .int_occ_i   (int_occ),
      .fp_occ_i    (fp_occ),
      .acc_last_i  (acc_last),
      .susp_count_i(susp_count),
      .commit_i    (commit),
      .int_free_i  (int_free_count),
      .fp_free_i   (fp_free_count)
  );

  // ---------------------------------------------------------------------------
  // Corner cases
  // ---------------------------------------------------------------------------
  // A redirect shows a resolution of the previous cycle, and a new suspension shows a
  // decision of the previous cycle, so both in one cycle means they met in one cycle
  `RKS_COVER(
      c_corner_suspend_mispredict, susp_valid && !($past(susp_valid) && ($past(susp_tid)
      == susp_tid)) && redirect_o[susp_tid].valid && (redirect_o[susp_tid].cause == RDR_MISPREDICT))

  // A trap redirect comes in the cycle after the choice at the ROB head. With every
  // interrupt line low in the cycle before the choice, the trap is an exception.
  `RKS_COVER(
      c_corner_exception_no_ckpt,
      squash.valid && redirect_o[squash.tid].valid && (redirect_o[squash.tid].cause == RDR_TRAP) && (($past
      (ckpt_avail) & (tmask_t'(1) << squash.tid)) == '0) && ($past(irq_i, 2) == '0))

endmodule
