// Wait-count cases on a lone INT0 queue

`include "rks_defines.svh"

module tb_rks_iq_wait
  import rks_pkg::*;
(
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned NumWakeIn = NUM_WAKE + NUM_LATE_WAKE;
  localparam int Part = ROB_SIZE / NUM_THREADS;

  // The queue's clock stops after the cases, so that it costs nothing later
  logic                                         running;
  logic                                         queue_clk;
  logic                                         rst_n;

  logic     [RENAME_WIDTH-1:0]                  wr_valid;
  rn_uop_t  [RENAME_WIDTH-1:0]                  wr_uop;
  src_rdy_t [RENAME_WIDTH-1:0][            2:0] wr_rdy;
  squash_t                                      squash;
  robid_t   [ NUM_THREADS-1:0]                  rob_head;
  tmask_t                                       br_hold;
  logic     [             1:0][            1:0] alu_lent;

  logic     [             1:0]                  sel_valid;
  issue_t   [             1:0]                  sel_uop;
  logic     [             1:0]                  sel_kill;
  logic     [             1:0]                  sel_wake;
  logic     [             1:0][            2:0] sel_need;
  logic     [             1:0][            1:0] dem_int;
  logic     [             1:0][            1:0] dem_fp;
  logic     [             1:0][            1:0] busy;
  logic     [             1:0]                  alu_wait;
  logic                                         short_wait;
  logic     [             1:0][            1:0] idle;
  logic                                         load_found;
  logic     [ NUM_THREADS-1:0][   IQ_CNT_W-1:0] freed;
  logic     [             1:0][NUM_THREADS-1:0] sel_leave;
  ldvec_t                                       shadow_vec;
  logic     [     IQ_SIZE-1:0]                  replay;
  logic                                         replay_again;

  // Memory queue inputs and outputs
  logic     [RENAME_WIDTH-1:0]                  mem_wr_valid;
  rn_uop_t  [RENAME_WIDTH-1:0]                  mem_wr_uop;
  logic     [             1:0][            1:0] mem_loan_int;
  logic                                         mem_loan_short;
  logic     [             1:0]                  mem_sel_valid;
  issue_t   [             1:0]                  mem_sel_uop;

  assign queue_clk = clk_i & running;

  rks_iq_queue #(
      .NUM_QPORTS(2),
      .PORT0     (PORT_ALU0),
      .PORT1     (PORT_ALU1)
  ) u_queue (
      .clk_i         (queue_clk),
      .rst_ni        (rst_n),
      .wr_valid_i    (wr_valid),
      .wr_uop_i      (wr_uop),
      .wr_rdy_i      (wr_rdy),
      .wr_early_i    ('0),
      .squash_i      (squash),
      .rob_head_i    (rob_head),
      .wakeup_i      ('0),
      .ld_clear_i    ('0),
      .ld_cancel_i   ('0),
      .resolve_next_i('0),
      .fill_pending_i(1'b0),
      .br_hold_i     (br_hold),
      .alu2_free_i   ('1),
      .fp1_free_i    ('1),
      .alu_lent_i    (alu_lent),
      .loan_int_i    ('0),
      .loan_fp_i     ('0),
      .loan_short_i  (1'b0),
      .loan_kept_i   (1'b0),
      .sel_valid_o   (sel_valid),
      .sel_uop_o     (sel_uop),
      .sel_kill_o    (sel_kill),
      .sel_wake_o    (sel_wake),
      .sel_need_o    (sel_need),
      .dem_int_o     (dem_int),
      .dem_fp_o      (dem_fp),
      .busy_o        (busy),
      .alu_wait_o    (alu_wait),
      .short_wait_o  (short_wait),
      .idle_o        (idle),
      .load_found_o  (load_found),
      .freed_o       (freed),
      .sel_leave_o   (sel_leave),
      .shadow_vec_o  (shadow_vec),
      .replay_o      (replay),
      .replay_again_o(replay_again)
  );

  rks_iq_queue #(
      .NUM_QPORTS(2),
      .PORT0     (PORT_LOAD),
      .PORT1     (PORT_STORE)
  ) u_mem_queue (
      .clk_i         (queue_clk),
      .rst_ni        (rst_n),
      .wr_valid_i    (mem_wr_valid),
      .wr_uop_i      (mem_wr_uop),
      .wr_rdy_i      (wr_rdy),
      .wr_early_i    ('0),
      .squash_i      ('0),
      .rob_head_i    (rob_head),
      .wakeup_i      ('0),
      .ld_clear_i    ('0),
      .ld_cancel_i   ('0),
      .resolve_next_i('0),
      .fill_pending_i(1'b0),
      .br_hold_i     ('0),
      .alu2_free_i   ('1),
      .fp1_free_i    ('1),
      .alu_lent_i    ('0),
      .loan_int_i    (mem_loan_int),
      .loan_fp_i     ('0),
      .loan_short_i  (mem_loan_short),
      .loan_kept_i   (1'b0),
      .sel_valid_o   (mem_sel_valid),
      .sel_uop_o     (mem_sel_uop),
      .sel_kill_o    (),
      .sel_wake_o    (),
      .sel_need_o    (),
      .dem_int_o     (),
      .dem_fp_o      (),
      .busy_o        (),
      .alu_wait_o    (),
      .short_wait_o  (),
      .idle_o        (),
      .load_found_o  (),
      .freed_o       (),
      .sel_leave_o   (),
      .shadow_vec_o  (),
      .replay_o      (),
      .replay_again_o()
  );

  function automatic void fail(string msg);
    $display("FAIL: wait case: %s", msg);
    errors_o++;
  endfunction

  function automatic pr_t int_reg(int preg);
    return '{valid: 1'b1, rclass: RC_INT, preg: preg_t'(preg)};
  endfunction

  // Two-source uop with both sources in the register file
  function automatic rn_uop_t two_src(uop_class_e c, port_e p, int t, int slot, int dst);
    rn_uop_t u;
    u        = '0;
    u.valid  = 1'b1;
    u.tid    = tid_t'(t);
    u.robid  = robid_t'(t * Part + slot);
    u.uclass = c;
    u.port   = p;
    u.psrc1  = int_reg(1);
    u.psrc2  = int_reg(2);
    if (dst > 0) u.pdst = int_reg(dst);
    return u;
  endfunction

  // Drive the next cycle's inputs
  task automatic next_cycle();
    @(posedge clk_i);
    @(negedge clk_i);
    wr_valid       = '0;
    squash         = '0;
    br_hold        = '0;
    alu_lent       = '0;
    mem_wr_valid   = '0;
    mem_loan_int   = '0;
    mem_loan_short = 1'b0;
  endtask

  // Write up to two uops in one cycle, the first one older
  task automatic write(rn_uop_t first, rn_uop_t second);
    wr_valid    = '0;
    wr_uop      = '0;
    wr_valid[0] = first.valid;
    wr_uop[0]   = first;
    wr_valid[1] = second.valid;
    wr_uop[1]   = second;
    next_cycle();
  endtask

  // Check this cycle's select of one ALU port
  function automatic void expect_select(int port, bit valid, int t, string what);
    if (sel_valid[port] !== valid || (valid && sel_uop[port].tid !== tid_t'(t))) begin
      fail($sformatf(
           "%s: ALU%0d select v%0b t%0d, expected v%0b t%0d",
           what,
           port,
           sel_valid[port],
           sel_uop[port].tid,
           valid,
           t
           ));
    end
  endfunction

  // An older ALU1 uop killed by the squash of its cycle is selected there,
  // and two lent ports then keep a younger uop of another thread waiting.
  // The younger uop is passed over in the two lent cycles only.
  task automatic case_killed_older_selected();
    int young;
    $display(
        "INFO: directed: killed older ALU1 uop selected in the squash cycle, then two lent ports");
    young = NUM_THREADS - 1;
    write(two_src(UC_ALU, PORT_ALU1, 0, 3, 40), two_src(UC_ALU, PORT_ALU1, young, 5, 41));

    // Kill all of thread 0 while both uops request
    squash = squash_make(SQ_TRAP, '0, 1'b1, robid_t'(3), robid_t'(4));
    #1;
    expect_select(1, 1'b1, 0, "squash cycle");
    if (!sel_kill[1]) fail("squash cycle: the selected uop is not killed");
    next_cycle();

    // Lend ALU1's first port twice
    for (int c = 0; c < 2; c++) begin
      alu_lent[1] = 2'b01;
      #1;
      expect_select(1, 1'b0, 0, "lent cycle");
      next_cycle();
    end
    #1;
    expect_select(1, 1'b1, young, "after the loans");
    next_cycle();
    next_cycle();
    if (u_queue.valid_q != '0) fail("killed-older case: the queue did not empty");
  endtask

  // An ALU0 branch is ready while both and then one of ALU0's ports are lent,
  // and its thread's restore holds it in the next cycle
  task automatic case_branch_held_after_loans();
    $display("INFO: directed: ALU0 branch held in its restore cycle after two lent cycles");
    write(two_src(UC_BRANCH, PORT_ALU0, 0, 7, 0), '0);
    alu_lent[0] = 2'b11;
    #1;
    expect_select(0, 1'b0, 0, "both ports lent");
    next_cycle();
    alu_lent[0] = 2'b01;
    #1;
    expect_select(0, 1'b0, 0, "one port lent");
    next_cycle();
    br_hold[0] = 1'b1;
    #1;
    expect_select(0, 1'b0, 0, "restore cycle");
    next_cycle();
    #1;
    expect_select(0, 1'b1, 0, "after the restore cycle");
    next_cycle();
    next_cycle();
    if (u_queue.valid_q != '0) fail("held-branch case: the queue did not empty");
  endtask

  // Run with the whole bench, all with +part=wait, or one with
  // +part=wait_killed, +part=wait_held or +part=wait_short
  // A load is passed over RR_REFUSE_MAX times for want of a loan, and then
  // once more in a cycle whose loans left the first port short, which its
  // pass-over count skips
  task automatic case_load_short_decision();
    rn_uop_t u;
    $display("INFO: directed: load passed over %0d times, then in a short decision", RR_REFUSE_MAX);
    u = two_src(UC_LOAD, PORT_LOAD, 0, 9, 42);
    u.psrc2 = '0;
    mem_wr_valid[0] = 1'b1;
    mem_wr_uop[0] = u;
    next_cycle();
    for (int c = 0; c <= RR_REFUSE_MAX; c++) begin
      mem_loan_short = c == RR_REFUSE_MAX;
      #1;
      if (mem_sel_valid[0] !== 1'b0)
        fail("short-decision case: the load was selected without a loan");
      next_cycle();
    end
    mem_loan_int[0] = 2'd1;
    #1;
    if (mem_sel_valid[0] !== 1'b1 || mem_sel_uop[0].robid !== u.robid) begin
      fail("short-decision case: the load was not selected with its loan");
    end
    next_cycle();
    next_cycle();
    if (u_mem_queue.valid_q != '0) fail("short-decision case: the queue did not empty");
  endtask

  initial begin
    string part;
    if (!$value$plusargs("part=%s", part)) part = "all";
    running  = 1'b0;
    done_o   = 1'b0;
    errors_o = 0;
    rst_n    = 1'b0;
    wr_valid = '0;
    wr_uop   = '0;
    foreach (wr_rdy[k, s]) wr_rdy[k][s] = '{ready: 1'b1, ldvec: '0};
    squash = '0;
    rob_head = '0;
    br_hold = '0;
    alu_lent = '0;
    mem_wr_valid = '0;
    mem_wr_uop = '0;
    mem_loan_int = '0;
    mem_loan_short = 1'b0;
    if (part inside {"all", "wait", "wait_killed", "wait_held", "wait_short"}) begin
      running = 1'b1;
      repeat (3) @(posedge clk_i);
      @(negedge clk_i);
      rst_n = 1'b1;
      if (part inside {"all", "wait", "wait_killed"}) case_killed_older_selected();
      if (part inside {"all", "wait", "wait_held"}) case_branch_held_after_loans();
      if (part inside {"all", "wait", "wait_short"}) case_load_short_decision();
      running = 1'b0;
    end
    done_o = 1'b1;
  end

endmodule
