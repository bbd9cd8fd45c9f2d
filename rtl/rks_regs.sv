// APB register bank

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_regs
  import rks_pkg::*;
(
    input  logic                                       clk_i,
    // The assertions sample the asynchronous reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic    [            11:0]                 paddr_i,
    input  logic                                       psel_i,
    input  logic                                       penable_i,
    input  logic                                       pwrite_i,
    input  logic    [            31:0]                 pwdata_i,
    input  logic    [             3:0]                 pstrb_i,
    // Protection attributes are not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [             2:0]                 pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [            31:0]                 prdata_o,
    output logic                                       pready_o,
    output logic                                       pslverr_o,
    output cfg_t                                       cfg_o,
    input  tmask_t                                     active_i,
    input  logic                                       drain_i,
    input  logic                                       susp_valid_i,
    input  tid_t                                       susp_tid_i,
    input  logic    [ NUM_THREADS-1:0][PREG_CNT_W-1:0] int_occ_i,
    input  logic    [ NUM_THREADS-1:0][PREG_CNT_W-1:0] fp_occ_i,
    input  logic    [ NUM_THREADS-1:0][     ACC_W-1:0] acc_last_i,
    input  logic    [ NUM_THREADS-1:0][          31:0] susp_count_i,
    // Only the thread, trap flag and valid of a commit slot are counted
    /* verilator lint_off UNUSEDSIGNAL */
    input  commit_t [COMMIT_WIDTH-1:0]                 commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [  PREG_CNT_W-1:0]                 int_free_i,
    input  logic    [  PREG_CNT_W-1:0]                 fp_free_i
);

  // Register offsets
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CTRL = 12'h004;
  localparam logic [11:0] ADDR_THREAD_EN = 12'h008;
  localparam logic [11:0] ADDR_WINDOW = 12'h00C;
  localparam logic [11:0] ADDR_TH_O = 12'h010;
  localparam logic [11:0] ADDR_TH_IH = 12'h014;
  localparam logic [11:0] ADDR_STATUS = 12'h018;
  localparam logic [11:0] ADDR_FREE = 12'h01C;
  localparam logic [11:0] ADDR_QUEUE_CAP = 12'h020;
  localparam logic [11:0] ADDR_CYCLE_LO = 12'h030;
  localparam logic [11:0] ADDR_CYCLE_HI = 12'h034;
  localparam logic [11:0] ADDR_THREAD = 12'h100;
  localparam int unsigned THREAD_STRIDE = 'h40;
  localparam logic [3:0] TH_INT_OCC = 4'h0;
  localparam logic [3:0] TH_FP_OCC = 4'h1;
  localparam logic [3:0] TH_ACC_LAST = 4'h2;
  localparam logic [3:0] TH_SUSP_COUNT = 4'h3;
  localparam logic [3:0] TH_COMMIT_LO = 4'h4;
  localparam logic [3:0] TH_COMMIT_HI = 4'h5;

  // Identification and reset values
  localparam logic [15:0] IDENT = 16'h524B;
  localparam logic [1:0] CTRL_RESET = 2'b10;
  localparam int unsigned QUEUE_CAP_INIT = (QUEUE_CAP_RESET < IQ_SIZE) ? QUEUE_CAP_RESET : IQ_SIZE;
  localparam logic [31:0] ID_VALUE = {IDENT, 7'd0, HAS_FP, 4'd0, 4'(NUM_THREADS)};
  localparam int unsigned COMMIT_CNT_W = $clog2(COMMIT_WIDTH + 1);

  if (NUM_THREADS > 4 || THREAD_STRIDE * NUM_THREADS > 'h100) begin : g_bad_threads
    $error("rks_regs: the per-thread blocks hold at most four threads");
  end

  typedef struct packed {
    logic                   ctrl;
    logic                   thread_en;
    logic                   window;
    logic                   th_o;
    logic                   th_ih;
    logic [NUM_IQ-1:0]      queue_cap;
    logic                   cycle_lo;
    logic                   cycle_hi;
    logic [NUM_THREADS-1:0] commit_lo;
    logic [NUM_THREADS-1:0] commit_hi;
  } write_sel_t;

  // Configuration registers
  logic                                           susp_en_q;
  logic                                           icount_en_q;
  tmask_t                                         thread_en_q;
  logic       [   WINDOW_W-1:0]                   window_q;
  logic       [            7:0]                   th_o_q;
  logic       [            7:0]                   th_ih_q;
  logic       [     NUM_IQ-1:0][    IQ_CNT_W-1:0] queue_cap_q;

  // Counters and the high words latched by a low-word read
  logic       [           63:0]                   cycle_q;
  logic       [           31:0]                   cycle_hi_latch_q;
  logic       [NUM_THREADS-1:0][            63:0] commit_q;
  logic       [NUM_THREADS-1:0][            31:0] commit_hi_latch_q;
  logic       [NUM_THREADS-1:0][COMMIT_CNT_W-1:0] commit_inc;

  // APB
  logic                                           pready_q;
  logic                                           pslverr_q;
  logic       [           31:0]                   prdata_q;
  logic                                           capture;
  logic                                           access_done;
  logic                                           write_ok;
  logic       [           31:0]                   rdata;
  logic                                           mapped;
  logic                                           writable;
  logic                                           in_range;
  logic                                           write_error;
  write_sel_t                                     sel;
  logic                                           cycle_lo_read;
  logic       [NUM_THREADS-1:0]                   commit_lo_read;
  logic       [            1:0]                   thread;
  logic       [            3:0]                   thread_reg;

  // Phases: the read data and the error are registered at the end of the
  // setup phase, so pready is high in the first access cycle. An access phase
  // with no setup seen (after a reset) completes one cycle later.
  assign access_done = psel_i && penable_i && pready_q;
  assign capture     = psel_i && !access_done;

  assign thread      = paddr_i[7:6];
  assign thread_reg  = paddr_i[5:2];

  // Decode the address
  always_comb begin
    rdata          = '0;
    mapped         = 1'b0;
    writable       = 1'b0;
    in_range       = 1'b0;
    sel            = '0;
    cycle_lo_read  = 1'b0;
    commit_lo_read = '0;

    if (paddr_i[11:8] == ADDR_THREAD[11:8]) begin
      for (int unsigned t = 0; t < NUM_THREADS; t++) begin
        if (32'(thread) == t) begin
          mapped = 1'b1;
          unique case (thread_reg)
            TH_INT_OCC:    rdata = 32'(int_occ_i[t]);
            TH_FP_OCC:     rdata = HAS_FP ? 32'(fp_occ_i[t]) : '0;
            TH_ACC_LAST:   rdata = 32'(acc_last_i[t]);
            TH_SUSP_COUNT: rdata = susp_count_i[t];
            TH_COMMIT_LO: begin
              rdata             = commit_q[t][31:0];
              writable          = 1'b1;
              in_range          = 1'b1;
              sel.commit_lo[t]  = 1'b1;
              commit_lo_read[t] = 1'b1;
            end
            TH_COMMIT_HI: begin
              rdata            = commit_hi_latch_q[t];
              writable         = 1'b1;
              in_range         = 1'b1;
              sel.commit_hi[t] = 1'b1;
            end
            default:       mapped = 1'b0;
          endcase
        end
      end
    end else if (paddr_i[11:8] == 4'h0) begin
      mapped = 1'b1;
      unique case ({
        paddr_i[7:2], 2'b00
      })
        ADDR_ID[7:0]: rdata = ID_VALUE;
        ADDR_CTRL[7:0]: begin
          rdata    = {30'd0, icount_en_q, susp_en_q};
          writable = 1'b1;
          in_range = pwdata_i <= 32'd3;
          sel.ctrl = 1'b1;
        end
        ADDR_THREAD_EN[7:0]: begin
          rdata         = 32'(thread_en_q);
          writable      = 1'b1;
          in_range      = (pwdata_i != '0) && (pwdata_i < (32'd1 << NUM_THREADS));
          sel.thread_en = 1'b1;
        end
        ADDR_WINDOW[7:0]: begin
          rdata      = 32'(window_q);
          writable   = 1'b1;
          in_range   = (pwdata_i >= WINDOW_MIN) && (pwdata_i <= WINDOW_MAX);
          sel.window = 1'b1;
        end
        ADDR_TH_O[7:0]: begin
          rdata    = 32'(th_o_q);
          writable = 1'b1;
          in_range = pwdata_i <= 32'd255;
          sel.th_o = 1'b1;
        end
        ADDR_TH_IH[7:0]: begin
          rdata     = 32'(th_ih_q);
          writable  = 1'b1;
          in_range  = pwdata_i <= 32'd255;
          sel.th_ih = 1'b1;
        end
        ADDR_STATUS[7:0]: begin
          rdata[0]     = susp_valid_i;
          rdata[5:4]   = 2'(susp_tid_i);
          rdata[8]     = drain_i;
          rdata[19:16] = 4'(active_i);
        end
        ADDR_FREE[7:0]: begin
          rdata[15:0]  = 16'(int_free_i);
          rdata[31:16] = HAS_FP ? 16'(fp_free_i) : '0;
        end
        ADDR_QUEUE_CAP[7:0], ADDR_QUEUE_CAP[7:0] + 8'h4, ADDR_QUEUE_CAP[7:0] + 8'h8,
        ADDR_QUEUE_CAP[7:0] + 8'hC: begin
          if (32'(paddr_i[3:2]) < NUM_IQ) begin
            rdata                       = 32'(queue_cap_q[paddr_i[3:2]]);
            writable                    = 1'b1;
            in_range                    = (pwdata_i != '0) && (pwdata_i <= IQ_SIZE);
            sel.queue_cap[paddr_i[3:2]] = 1'b1;
          end else begin
            mapped = 1'b0;
          end
        end
        ADDR_CYCLE_LO[7:0]: begin
          rdata         = cycle_q[31:0];
          writable      = 1'b1;
          in_range      = 1'b1;
          sel.cycle_lo  = 1'b1;
          cycle_lo_read = 1'b1;
        end
        ADDR_CYCLE_HI[7:0]: begin
          rdata        = cycle_hi_latch_q;
          writable     = 1'b1;
          in_range     = 1'b1;
          sel.cycle_hi = 1'b1;
        end
        default:      mapped = 1'b0;
      endcase
    end

    if (!mapped) begin
      rdata = '0;
    end
  end

  // Refuse unmapped, read-only, out-of-range and partial writes
  assign write_error = pwrite_i && !(mapped && writable && in_range && (pstrb_i == 4'hF));
  assign write_ok    = access_done && pwrite_i && !write_error;

  // APB response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= capture;
      pslverr_q <= capture && write_error;
      prdata_q  <= (capture && !pwrite_i) ? rdata : '0;
    end
  end

  // Configuration registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      susp_en_q   <= CTRL_RESET[0];
      icount_en_q <= CTRL_RESET[1];
      thread_en_q <= '1;
      window_q    <= WINDOW_W'(WINDOW_RESET);
      th_o_q      <= 8'(TH_O_RESET);
      th_ih_q     <= 8'(TH_IH_RESET);
      for (int unsigned q = 0; q < NUM_IQ; q++) begin
        queue_cap_q[q] <= IQ_CNT_W'(QUEUE_CAP_INIT);
      end
    end else if (write_ok) begin
      if (sel.ctrl) begin
        susp_en_q   <= pwdata_i[0];
        icount_en_q <= pwdata_i[1];
      end
      if (sel.thread_en) begin
        thread_en_q <= pwdata_i[NUM_THREADS-1:0];
      end
      if (sel.window) begin
        window_q <= pwdata_i[WINDOW_W-1:0];
      end
      if (sel.th_o) begin
        th_o_q <= pwdata_i[7:0];
      end
      if (sel.th_ih) begin
        th_ih_q <= pwdata_i[7:0];
      end
      for (int unsigned q = 0; q < NUM_IQ; q++) begin
        if (sel.queue_cap[q]) begin
          queue_cap_q[q] <= pwdata_i[IQ_CNT_W-1:0];
        end
      end
    end
  end

  // Count retired uops of each thread, leaving out trap slots
  always_comb begin
    for (int unsigned t = 0; t < NUM_THREADS; t++) begin
      commit_inc[t] = '0;
      for (int unsigned s = 0; s < COMMIT_WIDTH; s++) begin
        if (commit_i[s].valid && !commit_i[s].trap && (32'(commit_i[s].tid) == t)) begin
          commit_inc[t] = commit_inc[t] + COMMIT_CNT_W'(1);
        end
      end
    end
  end

  // Counters. A written word replaces the count of that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q           <= '0;
      cycle_hi_latch_q  <= '0;
      commit_q          <= '0;
      commit_hi_latch_q <= '0;
    end else begin
      if (write_ok && sel.cycle_lo) begin
        cycle_q[31:0] <= pwdata_i;
      end else if (write_ok && sel.cycle_hi) begin
        cycle_q[63:32] <= pwdata_i;
      end else begin
        cycle_q <= cycle_q + 64'd1;
      end
      if (capture && !pwrite_i && cycle_lo_read) begin
        cycle_hi_latch_q <= cycle_q[63:32];
      end

      for (int unsigned t = 0; t < NUM_THREADS; t++) begin
        if (write_ok && sel.commit_lo[t]) begin
          commit_q[t][31:0] <= pwdata_i;
        end else if (write_ok && sel.commit_hi[t]) begin
          commit_q[t][63:32] <= pwdata_i;
        end else begin
          commit_q[t] <= commit_q[t] + 64'(commit_inc[t]);
        end
        if (capture && !pwrite_i && commit_lo_read[t]) begin
          commit_hi_latch_q[t] <= commit_q[t][63:32];
        end
      end
    end
  end

  // Outputs
  assign prdata_o  = prdata_q;
  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;

  always_comb begin
    cfg_o           = '0;
    cfg_o.susp_en   = susp_en_q;
    cfg_o.icount_en = icount_en_q;
    cfg_o.thread_en = thread_en_q;
    cfg_o.window    = window_q;
    cfg_o.th_o      = th_o_q;
    cfg_o.th_ih     = th_ih_q;
    cfg_o.queue_cap = queue_cap_q;
  end

  // APB protocol and register ranges
  `RKS_ASSERT_INV(ApbEnableWithSelect, !penable_i || psel_i)
  `RKS_ASSERT(ApbSetupThenAccess, (psel_i && !penable_i) |=> (psel_i && penable_i))
  `RKS_ASSERT(ApbStableInAccess, (psel_i && penable_i && $past(psel_i)) |-> ($stable(paddr_i)
                                 && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i)))
  `RKS_ASSERT_INV(ApbErrorWithReady, !pslverr_o || pready_o)
  `RKS_ASSERT_INV(ThreadEnableNotZero, thread_en_q != '0)
  `RKS_ASSERT_INV(WindowInRange, (32'(window_q) >= WINDOW_MIN) && (32'(window_q) <= WINDOW_MAX))

endmodule
