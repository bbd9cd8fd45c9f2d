// Machine-mode trap and FP CSRs of one thread

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_rob_csr
  import rks_pkg::*;
  import rks_rob_pkg::*;
#(
    parameter int unsigned HART_ID = 0
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic    [          2:0] irq_i,
    input  logic                    access_i,
    input  logic    [         11:0] addr_i,
    input  csr_op_e                 op_i,
    input  xlen_t                   operand_i,
    input  logic                    write_i,
    output xlen_t                   rdata_o,
    output logic                    illegal_o,
    input  logic                    trap_i,
    input  xlen_t                   trap_cause_i,
    // mepc bit 0 is always zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  xlen_t                   trap_epc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  xlen_t                   trap_tval_i,
    input  logic                    mret_i,
    input  logic    [CMT_CNT_W-1:0] retire_i,
    input  logic    [          4:0] fflags_i,
    input  logic                    fp_dirty_i,
    output xlen_t                   mtvec_o,
    output xlen_t                   mepc_o,
    output fp_csr_t                 fp_csr_o,
    output logic    [          2:0] irq_taken_o
);

  localparam int unsigned MIE_BIT = 3;
  localparam int unsigned MPIE_BIT = 7;
  localparam int unsigned MSIP_BIT = 3;
  localparam int unsigned MTIP_BIT = 7;
  localparam int unsigned MEIP_BIT = 11;
  localparam xlen_t MISA_FULL = 64'h8000_0000_0000_112D;  // RV64 A C D F I M
  localparam xlen_t MISA_INT = 64'h8000_0000_0000_1105;  // RV64 A C I M
  localparam xlen_t MISA = HAS_FP ? MISA_FULL : MISA_INT;
  localparam int unsigned INSTRET_LOW_W = CMT_CNT_W;
  localparam int unsigned INSTRET_HIGH_W = XLEN - INSTRET_LOW_W;

  logic                       mie_q;
  logic                       mpie_q;
  logic  [               1:0] fs_q;
  xlen_t                      mtvec_q;
  xlen_t                      mepc_q;
  xlen_t                      mcause_q;
  xlen_t                      mtval_q;
  xlen_t                      mscratch_q;
  logic  [               2:0] irq_en_q;  // MEIE, MSIE, MTIE
  logic  [               4:0] fflags_q;
  logic  [               2:0] frm_q;
  xlen_t                      mcycle_q;
  xlen_t                      minstret_q;
  logic  [     CMT_CNT_W-1:0] retire_q;
  logic                       instret_skip_q;
  logic  [INSTRET_HIGH_W-1:0] instret_high_inc_q;

  logic                       mie_d;
  logic                       mpie_d;
  logic  [               1:0] fs_d;
  xlen_t                      mtvec_d;
  xlen_t                      mepc_d;
  xlen_t                      mcause_d;
  xlen_t                      mtval_d;
  xlen_t                      mscratch_d;
  logic  [               2:0] irq_en_d;
  logic  [               4:0] fflags_d;
  logic  [               2:0] frm_d;
  xlen_t                      mcycle_d;
  xlen_t                      minstret_d;
  logic                       instret_skip_d;
  logic  [     CMT_CNT_W-1:0] retire_count;
  logic  [INSTRET_HIGH_W-1:0] instret_high_inc_d;

  xlen_t                      mstatus;
  xlen_t                      mip;
  xlen_t                      mie;
  logic                       fp_ok;
  logic                       known;
  logic                       read_only;
  logic                       fp_csr;
  xlen_t                      wdata;
  logic                       do_write;
  xlen_t                      instret_sum;

  // Count retirements a cycle late from a registered count, because the
  // count settles at the end of the commit select. Reads and the next value
  // both take the pending count, so minstret reads exactly. The pending count
  // is added to the low bits only, and its carry selects the upper bits or
  // their increment, which is kept in flops to leave no carry chain on the
  // read path.
  always_comb begin
    logic [INSTRET_LOW_W:0] instret_low;
    instret_low = {1'b0, minstret_q[INSTRET_LOW_W-1:0]} + (INSTRET_LOW_W + 1)'(retire_count);
    instret_sum[INSTRET_LOW_W-1:0] = instret_low[INSTRET_LOW_W-1:0];
    if (instret_low[INSTRET_LOW_W]) begin
      instret_sum[XLEN-1:INSTRET_LOW_W] = instret_high_inc_q;
    end else begin
      instret_sum[XLEN-1:INSTRET_LOW_W] = minstret_q[XLEN-1:INSTRET_LOW_W];
    end
  end

  // Leave out the retirement of the uop that wrote minstret. It is the
  // thread's next retirement, alone, because the write is serializing.
  assign retire_count = instret_skip_q ? '0 : retire_q;

  always_comb begin
    instret_skip_d = instret_skip_q;
    if ((retire_q != '0) || trap_i) begin
      instret_skip_d = 1'b0;
    end
    if (do_write && (addr_i == CSR_MINSTRET)) begin
      instret_skip_d = 1'b1;
    end
  end

  // Increment the upper bits of the sum, not of minstret_d. After a write of
  // minstret the increment is stale for one cycle, in which the pending
  // count is zero because no retirement meets the write.
  assign instret_high_inc_d = instret_sum[XLEN-1:INSTRET_LOW_W] + 1'b1;

  // Assemble composite CSRs
  always_comb begin
    mstatus           = '0;
    mstatus[MIE_BIT]  = mie_q;
    mstatus[MPIE_BIT] = mpie_q;
    mstatus[12:11]    = 2'b11;
    mstatus[14:13]    = fs_q;
    mstatus[XLEN-1]   = (fs_q == 2'b11);
    mip               = '0;
    mip[MEIP_BIT]     = irq_i[2];
    mip[MSIP_BIT]     = irq_i[1];
    mip[MTIP_BIT]     = irq_i[0];
    mie               = '0;
    mie[MEIP_BIT]     = irq_en_q[2];
    mie[MSIP_BIT]     = irq_en_q[1];
    mie[MTIP_BIT]     = irq_en_q[0];
  end

  // Decode and read the addressed CSR
  always_comb begin
    fp_ok   = HAS_FP && (fs_q != 2'b00);
    fp_csr  = 1'b0;
    known   = 1'b1;
    rdata_o = '0;
    unique case (addr_i)
      CSR_FFLAGS: begin
        fp_csr  = 1'b1;
        rdata_o = XLEN'(fflags_q);
      end
      CSR_FRM: begin
        fp_csr  = 1'b1;
        rdata_o = XLEN'(frm_q);
      end
      CSR_FCSR: begin
        fp_csr  = 1'b1;
        rdata_o = XLEN'({frm_q, fflags_q});
      end
      CSR_MSTATUS:               rdata_o = mstatus;
      CSR_MISA:                  rdata_o = MISA;
      CSR_MIE:                   rdata_o = mie;
      CSR_MTVEC:                 rdata_o = mtvec_q;
      CSR_MSCRATCH:              rdata_o = mscratch_q;
      CSR_MEPC:                  rdata_o = mepc_q;
      CSR_MCAUSE:                rdata_o = mcause_q;
      CSR_MTVAL:                 rdata_o = mtval_q;
      CSR_MIP:                   rdata_o = mip;
      CSR_MCYCLE, CSR_CYCLE:     rdata_o = mcycle_q;
      CSR_MINSTRET, CSR_INSTRET: rdata_o = instret_sum;
      CSR_MHARTID:               rdata_o = XLEN'(HART_ID);
      default:                   known = 1'b0;
    endcase
    read_only = (addr_i[11:10] == 2'b11);
    illegal_o = !known || (write_i && read_only) || (fp_csr && !fp_ok);
    if (!fp_ok && fp_csr) begin
      rdata_o = '0;
    end
  end

  // Form the write value
  always_comb begin
    unique case (op_i)
      CSR_RS:  wdata = rdata_o | operand_i;
      CSR_RC:  wdata = rdata_o & ~operand_i;
      default: wdata = operand_i;
    endcase
    do_write = access_i && write_i && !illegal_o;
  end

  // Update state from writes, traps and commits
  always_comb begin
    mie_d      = mie_q;
    mpie_d     = mpie_q;
    fs_d       = fs_q;
    mtvec_d    = mtvec_q;
    mepc_d     = mepc_q;
    mcause_d   = mcause_q;
    mtval_d    = mtval_q;
    mscratch_d = mscratch_q;
    irq_en_d   = irq_en_q;
    fflags_d   = fflags_q | fflags_i;
    frm_d      = frm_q;
    mcycle_d   = mcycle_q + 1'b1;
    minstret_d = instret_sum;
    if (HAS_FP && (fp_dirty_i || (fflags_i != '0))) begin
      fs_d = 2'b11;
    end

    if (do_write) begin
      unique case (addr_i)
        CSR_FFLAGS: begin
          fflags_d = wdata[4:0];
          fs_d     = 2'b11;
        end
        CSR_FRM: begin
          frm_d = wdata[2:0];
          fs_d  = 2'b11;
        end
        CSR_FCSR: begin
          fflags_d = wdata[4:0];
          frm_d    = wdata[7:5];
          fs_d     = 2'b11;
        end
        CSR_MSTATUS: begin
          mie_d  = wdata[MIE_BIT];
          mpie_d = wdata[MPIE_BIT];
          fs_d   = HAS_FP ? wdata[14:13] : 2'b00;
        end
        CSR_MIE:      irq_en_d = {wdata[MEIP_BIT], wdata[MSIP_BIT], wdata[MTIP_BIT]};
        CSR_MTVEC:    mtvec_d = {wdata[XLEN-1:2], 2'b00};
        CSR_MSCRATCH: mscratch_d = wdata;
        CSR_MEPC:     mepc_d = {wdata[XLEN-1:1], 1'b0};
        CSR_MCAUSE:   mcause_d = wdata;
        CSR_MTVAL:    mtval_d = wdata;
        CSR_MCYCLE:   mcycle_d = wdata;
        CSR_MINSTRET: minstret_d = wdata;
        default:      ;
      endcase
    end

    if (trap_i) begin
      mepc_d   = {trap_epc_i[XLEN-1:1], 1'b0};
      mcause_d = trap_cause_i;
      mtval_d  = trap_tval_i;
      mpie_d   = mie_q;
      mie_d    = 1'b0;
    end else if (mret_i) begin
      mie_d  = mpie_q;
      mpie_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mie_q              <= 1'b0;
      mpie_q             <= 1'b0;
      fs_q               <= 2'b00;
      mtvec_q            <= '0;
      mepc_q             <= '0;
      mcause_q           <= '0;
      mtval_q            <= '0;
      mscratch_q         <= '0;
      irq_en_q           <= '0;
      fflags_q           <= '0;
      frm_q              <= '0;
      mcycle_q           <= '0;
      minstret_q         <= '0;
      retire_q           <= '0;
      instret_skip_q     <= 1'b0;
      instret_high_inc_q <= INSTRET_HIGH_W'(1);
    end else begin
      mie_q              <= mie_d;
      mpie_q             <= mpie_d;
      fs_q               <= fs_d;
      mtvec_q            <= mtvec_d;
      mepc_q             <= mepc_d;
      mcause_q           <= mcause_d;
      mtval_q            <= mtval_d;
      mscratch_q         <= mscratch_d;
      irq_en_q           <= irq_en_d;
      fflags_q           <= HAS_FP ? fflags_d : '0;
      frm_q              <= HAS_FP ? frm_d : '0;
      mcycle_q           <= mcycle_d;
      minstret_q         <= minstret_d;
      retire_q           <= retire_i;
      instret_skip_q     <= instret_skip_d;
      instret_high_inc_q <= instret_high_inc_d;
    end
  end

  assign mtvec_o     = mtvec_q;
  assign mepc_o      = mepc_q;
  assign fp_csr_o    = '{off: (fs_q == 2'b00), frm: frm_q};
  assign irq_taken_o = (irq_i & irq_en_q) & {3{mie_q}};

  // Check that a CSR write never meets a trap or mret of the thread
  `RKS_ASSERT_INV(a_csr_write_alone, !(do_write && (trap_i || mret_i)))
  `RKS_ASSERT_INV(a_csr_trap_or_mret, !(trap_i && mret_i))
  // Check that a CSR write never meets a retirement of the thread, since the
  // write drops the pending count of the cycle before but not this one
  `RKS_ASSERT_INV(a_csr_write_no_retire, !(do_write && (retire_i != '0)))
  // Check that the uop that wrote minstret retires alone
  `RKS_ASSERT_INV(a_instret_skip_alone, !instret_skip_q || (retire_q <= CMT_CNT_W'(1)))
  // Check the kept increment wherever a pending count can carry into it
  `RKS_ASSERT_INV(
      a_instret_high_inc,
      (retire_q == '0) || (instret_high_inc_q == minstret_q[XLEN-1:INSTRET_LOW_W] + 1'b1))

endmodule
