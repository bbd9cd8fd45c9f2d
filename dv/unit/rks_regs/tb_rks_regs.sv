// Register bank testbench

`include "rks_defines.svh"

module tb_rks_regs;
  import rks_pkg::*;

  // Register kinds, numbered as in the C table
  typedef enum int {
    KIND_ID,
    KIND_CTRL,
    KIND_THREAD_EN,
    KIND_WINDOW,
    KIND_TH_O,
    KIND_TH_IH,
    KIND_STATUS,
    KIND_FREE,
    KIND_QUEUE_CAP,
    KIND_CYCLE_LO,
    KIND_CYCLE_HI,
    KIND_INT_OCC,
    KIND_FP_OCC,
    KIND_ACC_LAST,
    KIND_SUSP_COUNT,
    KIND_COMMIT_LO,
    KIND_COMMIT_HI
  } kind_e;

  typedef enum int {
    PH_IDLE,
    PH_SETUP,
    PH_ACCESS
  } phase_e;

  // The header as seen through the C table
  import "DPI-C" function int rks_hdr_count();
  import "DPI-C" function string rks_hdr_name(int i);
  import "DPI-C" function int rks_hdr_kind(int i);
  import "DPI-C" function int rks_hdr_index(int i);
  import "DPI-C" function int unsigned rks_hdr_offset(int i);
  import "DPI-C" function int unsigned rks_hdr_reset(int i);
  import "DPI-C" function int rks_hdr_has_reset(int i);
  import "DPI-C" function int unsigned rks_hdr_range_min(int i);
  import "DPI-C" function int unsigned rks_hdr_range_max(int i);
  import "DPI-C" function int unsigned rks_hdr_threads();
  import "DPI-C" function int unsigned rks_hdr_has_fp();
  import "DPI-C" function int unsigned rks_hdr_queues();
  import "DPI-C" function int unsigned rks_hdr_ctrl(
    int susp_en,
    int icount_en
  );
  import "DPI-C" function int unsigned rks_hdr_status(
    int susp_valid,
    int unsigned susp_tid,
    int drain,
    int unsigned active
  );
  import "DPI-C" function int unsigned rks_hdr_free(
    int unsigned int_free,
    int unsigned fp_free
  );

  localparam longint WATCHDOG_CYCLES = 200000;

  logic                                       clk;
  logic                                       rst_n;
  logic    [            11:0]                 paddr;
  logic                                       psel;
  logic                                       penable;
  logic                                       pwrite;
  logic    [            31:0]                 pwdata;
  logic    [             3:0]                 pstrb;
  logic    [             2:0]                 pprot;
  logic    [            31:0]                 prdata;
  logic                                       pready;
  logic                                       pslverr;
  cfg_t                                       cfg;
  tmask_t                                     active;
  logic                                       drain;
  logic                                       susp_valid;
  tid_t                                       susp_tid;
  logic    [ NUM_THREADS-1:0][PREG_CNT_W-1:0] int_occ;
  logic    [ NUM_THREADS-1:0][PREG_CNT_W-1:0] fp_occ;
  logic    [ NUM_THREADS-1:0][     ACC_W-1:0] acc_last;
  logic    [ NUM_THREADS-1:0][          31:0] susp_count;
  commit_t [COMMIT_WIDTH-1:0]                 commit;
  logic    [  PREG_CNT_W-1:0]                 int_free;
  logic    [  PREG_CNT_W-1:0]                 fp_free;

  rks_regs dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .paddr_i     (paddr),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     (pprot),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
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
      .int_free_i  (int_free),
      .fp_free_i   (fp_free)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint                 cycle;
  int unsigned            errors;
  int unsigned            transfers;
  int unsigned            error_responses;

  // Header table
  int                     entries;
  int unsigned            entry_offset    [          $];
  kind_e                  entry_kind      [          $];
  int                     entry_index     [          $];
  string                  entry_name      [          $];
  int                     entry_at_word   [int unsigned];

  // Register model
  int unsigned            ctrl_m;
  int unsigned            thread_en_m;
  int unsigned            window_m;
  int unsigned            th_o_m;
  int unsigned            th_ih_m;
  int unsigned            queue_cap_m     [          4];
  longint unsigned        cycle_m;
  int unsigned            cycle_latch_m;
  longint unsigned        commit_m        [NUM_THREADS];
  int unsigned            commit_latch_m  [NUM_THREADS];

  // APB driver state for the next cycle and the transfer under way
  phase_e                 phase_next;
  logic            [11:0] addr_next;
  logic                   write_next;
  logic            [31:0] wdata_next;
  logic            [ 3:0] strb_next;
  logic                   rst_next;
  phase_e                 phase;
  bit                     expect_error;
  logic            [31:0] expect_rdata;
  bit                     orphan;
  logic            [31:0] last_rdata;
  bit                     last_error;

  function automatic void fail(string msg);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, msg);
  endfunction

  function automatic bit has_kind(kind_e kind, int index, output int unsigned offset);
    for (int i = 0; i < entries; i++) begin
      if (entry_kind[i] == kind && entry_index[i] == index) begin
        offset = entry_offset[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned offset_of(kind_e kind, int index);
    int unsigned offset;
    if (!has_kind(kind, index, offset)) begin
      $display("ERROR register kind %0d index %0d missing from the header", kind, index);
      $finish;
    end
    return offset;
  endfunction

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  function automatic void model_reset();
    for (int i = 0; i < entries; i++) begin
      unique case (entry_kind[i])
        KIND_CTRL:      ctrl_m = rks_hdr_reset(i);
        KIND_THREAD_EN: thread_en_m = rks_hdr_reset(i);
        KIND_WINDOW:    window_m = rks_hdr_reset(i);
        KIND_TH_O:      th_o_m = rks_hdr_reset(i);
        KIND_TH_IH:     th_ih_m = rks_hdr_reset(i);
        KIND_QUEUE_CAP: queue_cap_m[entry_index[i]] = rks_hdr_reset(i);
        default:        ;
      endcase
    end
    cycle_m       = 0;
    cycle_latch_m = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      commit_m[t]       = 0;
      commit_latch_m[t] = 0;
    end
  endfunction

  function automatic bit lookup(logic [11:0] addr, output int i);
    int unsigned word;
    word = {20'd0, addr[11:2], 2'b00};
    if (entry_at_word.exists(word)) begin
      i = entry_at_word[word];
      return 1'b1;
    end
    i = -1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    int i;
    int t;
    if (!lookup(addr, i)) begin
      return '0;
    end
    t = entry_index[i];
    unique case (entry_kind[i])
      KIND_ID:         return rks_hdr_reset(i);
      KIND_CTRL:       return ctrl_m;
      KIND_THREAD_EN:  return thread_en_m;
      KIND_WINDOW:     return window_m;
      KIND_TH_O:       return th_o_m;
      KIND_TH_IH:      return th_ih_m;
      KIND_STATUS:     return rks_hdr_status(susp_valid, 32'(susp_tid), drain, 32'(active));
      KIND_FREE:       return rks_hdr_free(32'(int_free), HAS_FP ? 32'(fp_free) : 0);
      KIND_QUEUE_CAP:  return queue_cap_m[t];
      KIND_CYCLE_LO:   return cycle_m[31:0];
      KIND_CYCLE_HI:   return cycle_latch_m;
      KIND_INT_OCC:    return 32'(int_occ[t]);
      KIND_FP_OCC:     return HAS_FP ? 32'(fp_occ[t]) : 0;
      KIND_ACC_LAST:   return 32'(acc_last[t]);
      KIND_SUSP_COUNT: return susp_count[t];
      KIND_COMMIT_LO:  return commit_m[t][31:0];
      KIND_COMMIT_HI:  return commit_latch_m[t];
      default:         return 'x;
    endcase
  endfunction

  function automatic bit model_write_ok(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    int i;
    if (!lookup(addr, i) || strb != 4'hF) begin
      return 1'b0;
    end
    unique case (entry_kind[i])
      KIND_CTRL, KIND_THREAD_EN, KIND_WINDOW, KIND_TH_O, KIND_TH_IH, KIND_QUEUE_CAP,
      KIND_CYCLE_LO, KIND_CYCLE_HI, KIND_COMMIT_LO, KIND_COMMIT_HI:
      return data >= rks_hdr_range_min(i) && data <= rks_hdr_range_max(i);
      default: return 1'b0;
    endcase
  endfunction

  // Count of the cycle: retired uops per thread
  function automatic int unsigned commits_of(int t);
    int unsigned n;
    n = 0;
    for (int s = 0; s < COMMIT_WIDTH; s++) begin
      if (commit[s].valid && !commit[s].trap && int'(commit[s].tid) == t) begin
        n++;
      end
    end
    return n;
  endfunction

  // Advance the model by the cycle that ends at this edge
  function automatic void model_edge();
    int i;
    bit write_done;
    bit read_capture;
    kind_e kind;
    int t;
    write_done   = (phase == PH_ACCESS) && !orphan && pwrite && !expect_error;
    read_capture = (phase == PH_SETUP) && !pwrite;
    kind         = KIND_ID;
    t            = 0;
    if (lookup(paddr, i)) begin
      kind = entry_kind[i];
      t    = entry_index[i];
    end else begin
      write_done   = 1'b0;
      read_capture = 1'b0;
    end

    if (read_capture && kind == KIND_CYCLE_LO) begin
      cycle_latch_m = cycle_m[63:32];
    end
    if (read_capture && kind == KIND_COMMIT_LO) begin
      commit_latch_m[t] = commit_m[t][63:32];
    end

    if (write_done && kind == KIND_CYCLE_LO) begin
      cycle_m[31:0] = pwdata;
    end else if (write_done && kind == KIND_CYCLE_HI) begin
      cycle_m[63:32] = pwdata;
    end else begin
      cycle_m++;
    end
    for (int u = 0; u < NUM_THREADS; u++) begin
      if (write_done && kind == KIND_COMMIT_LO && t == u) begin
        commit_m[u][31:0] = pwdata;
      end else if (write_done && kind == KIND_COMMIT_HI && t == u) begin
        commit_m[u][63:32] = pwdata;
      end else begin
        commit_m[u] += commits_of(u);
      end
    end

    if (write_done) begin
      unique case (kind)
        KIND_CTRL:      ctrl_m = pwdata;
        KIND_THREAD_EN: thread_en_m = pwdata;
        KIND_WINDOW:    window_m = pwdata;
        KIND_TH_O:      th_o_m = pwdata;
        KIND_TH_IH:     th_ih_m = pwdata;
        KIND_QUEUE_CAP: queue_cap_m[t] = pwdata;
        default:        ;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks in the middle of a cycle
  // ---------------------------------------------------------------------------
  function automatic void check_cfg();
    bit susp_en;
    bit icount_en;
    susp_en   = (ctrl_m & rks_hdr_ctrl(1, 0)) != 0;
    icount_en = (ctrl_m & rks_hdr_ctrl(0, 1)) != 0;
    if (cfg.susp_en !== susp_en || cfg.icount_en !== icount_en ||
        32'(cfg.thread_en) !== thread_en_m || 32'(cfg.window) !== window_m ||
        32'(cfg.th_o) !== th_o_m || 32'(cfg.th_ih) !== th_ih_m) begin
      fail($sformatf(
           "cfg_o susp %b icount %b thread_en %h window %0d th_o %0d th_ih %0d, expected %b %b %h %0d %0d %0d",
           cfg.susp_en,
           cfg.icount_en,
           cfg.thread_en,
           cfg.window,
           cfg.th_o,
           cfg.th_ih,
           susp_en,
           icount_en,
           thread_en_m,
           window_m,
           th_o_m,
           th_ih_m
           ));
    end
    for (int q = 0; q < NUM_IQ; q++) begin
      if (32'(cfg.queue_cap[q]) !== queue_cap_m[q]) begin
        fail($sformatf("cfg_o queue_cap[%0d] %0d, expected %0d", q, cfg.queue_cap[q], queue_cap_m[q]
             ));
      end
    end
  endfunction

  function automatic void check_apb();
    if (!rst_n) begin
      if (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== '0) begin
        fail("APB response in reset");
      end
      return;
    end
    if (phase == PH_ACCESS && !orphan) begin
      transfers++;
      if (pready !== 1'b1) begin
        fail($sformatf("pready low in the access phase at %h", paddr));
      end
      if (pslverr !== expect_error) begin
        fail($sformatf(
             "pslverr %b expected %b, %s %h data %h strb %h",
             pslverr,
             expect_error,
             pwrite ? "write" : "read",
             paddr,
             pwdata,
             pstrb
             ));
      end
      if (pslverr === 1'b1) begin
        error_responses++;
      end
      if (!pwrite && prdata !== expect_rdata) begin
        fail($sformatf("read %h returned %h, expected %h", paddr, prdata, expect_rdata));
      end
      last_rdata = prdata;
      last_error = pslverr;
    end else if (phase != PH_ACCESS) begin
      if (pready !== 1'b0 || pslverr !== 1'b0) begin
        fail($sformatf("pready %b pslverr %b outside an access phase", pready, pslverr));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle step
  // ---------------------------------------------------------------------------
  function automatic void random_inputs();
    active     = tmask_t'($urandom);
    drain      = 1'($urandom);
    susp_valid = 1'($urandom);
    susp_tid   = tid_t'($urandom_range(0, NUM_THREADS - 1));
    for (int t = 0; t < NUM_THREADS; t++) begin
      int_occ[t]    = PREG_CNT_W'($urandom);
      fp_occ[t]     = PREG_CNT_W'($urandom);
      acc_last[t]   = ACC_W'($urandom);
      susp_count[t] = $urandom;
    end
    for (int s = 0; s < COMMIT_WIDTH; s++) begin
      commit[s]       = '0;
      commit[s].valid = 1'($urandom);
      commit[s].tid   = tid_t'($urandom_range(0, NUM_THREADS - 1));
      commit[s].trap  = $urandom_range(0, 7) == 0;
      commit[s].pc    = {32'($urandom), 32'($urandom)};
    end
    int_free = PREG_CNT_W'($urandom);
    fp_free  = PREG_CNT_W'($urandom);
  endfunction

  // Drive the inputs of a new cycle
  function automatic void cycle_start();
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog: %0d cycles", cycle);
      $finish;
    end
    rst_n = rst_next;
    if (!rst_n) begin
      model_reset();
    end
    phase   = phase_next;
    psel    = phase != PH_IDLE;
    penable = phase == PH_ACCESS;
    paddr   = addr_next;
    pwrite  = write_next;
    pwdata  = wdata_next;
    pstrb   = write_next ? strb_next : 4'h0;
    pprot   = 3'($urandom);
    random_inputs();
    if (phase == PH_SETUP) begin
      expect_error = pwrite && !model_write_ok(paddr, pwdata, pstrb);
      expect_rdata = pwrite ? '0 : model_read(paddr);
    end
  endfunction

  // Run every cycle from one process, so that the sequences below only wait
  event stepped;
  bit   started;

  always @(posedge clk) begin
    if (started) begin
      if (rst_n) begin
        model_edge();
      end
      #1;
      cycle_start();
      #3;
      check_apb();
      check_cfg();
      ->stepped;
    end
  end

  task automatic step();
    @(stepped);
  endtask

  task automatic idle(int unsigned count);
    phase_next = PH_IDLE;
    repeat (count) step();
  endtask

  // One transfer; gap 0 starts the setup phase right after the previous access
  task automatic xfer(logic [11:0] addr, bit write, logic [31:0] data, logic [3:0] strb,
                      int unsigned gap = 0);
    idle(gap);
    addr_next  = addr;
    write_next = write;
    wdata_next = data;
    strb_next  = strb;
    phase_next = PH_SETUP;
    step();
    phase_next = PH_ACCESS;
    step();
    phase_next = PH_IDLE;
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] data, input int unsigned gap = 0);
    xfer(addr, 1'b0, '0, 4'h0, gap);
    data = last_rdata;
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data, int unsigned gap = 0);
    xfer(addr, 1'b1, data, 4'hF, gap);
  endtask

  // ---------------------------------------------------------------------------
  // Directed sequences
  // ---------------------------------------------------------------------------
  task automatic check_header();
    entries = rks_hdr_count();
    for (int i = 0; i < entries; i++) begin
      entry_offset.push_back(rks_hdr_offset(i));
      entry_kind.push_back(kind_e'(rks_hdr_kind(i)));
      entry_index.push_back(rks_hdr_index(i));
      entry_name.push_back(rks_hdr_name(i));
      if (entry_at_word.exists(rks_hdr_offset(i))) begin
        fail($sformatf("header offset %h used twice", rks_hdr_offset(i)));
      end
      entry_at_word[rks_hdr_offset(i)] = i;
    end
    if (rks_hdr_threads() != NUM_THREADS || rks_hdr_has_fp() != 32'(HAS_FP) ||
        rks_hdr_queues() != NUM_IQ) begin
      fail("header build sizes differ from the RTL build");
    end
    $display("INFO header lists %0d registers", entries);
  endtask

  // Reset value of every register the header gives one for, read back to back
  task automatic check_reset_values();
    for (int i = 0; i < entries; i++) begin
      logic [31:0] data;
      read(12'(entry_offset[i]), data);
      if (rks_hdr_has_reset(i) && data !== rks_hdr_reset(i)) begin
        fail($sformatf("%s reset value %h, header says %h", entry_name[i], data, rks_hdr_reset(i)));
      end
    end
  endtask

  // Access type of every register: legal values, range ends, read-only
  // writes and partial strobes
  task automatic check_access();
    for (int i = 0; i < entries; i++) begin
      logic [11:0] addr;
      int unsigned lo;
      int unsigned hi;
      addr = 12'(entry_offset[i]);
      lo   = rks_hdr_range_min(i);
      hi   = rks_hdr_range_max(i);
      xfer(addr, 1'b1, $urandom, 4'hF);
      xfer(addr, 1'b1, lo, 4'hF);
      xfer(addr, 1'b1, hi, 4'hF);
      if (lo > 0) begin
        xfer(addr, 1'b1, lo - 1, 4'hF);
      end
      if (hi < 32'hFFFF_FFFF) begin
        xfer(addr, 1'b1, hi + 1, 4'hF);
        xfer(addr, 1'b1, 32'hFFFF_FFFF, 4'hF);
      end
      xfer(addr, 1'b1, lo + (hi - lo) / 2, 4'($urandom_range(0, 14)));
      xfer(addr, 1'b1, lo + (hi - lo) / 3, 4'hF, $urandom_range(0, 2));
      xfer(addr, 1'b0, '0, 4'h0);
    end
  endtask

  // Every word address outside the map reads zero and refuses writes
  task automatic check_unmapped();
    int unsigned count;
    count = 0;
    for (int unsigned word = 0; word < 1024; word++) begin
      logic [11:0] addr;
      addr = 12'(word * 4);
      if (!entry_at_word.exists(32'(addr))) begin
        xfer(addr | 12'($urandom_range(0, 3)), 1'b0, '0, 4'h0);
        xfer(addr, 1'b1, $urandom, 4'hF);
        count++;
      end
    end
    $display("INFO %0d unmapped word addresses checked", count);
  endtask

  // Carry into the high word, and the high word latched by the low-word read
  task automatic check_counters();
    logic [31:0] low;
    logic [31:0] high;
    write(12'(offset_of(KIND_CYCLE_HI, 0)), 32'h0000_0007);
    write(12'(offset_of(KIND_CYCLE_LO, 0)), 32'hFFFF_FFF0);
    idle(20);
    read(12'(offset_of(KIND_CYCLE_LO, 0)), low);
    idle(5);
    read(12'(offset_of(KIND_CYCLE_HI, 0)), high);
    if (high !== 32'h0000_0008) begin
      fail($sformatf("cycle counter high word %h after the carry", high));
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      write(12'(offset_of(KIND_COMMIT_LO, t)), 32'hFFFF_FF00 + 32'($urandom_range(0, 200)));
      write(12'(offset_of(KIND_COMMIT_HI, t)), 32'hFFFF_FFFF);
      idle(60);
      read(12'(offset_of(KIND_COMMIT_LO, t)), low);
      read(12'(offset_of(KIND_COMMIT_HI, t)), high);
      read(12'(offset_of(KIND_COMMIT_HI, t)), high, 3);
    end
  endtask

  // Reset during a setup or access phase, then a transfer in the first cycle
  // after reset
  task automatic reset_in_transfer(bit in_access, int unsigned length);
    addr_next  = 12'(offset_of(KIND_WINDOW, 0));
    write_next = 1'b1;
    wdata_next = WINDOW_MIN + 1;
    strb_next  = 4'hF;
    phase_next = PH_SETUP;
    if (in_access) begin
      step();
      phase_next = PH_ACCESS;
    end
    rst_next = 1'b0;
    step();
    phase_next = PH_IDLE;
    repeat (length) step();
    rst_next = 1'b1;
    xfer(12'(offset_of(KIND_WINDOW, 0)), 1'b0, '0, 4'h0);
    xfer(12'(offset_of(KIND_CYCLE_LO, 0)), 1'b0, '0, 4'h0);
  endtask

  // A requester that stays in its access phase across reset completes one
  // cycle later with the data read in the first cycle
  task automatic orphan_access();
    logic [31:0] expected;
    addr_next  = 12'(offset_of(KIND_TH_O, 0));
    write_next = 1'b0;
    phase_next = PH_SETUP;
    step();
    phase_next = PH_ACCESS;
    rst_next   = 1'b0;
    orphan     = 1'b1;
    repeat (2) step();
    rst_next = 1'b1;
    step();
    if (pready !== 1'b0) begin
      fail("pready high in the first access cycle with no setup seen");
    end
    expected = th_o_m;
    step();
    if (pready !== 1'b1 || prdata !== expected || pslverr !== 1'b0) begin
      fail($sformatf("access without setup: pready %b data %h", pready, prdata));
    end
    orphan     = 1'b0;
    phase_next = PH_IDLE;
    step();
  endtask

  // Random transfers over the map, with resets in mid-traffic
  task automatic random_traffic(int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      logic        [11:0] addr;
      logic        [31:0] data;
      int                 i;
      int unsigned        pick;
      pick = $urandom_range(0, 99);
      if (pick < 85) begin
        i    = $urandom_range(0, entries - 1);
        addr = 12'(entry_offset[i]);
        data = rks_hdr_range_min(i) + $urandom_range(0, 300);
        if (data > rks_hdr_range_max(i) || $urandom_range(0, 3) == 0) begin
          data = $urandom;
        end
      end else begin
        addr = 12'($urandom);
        data = $urandom;
      end
      if (pick == 99 && n > 0) begin
        reset_in_transfer($urandom_range(0, 1), $urandom_range(0, 3));
      end else begin
        xfer(addr, 1'($urandom), data, ($urandom_range(0, 15) == 0) ? 4'($urandom) : 4'hF,
             ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 3));
      end
    end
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
    transfers       = 0;
    error_responses = 0;
    orphan          = 1'b0;
    phase           = PH_IDLE;
    phase_next      = PH_IDLE;
    addr_next       = '0;
    write_next      = 1'b0;
    wdata_next      = '0;
    strb_next       = '0;
    rst_n           = 1'b0;
    rst_next        = 1'b0;
    random_inputs();
    check_header();
    model_reset();

    // Reset, then a transfer in the first cycle after it
    started = 1'b1;
    repeat (3) step();
    rst_next = 1'b1;
    $display("INFO reset values");
    check_reset_values();
    $display("INFO access types and ranges");
    check_access();
    $display("INFO unmapped addresses");
    check_unmapped();
    $display("INFO 64-bit counters");
    check_counters();
    $display("INFO reset in mid-transfer");
    reset_in_transfer(1'b0, 0);
    reset_in_transfer(1'b1, 0);
    reset_in_transfer(1'b1, 3);
    check_reset_values();
    orphan_access();
    $display("INFO random transfers");
    random_traffic(8000);
    idle(4);

    $display("INFO %0d transfers checked, %0d with PSLVERR, %0d cycles", transfers,
             error_responses, cycle);
    if (transfers < 10000 || error_responses < 1000) begin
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
