// Integer execution unit testbench

`include "rks_defines.svh"

module tb_rks_exu;
  import rks_pkg::*;
  import tb_rks_exu_model::*;

  localparam int unsigned ALU0 = 0;
  localparam int unsigned ALU1 = 1;
  localparam int unsigned ALU2 = 2;
  localparam int unsigned PART_SIZE = ROB_SIZE / NUM_THREADS;
  localparam int unsigned PART_MASK = PART_SIZE - 1;
  localparam longint WATCHDOG_CYCLES = 400000;

  // Result expected on a lane in its WB cycle
  typedef struct {
    int unsigned lane;
    longint      ex;
    longint      land;
    longint      cancel_last;
    bit          alive;
    tid_t        tid;
    robid_t      robid;
    ldvec_t      ldvec;
    bit          wb;
    preg_t       preg;
    xlen_t       data;
    bit          exc;
    exc_cause_e  cause;
    xlen_t       tval;
    string       what;
  } expect_t;

  typedef struct {
    longint  ex;
    bit      alive;
    br_res_t res;
  } br_expect_t;

  // Operand pair queued for a directed check
  typedef struct {
    uop_class_e uclass;
    logic [4:0] op;
    logic       word;
    logic       imm_valid;
    xlen_t      a;
    xlen_t      b;
  } directed_t;

  logic                    clk;
  logic                    rst_n;
  logic                    rst_next;
  squash_t                 squash;
  ldvec_t                  ld_cancel;
  issue_t                  rr_uop;
  issue_t    [NUM_ALU-1:0] ex_uop;
  operands_t [NUM_ALU-1:0] ex_opnd;
  wb_t       [NUM_ALU-1:0] wb;
  complete_t [NUM_ALU-1:0] complete;
  br_res_t                 br_ex;
  br_res_t                 br_res;
  csr_req_t                csr_req;
  csr_rsp_t                csr_rsp;

  rks_exu dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .squash_i   (squash),
      .ld_cancel_i(ld_cancel),
      .rr_uop_i   (rr_uop),
      .ex_uop_i   (ex_uop),
      .ex_opnd_i  (ex_opnd),
      .wb_o       (wb),
      .complete_o (complete),
      .br_ex_o    (br_ex),
      .br_res_o   (br_res),
      .csr_req_o  (csr_req),
      .csr_rsp_i  (csr_rsp)
  );

  // Present ALU0's next EX uop as its RR stage
  assign rr_uop = uop_next[ALU0];

  // Answer CSR accesses from the testbench's CSR file
  always_comb csr_rsp = csr_model(csr_req.tid, csr_req.addr);

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint                    cycle;
  int unsigned               errors;
  int unsigned               checked_results;
  int unsigned               checked_branches;
  int unsigned               checked_csr;
  int unsigned               killed_results;
  int unsigned               killed_branches;

  expect_t                   pending          [$];
  br_expect_t                br_pending       [$];
  directed_t                 alu_queue        [$];
  directed_t                 mul_queue        [$];
  directed_t                 div_queue        [$];

  // Inputs for the next cycle, filled by the generators
  issue_t      [NUM_ALU-1:0] uop_next;
  operands_t   [NUM_ALU-1:0] opnd_next;
  squash_t                   squash_next;
  ldvec_t                    cancel_next;

  // ALU2 WB slots claimed at issue, as the scheduler does
  bit                        alu2_slot        [longint];
  longint                    div_free_at;

  // Traffic profile
  int unsigned               squash_pct;
  int unsigned               cancel_pct;
  int unsigned               spec_pct;
  int unsigned               mul_pct;
  int unsigned               div_pct;

  function automatic bit squash_now(tid_t tid, robid_t robid);
    return squash_kills(squash, tid, robid, PART_SIZE);
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic xlen_t rand_value();
    unique case ($urandom_range(
        0, 15
    ))
      0:       return '0;
      1:       return 64'd1;
      2:       return '1;
      3:       return 64'h8000_0000_0000_0000;
      4:       return 64'h7fff_ffff_ffff_ffff;
      5:       return 64'h0000_0000_8000_0000;
      6:       return 64'h0000_0000_7fff_ffff;
      7:       return 64'hffff_ffff_8000_0000;
      8:       return 64'h0000_0000_ffff_ffff;
      9:       return 64'($urandom_range(0, 100));
      10:      return -64'($urandom_range(1, 100));
      11:      return {32'($urandom), 32'($urandom)} >> $urandom_range(0, 63);
      default: return {32'($urandom), 32'($urandom)};
    endcase
  endfunction

  function automatic issue_t base_uop(int unsigned lane, uop_class_e uclass);
    issue_t u;
    u             = '0;
    u.valid       = 1'b1;
    u.tid         = tid_t'($urandom_range(0, NUM_THREADS - 1));
    u.robid       = robid_t'($urandom_range(0, PART_MASK));
    u.port        = port_e'(lane);
    u.uclass      = uclass;
    u.pc          = {32'($urandom), 32'($urandom)} & ~64'd1;
    u.rvc         = 1'($urandom);
    u.pdst.valid  = $urandom_range(0, 7) != 0;
    u.pdst.rclass = RC_INT;
    u.pdst.preg   = preg_t'($urandom_range(0, NUM_PREG_INT - 1));
    u.psrc1.valid = 1'b1;
    u.psrc2.valid = 1'b1;
    u.ckpt_valid  = 1'($urandom);
    u.ckpt_id     = ckpt_id_t'($urandom);
    u.lq_idx      = lq_idx_t'($urandom);
    u.sq_idx      = sq_idx_t'($urandom);
    if (uclass inside {UC_ALU, UC_MUL} && $urandom_range(0, 99) < spec_pct) begin
      u.ldvec = ldvec_t'(1) << $urandom_range(0, NUM_SHADOW - 1);
    end
    return u;
  endfunction

  // Fill an ALU uop and its operands from a directed item
  function automatic void make_alu(int unsigned lane, directed_t d, output issue_t u,
                                   output operands_t o);
    u           = base_uop(lane, UC_ALU);
    u.op        = d.op;
    u.word      = d.word;
    u.imm_valid = d.imm_valid;
    u.imm       = 32'($urandom);
    if (d.imm_valid && $urandom_range(0, 1) == 0) begin
      u.imm = 32'(d.b);
    end
    o.a = d.a;
    o.b = d.b;
    o.c = {{32{u.imm[31]}}, u.imm};
    if (d.op inside {ALU_LUI, ALU_AUIPC}) begin
      u.imm_valid = 1'b1;
      u.imm       = {u.imm[31:12], 12'd0};
      o.c         = {{32{u.imm[31]}}, u.imm};
    end
  endfunction

  function automatic directed_t random_alu();
    directed_t d;
    d.uclass = UC_ALU;
    d.op = 5'($urandom_range(0, 11));
    d.word = (d.op inside {ALU_ADD, ALU_SUB, ALU_SLL, ALU_SRL, ALU_SRA}) &&
        ($urandom_range(0, 2) == 0);
    d.imm_valid = (d.op != ALU_SUB) && ($urandom_range(0, 2) == 0);
    d.a = rand_value();
    d.b = rand_value();
    if ($urandom_range(0, 7) == 0) begin
      d.b = d.a;
    end
    return d;
  endfunction

  function automatic directed_t random_muldiv(uop_class_e uclass);
    directed_t d;
    d.uclass    = uclass;
    d.op        = 5'($urandom_range(0, 3));
    d.word      = (uclass == UC_DIV || d.op == 5'(MUL_MUL)) && ($urandom_range(0, 2) == 0);
    d.imm_valid = 1'b0;
    d.a         = rand_value();
    d.b         = rand_value();
    if (uclass == UC_DIV && $urandom_range(0, 9) == 0) begin
      d.b = $urandom_range(0, 1) ? '0 : 64'hffff_ffff_0000_0000;
    end
    return d;
  endfunction

  function automatic void make_muldiv(directed_t d, output issue_t u, output operands_t o);
    u      = base_uop(ALU2, d.uclass);
    u.op   = d.op;
    u.word = d.word;
    if (d.uclass == UC_DIV) begin
      u.ldvec = '0;
    end
    o.a = d.a;
    o.b = d.b;
    o.c = xlen_t'(rand_value());
  endfunction

  // ALU0 uop of a random class
  function automatic void make_alu0(output issue_t u, output operands_t o);
    int unsigned pick;
    xlen_t       link;
    pick = $urandom_range(0, 99);
    if (pick < 30) begin
      make_alu(ALU0, random_alu(), u, o);
    end else if (pick < 75) begin
      uop_class_e uclass;
      uclass = (pick < 55) ? UC_BRANCH : (pick < 65) ? UC_JAL : UC_JALR;
      u      = base_uop(ALU0, uclass);
      u.imm  = 32'($urandom) & ~32'd1;
      if ($urandom_range(0, 1)) begin
        u.imm = u.imm >>> 19;
      end
      u.imm_valid = uclass != UC_BRANCH;
      o.a = rand_value();
      o.b = ($urandom_range(0, 3) == 0) ? o.a : rand_value();
      o.c = {{32{u.imm[31]}}, u.imm};
      if (uclass == UC_BRANCH) begin
        logic [2:0] ops[6] = '{3'd0, 3'd1, 3'd4, 3'd5, 3'd6, 3'd7};
        u.op   = 5'(ops[$urandom_range(0, 5)]);
        u.pdst = '0;
      end else begin
        u.ckpt_valid = (uclass == UC_JALR) && u.ckpt_valid;
      end
      link = u.pc + (u.rvc ? 64'd2 : 64'd4);
      unique case ($urandom_range(
          0, 2
      ))
        0:       u.pred_npc = u.pc + o.c;
        1:       u.pred_npc = (uclass == UC_JALR) ? ((o.a + o.c) & ~64'd1) : link;
        default: u.pred_npc = {32'($urandom), 32'($urandom)};
      endcase
    end else if (pick < 90) begin
      u           = base_uop(ALU0, UC_CSR);
      u.op        = 5'($urandom_range(1, 3));
      u.imm_valid = 1'($urandom);
      u.imm       = 32'($urandom);
      if ($urandom_range(0, 3) == 0) begin
        u.imm[16:12] = '0;
      end
      o.a = rand_value();
      o.b = '0;
      o.c = {{32{u.imm[31]}}, u.imm};
      if (u.imm_valid || $urandom_range(0, 3) == 0) begin
        u.psrc1.valid = 1'b0;
        o.a           = '0;
      end
    end else begin
      u      = base_uop(ALU0, UC_SYSTEM);
      u.op   = 5'($urandom_range(0, 5));
      u.pdst = '0;
      o      = '0;
    end
  endfunction

  function automatic int unsigned land_offset(uop_class_e uclass);
    unique case (uclass)
      UC_MUL:  return MUL_LATENCY;
      UC_DIV:  return DIV_LATENCY;
      default: return 1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Reference results
  // ---------------------------------------------------------------------------
  function automatic void add_expect(int unsigned lane, issue_t u, operands_t o);
    expect_t  e;
    xlen_t    b2;
    csr_rsp_t rsp;
    e.lane        = lane;
    e.ex          = cycle;
    e.land        = cycle + land_offset(u.uclass);
    e.cancel_last = (u.uclass == UC_MUL) ? e.land - 1 : cycle;
    e.alive       = 1'b1;
    e.tid         = u.tid;
    e.robid       = u.robid;
    e.ldvec       = u.ldvec;
    e.wb          = u.pdst.valid;
    e.preg        = u.pdst.preg;
    e.exc         = 1'b0;
    e.cause       = EXC_INSN_MISALIGNED;
    e.tval        = '0;
    b2            = u.imm_valid ? o.c : o.b;
    unique case (u.uclass)
      UC_ALU: begin
        e.data = ref_alu(alu_op_e'(u.op), u.word, o.a, b2, o.c, u.pc);
        e.what = $sformatf("alu op %0d word %0d a %h b %h", u.op, u.word, o.a, b2);
      end
      UC_MUL: begin
        e.data = ref_mul(mul_op_e'(u.op), u.word, o.a, o.b);
        e.what = $sformatf("mul op %0d word %0d a %h b %h", u.op, u.word, o.a, o.b);
      end
      UC_DIV: begin
        e.data = ref_div(div_op_e'(u.op), u.word, o.a, o.b);
        e.what = $sformatf("div op %0d word %0d a %h b %h", u.op, u.word, o.a, o.b);
      end
      UC_BRANCH, UC_JAL, UC_JALR: begin
        br_expect_t be;
        xlen_t      npc;
        npc               = ref_npc(u.uclass, br_op_e'(u.op), o.a, o.b, o.c, u.pc, u.rvc);
        be.ex             = cycle;
        be.alive          = 1'b1;
        be.res            = '0;
        be.res.valid      = 1'b1;
        be.res.tid        = u.tid;
        be.res.robid      = u.robid;
        be.res.mispredict = npc != u.pred_npc;
        be.res.target     = npc;
        be.res.ckpt_valid = u.ckpt_valid;
        be.res.ckpt_id    = u.ckpt_id;
        be.res.lq_tail    = u.lq_idx;
        be.res.sq_tail    = u.sq_idx;
        br_pending.push_back(be);
        e.data = u.pc + (u.rvc ? 64'd2 : 64'd4);
        e.what = $sformatf("cti class %0d op %0d a %h b %h", u.uclass, u.op, o.a, o.b);
      end
      UC_CSR: begin
        rsp    = csr_model(u.tid, u.imm[11:0]);
        e.data = rsp.rdata;
        e.exc  = rsp.illegal;
        e.cause = EXC_ILLEGAL_INSN;
        e.what = $sformatf("csr %h op %0d", u.imm[11:0], u.op);
      end
      default: begin
        e.data = '0;
        e.what = $sformatf("system op %0d", u.op);
        if (u.op == 5'(SYS_ECALL)) begin
          e.exc   = 1'b1;
          e.cause = EXC_ECALL_M;
        end else if (u.op == 5'(SYS_EBREAK)) begin
          e.exc   = 1'b1;
          e.cause = EXC_BREAKPOINT;
          e.tval  = u.pc;
        end
      end
    endcase
    if (e.exc) begin
      e.wb = 1'b0;
    end
    pending.push_back(e);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle step: drive, update the model, check
  // ---------------------------------------------------------------------------
  // A squash kills a result up to the cycle before its WB cycle, and a result
  // already in WB is still written
  function automatic void apply_kills();
    foreach (pending[i]) begin
      if (cycle >= pending[i].ex && cycle < pending[i].land && pending[i].alive) begin
        if (squash_now(
                pending[i].tid, pending[i].robid
            ) || (cycle <= pending[i].cancel_last && (pending[i].ldvec & ld_cancel) != '0)) begin
          pending[i].alive = 1'b0;
          killed_results++;
        end
      end
    end
    foreach (br_pending[i]) begin
      if (br_pending[i].ex == cycle && squash_now(
              br_pending[i].res.tid, br_pending[i].res.robid
          )) begin
        br_pending[i].alive = 1'b0;
        killed_branches++;
      end
    end
  endfunction

  function automatic void check_csr();
    issue_t u;
    bit     expect_valid;
    u = ex_uop[ALU0];
    expect_valid = u.valid && (u.uclass == UC_CSR);
    if (csr_req.valid !== expect_valid) begin
      fail($sformatf("csr_req valid %b expected %b", csr_req.valid, expect_valid));
    end else if (expect_valid) begin
      logic  [4:0] zimm;
      xlen_t       operand;
      bit          write;
      zimm    = u.imm[16:12];
      operand = u.imm_valid ? xlen_t'(zimm) : ex_opnd[ALU0].a;
      write   = (u.op == 5'(CSR_RW)) || (u.imm_valid ? (zimm != 0) : u.psrc1.valid);
      if (csr_req.tid !== u.tid || csr_req.addr !== u.imm[11:0] || csr_req.op !== csr_op_e'(u.op) ||
          csr_req.operand !== operand || csr_req.write !== write) begin
        fail($sformatf(
             "csr_req tid %0d addr %h op %0d operand %h write %b, expected %0d %h %0d %h %b",
             csr_req.tid,
             csr_req.addr,
             csr_req.op,
             csr_req.operand,
             csr_req.write,
             u.tid,
             u.imm[11:0],
             u.op,
             operand,
             write
             ));
      end
      checked_csr++;
    end
  endfunction

  function automatic void check_outputs();
    for (int unsigned k = 0; k < NUM_ALU; k++) begin
      int found;
      found = -1;
      foreach (pending[i]) begin
        if (pending[i].lane == k && pending[i].land == cycle && pending[i].alive) begin
          if (found >= 0) begin
            fail($sformatf("testbench scheduled two results on lane %0d", k));
          end
          found = i;
        end
      end
      if (found < 0) begin
        if (complete[k].valid !== 1'b0 || wb[k].valid !== 1'b0) begin
          fail($sformatf(
               "lane %0d unexpected result: complete %b wb %b robid %0d",
               k,
               complete[k].valid,
               wb[k].valid,
               complete[k].robid
               ));
        end
      end else begin
        expect_t e;
        e = pending[found];
        if (complete[k].valid !== 1'b1 || complete[k].tid !== e.tid || complete[k].robid !== e.robid ||
            complete[k].exc_valid !== e.exc || (e.exc && complete[k].exc_cause !== e.cause) ||
            (e.exc && complete[k].tval !== e.tval) || complete[k].fflags !== '0) begin
          fail($sformatf(
               "lane %0d completion valid %b tid %0d robid %0d exc %b cause %0d tval %h, expected tid %0d robid %0d exc %b cause %0d tval %h (%s)",
               k,
               complete[k].valid,
               complete[k].tid,
               complete[k].robid,
               complete[k].exc_valid,
               complete[k].exc_cause,
               complete[k].tval,
               e.tid,
               e.robid,
               e.exc,
               e.cause,
               e.tval,
               e.what
               ));
        end
        if (wb[k].valid !== e.wb) begin
          fail($sformatf("lane %0d wb valid %b expected %b (%s)", k, wb[k].valid, e.wb, e.what));
        end else if (e.wb && (wb[k].preg !== e.preg || wb[k].data !== e.data || wb[k].rclass !== RC_INT)) begin
          fail($sformatf(
               "lane %0d wb preg %0d data %h, expected preg %0d data %h (%s)",
               k,
               wb[k].preg,
               wb[k].data,
               e.preg,
               e.data,
               e.what
               ));
        end
        checked_results++;
      end
    end

    // Resolution in EX, also of a branch that the squash of the cycle kills
    begin
      int found;
      found = -1;
      foreach (br_pending[i]) begin
        if (br_pending[i].ex == cycle) begin
          found = i;
        end
      end
      if (found < 0) begin
        if (br_ex.valid !== 1'b0) begin
          fail("unexpected branch resolution in EX");
        end
      end else if (br_ex !== br_pending[found].res) begin
        fail($sformatf("br_ex %h, expected %h", br_ex, br_pending[found].res));
      end
    end

    // Registered resolution
    begin
      int found;
      found = -1;
      foreach (br_pending[i]) begin
        if (br_pending[i].ex + 1 == cycle && br_pending[i].alive) begin
          found = i;
        end
      end
      if (found < 0) begin
        if (br_res.valid !== 1'b0) begin
          fail("unexpected branch resolution");
        end
      end else if (br_res !== br_pending[found].res) begin
        fail($sformatf("br_res %h, expected %h", br_res, br_pending[found].res));
      end else begin
        checked_branches++;
      end
    end

    check_csr();

    while (pending.size() > 0 && pending[0].land <= cycle) begin
      void'(pending.pop_front());
    end
    for (int i = pending.size() - 1; i >= 0; i--) begin
      if (pending[i].land <= cycle) begin
        pending.delete(i);
      end
    end
    while (br_pending.size() > 0 && br_pending[0].ex + 1 <= cycle) begin
      void'(br_pending.pop_front());
    end
  endfunction

  // Drive the inputs of a new cycle and update the expectations
  function automatic void cycle_start();
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog: %0d cycles", cycle);
      $finish;
    end
    rst_n     = rst_next;
    ex_uop    = uop_next;
    ex_opnd   = opnd_next;
    squash    = squash_next;
    ld_cancel = cancel_next;
    if (rst_n) begin
      for (int unsigned k = 0; k < NUM_ALU; k++) begin
        if (ex_uop[k].valid) begin
          add_expect(k, ex_uop[k], ex_opnd[k]);
        end
      end
      apply_kills();
    end
  endfunction

  function automatic void cycle_check();
    if (rst_n) begin
      check_outputs();
    end else begin
      for (int unsigned k = 0; k < NUM_ALU; k++) begin
        if (wb[k].valid !== 1'b0 || complete[k].valid !== 1'b0) begin
          fail("result valid in reset");
        end
      end
      if (br_res.valid !== 1'b0) begin
        fail("branch resolution valid in reset");
      end
      if (br_ex.valid !== 1'b0 || csr_req.valid !== 1'b0) begin
        fail("EX request valid in reset");
      end
    end
    uop_next    = '0;
    opnd_next   = '0;
    squash_next = '0;
    cancel_next = '0;
  endfunction

  // Run every cycle from one process, so that the sequences below only wait
  event stepped;
  bit   started;

  always @(posedge clk) begin
    if (started) begin
      #1;
      cycle_start();
      #3;
      cycle_check();
      ->stepped;
    end
  end

  task automatic step();
    @(stepped);
  endtask

  // ---------------------------------------------------------------------------
  // Traffic generator for one cycle
  // ---------------------------------------------------------------------------
  function automatic void random_squash();
    if ($urandom_range(0, 99) < squash_pct) begin
      robid_t first;
      robid_t stop;
      first = robid_t'($urandom_range(0, PART_MASK));
      stop = robid_t'($urandom_range(0, PART_MASK));
      squash_next.valid = 1'b1;
      squash_next.kind = squash_kind_e'($urandom_range(0, 2));
      squash_next.tid = tid_t'($urandom_range(0, NUM_THREADS - 1));
      squash_next.all = $urandom_range(0, 3) == 0;
      squash_next.first = first;
      squash_next.stop = stop;
      squash_next.wrap = first > stop;
    end
    if ($urandom_range(0, 99) < cancel_pct) begin
      cancel_next = ldvec_t'(1) << $urandom_range(0, NUM_SHADOW - 1);
    end
  endfunction

  function automatic void gen_cycle(bit alu0_on, bit alu1_on, bit alu2_on);
    // ALU0: any of its classes
    if (alu0_on && $urandom_range(0, 9) != 0) begin
      make_alu0(uop_next[ALU0], opnd_next[ALU0]);
    end

    // ALU1: directed ALU items first
    if (alu1_on && $urandom_range(0, 7) != 0) begin
      directed_t d;
      d = (alu_queue.size() > 0) ? alu_queue.pop_front() : random_alu();
      make_alu(ALU1, d, uop_next[ALU1], opnd_next[ALU1]);
    end

    // ALU2: claim a free WB slot for a divide, multiply or single-cycle op
    if (alu2_on) begin
      longint ex;
      bit     div_ok;
      bit     mul_ok;
      bit     alu_ok;
      ex     = cycle + 1;
      div_ok = ex >= div_free_at && !alu2_slot.exists(ex + DIV_LATENCY);
      mul_ok = !alu2_slot.exists(ex + MUL_LATENCY);
      alu_ok = !alu2_slot.exists(ex + 1);
      if (div_ok && (div_queue.size() > 0 || $urandom_range(0, 99) < div_pct)) begin
        directed_t d;
        d = (div_queue.size() > 0) ? div_queue.pop_front() : random_muldiv(UC_DIV);
        make_muldiv(d, uop_next[ALU2], opnd_next[ALU2]);
        alu2_slot[ex+DIV_LATENCY] = 1'b1;
        div_free_at = ex + DIV_LATENCY - 1;
      end else if (mul_ok && (mul_queue.size() > 0 || $urandom_range(0, 99) < mul_pct)) begin
        directed_t d;
        d = (mul_queue.size() > 0) ? mul_queue.pop_front() : random_muldiv(UC_MUL);
        make_muldiv(d, uop_next[ALU2], opnd_next[ALU2]);
        alu2_slot[ex+MUL_LATENCY] = 1'b1;
      end else if (alu_ok && $urandom_range(0, 3) != 0) begin
        make_alu(ALU2, random_alu(), uop_next[ALU2], opnd_next[ALU2]);
        alu2_slot[ex+1] = 1'b1;
      end
    end
    random_squash();
  endfunction

  task automatic run_cycles(longint count, bit alu0_on, bit alu1_on, bit alu2_on);
    repeat (count) begin
      gen_cycle(alu0_on, alu1_on, alu2_on);
      step();
    end
  endtask

  task automatic drain();
    run_cycles(DIV_LATENCY + 4, 1'b0, 1'b0, 1'b0);
  endtask

  // Reset in mid-traffic. The step after the last reset cycle releases the
  // reset and drives new uops in the same cycle.
  task automatic do_reset(int unsigned length);
    uop_next    = '0;
    opnd_next   = '0;
    squash_next = '0;
    cancel_next = '0;
    rst_next    = 1'b0;
    pending.delete();
    br_pending.delete();
    alu2_slot.delete();
    div_free_at = 0;
    repeat (length) step();
    rst_next = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Directed sequences
  // ---------------------------------------------------------------------------
  xlen_t edges[12] = '{
      64'd0,
      64'd1,
      64'd2,
      64'd7,
      '1,
      64'hffff_ffff_ffff_fffe,
      64'h8000_0000_0000_0000,
      64'h7fff_ffff_ffff_ffff,
      64'h0000_0000_8000_0000,
      64'h0000_0000_7fff_ffff,
      64'hffff_ffff_8000_0000,
      64'h1234_5678_9abc_def0
  };

  task automatic queue_edges();
    foreach (edges[i]) begin
      foreach (edges[j]) begin
        for (int unsigned op = 0; op <= 11; op++) begin
          for (int unsigned w = 0; w < 2; w++) begin
            if (w == 1 && !(op inside {ALU_ADD, ALU_SUB, ALU_SLL, ALU_SRL, ALU_SRA})) begin
              continue;
            end
            alu_queue.push_back('{UC_ALU, 5'(op), 1'(w), 1'b0, edges[i], edges[j]});
          end
        end
        for (int unsigned op = 0; op < 4; op++) begin
          mul_queue.push_back('{UC_MUL, 5'(op), 1'b0, 1'b0, edges[i], edges[j]});
          div_queue.push_back('{UC_DIV, 5'(op), 1'b0, 1'b0, edges[i], edges[j]});
          div_queue.push_back('{UC_DIV, 5'(op), 1'b1, 1'b0, edges[i], edges[j]});
        end
        mul_queue.push_back('{UC_MUL, 5'(MUL_MUL), 1'b1, 1'b0, edges[i], edges[j]});
      end
    end
  endtask

  // Kill a multiply or divide by squash or cancel a given number of cycles
  // after its EX cycle
  task automatic kill_test(uop_class_e uclass, bit by_cancel, int unsigned offset);
    directed_t d;
    issue_t    u;
    operands_t o;
    d = random_muldiv(uclass);
    make_muldiv(d, u, o);
    u.ldvec = (uclass == UC_MUL) ? ldvec_t'(1) : '0;
    uop_next[ALU2] = u;
    opnd_next[ALU2] = o;
    for (int unsigned t = 0; t <= offset; t++) begin
      if (t == offset) begin
        if (by_cancel) begin
          cancel_next = ldvec_t'(1);
        end else begin
          squash_next       = '0;
          squash_next.valid = 1'b1;
          squash_next.kind  = SQ_TRAP;
          squash_next.tid   = u.tid;
          squash_next.all   = 1'b1;
        end
      end
      step();
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("INFO seed %0d", seed);

    cycle           = 0;
    errors          = 0;
    killed_branches = 0;
    rst_n           = 1'b0;
    ex_uop          = '0;
    ex_opnd         = '0;
    squash          = '0;
    ld_cancel       = '0;
    uop_next        = '0;
    opnd_next       = '0;
    squash_next     = '0;
    cancel_next     = '0;
    div_free_at     = 0;
    squash_pct      = 0;
    cancel_pct      = 0;
    spec_pct        = 0;
    mul_pct         = 50;
    div_pct         = 50;
    rst_next        = 1'b0;
    started         = 1'b1;
    repeat (3) step();
    rst_next = 1'b1;

    // Edge operands through every function, no kills
    $display("INFO directed edge operands");
    queue_edges();
    while (alu_queue.size() > 0 || mul_queue.size() > 0 || div_queue.size() > 0) begin
      gen_cycle(1'b1, 1'b1, 1'b1);
      step();
    end
    drain();
    $display("INFO %0d results, %0d branches, %0d CSR accesses checked", checked_results,
             checked_branches, checked_csr);

    // Multiplier stage and divider kills
    $display("INFO multiplier and divider kills");
    for (int unsigned t = 0; t <= MUL_LATENCY; t++) begin
      kill_test(UC_MUL, 1'b1, t);
      kill_test(UC_MUL, 1'b0, t);
    end
    foreach (edges[i]) begin
      kill_test(UC_DIV, 1'b0, $urandom_range(0, DIV_LATENCY));
    end
    kill_test(UC_DIV, 1'b0, DIV_LATENCY - 1);
    kill_test(UC_DIV, 1'b0, DIV_LATENCY);

    // Dense multiplies, then dense divides with single-cycle fill
    $display("INFO dense multiply and divide mixes");
    mul_pct = 95;
    div_pct = 0;
    spec_pct = 20;
    cancel_pct = 5;
    run_cycles(3000, 1'b1, 1'b1, 1'b1);
    mul_pct = 30;
    div_pct = 100;
    run_cycles(3000, 1'b1, 1'b1, 1'b1);
    drain();

    // Random traffic with squashes, cancels and resets in mid-traffic
    $display("INFO random traffic with squash, cancel and reset");
    squash_pct = 8;
    cancel_pct = 8;
    spec_pct   = 30;
    mul_pct    = 40;
    div_pct    = 10;
    for (int unsigned r = 0; r < 6; r++) begin
      run_cycles(5000, 1'b1, 1'b1, 1'b1);
      do_reset($urandom_range(1, 4));
    end
    run_cycles(5000, 1'b1, 1'b1, 1'b1);
    drain();

    $display("INFO %0d results, %0d killed, %0d branches, %0d CSR accesses checked in %0d cycles",
             checked_results, killed_results, checked_branches, checked_csr, cycle);
    $display("INFO %0d branches killed in EX", killed_branches);
    if (checked_results < 10000 || killed_results < 100 || checked_branches < 1000 ||
        killed_branches < 20) begin
      fail("too few checks");
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
