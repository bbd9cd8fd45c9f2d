// Ready bits and load-dependency vectors of one register class

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_prf_ready
  import rks_pkg::*;
#(
    parameter int unsigned NUM_REGS = NUM_PREG_INT,
    parameter reg_class_e  RCLASS   = RC_INT,
    parameter int unsigned NUM_SET  = 4,
    parameter int unsigned NUM_READ = 12
) (
    input  logic                        clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  wakeup_t  [     NUM_SET-1:0] wake_i,
    input  ldvec_t                      ld_clear_i,
    input  ldvec_t                      ld_cancel_i,
    input  pr_t      [RENAME_WIDTH-1:0] ds_dst_i,
    input  preg_t    [    NUM_READ-1:0] raddr_i,
    output src_rdy_t [    NUM_READ-1:0] rdata_o
);

  logic   [NUM_REGS-1:0] ready_q;
  ldvec_t [NUM_REGS-1:0] ldvec_q;

  for (genvar r = 0; r < NUM_REGS; r++) begin : g_entry
    logic   ready_d;
    ldvec_t ldvec_d;

    always_comb begin
      // Apply the masks of the cycle to the stored state
      ready_d = ready_q[r];
      ldvec_d = ldvec_q[r] & ~ld_clear_i;
      if ((ldvec_q[r] & ld_cancel_i) != '0) begin
        ready_d = 1'b0;
        ldvec_d = '0;
      end

      // Record wakeups; one carrying a cancelled slot leaves the entry empty
      for (int w = 0; w < NUM_SET; w++) begin
        if (wake_i[w].valid && (wake_i[w].rclass == RCLASS) && (wake_i[w].preg == preg_t'(r))) begin
          if ((wake_i[w].ldvec & ld_cancel_i) != '0) begin
            ready_d = 1'b0;
            ldvec_d = '0;
          end else begin
            ready_d = 1'b1;
            ldvec_d = wake_i[w].ldvec & ~ld_clear_i;
          end
        end
      end

      // Clear new destinations at DS
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        if (ds_dst_i[k].valid && (ds_dst_i[k].rclass == RCLASS) &&
            (ds_dst_i[k].preg == preg_t'(r))) begin
          ready_d = 1'b0;
          ldvec_d = '0;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q[r] <= 1'b1;
        ldvec_q[r] <= '0;
      end else begin
        ready_q[r] <= ready_d;
        ldvec_q[r] <= ldvec_d;
      end
    end

    `RKS_ASSERT_INV(EmptyWhenNotReady, ready_q[r] || (ldvec_q[r] == '0))
  end

  // Read with the masks of the cycle applied
  always_comb begin
    for (int p = 0; p < NUM_READ; p++) begin
      rdata_o[p] = '0;
      if (int'(raddr_i[p]) < NUM_REGS) begin
        rdata_o[p].ready = ready_q[raddr_i[p]] && ((ldvec_q[raddr_i[p]] & ld_cancel_i) == '0);
        rdata_o[p].ldvec = rdata_o[p].ready ? (ldvec_q[raddr_i[p]] & ~ld_clear_i) : '0;
      end
    end
  end

endmodule
