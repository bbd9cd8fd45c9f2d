// Read needs of queue entries and their fit to the lent ports

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_iq_need
  import rks_pkg::*;
#(
    parameter int unsigned NUM_QPORTS = 2
) (
    input logic clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Entry view
    input logic [IQ_SIZE-1:0][2:0] src_valid_i,
    input logic [IQ_SIZE-1:0][2:0] src_fp_i,
    input logic [IQ_SIZE-1:0][2:0] byp1_i,
    input logic [IQ_SIZE-1:0][2:0] byp2_i,
    input logic [IQ_SIZE-1:0]      is_store_i,
    input logic [IQ_SIZE-1:0]      is_fp_i,
    input logic [IQ_SIZE-1:0]      is_alu_i,
    input logic [IQ_SIZE-1:0]      port_idx_i,

    // Ready parts apart from the write-slot, fill and divider gates, and
    // requests apart from the read ports, killed entries left out
    input logic [IQ_SIZE-1:0] a_live_i,
    input logic [IQ_SIZE-1:0] b_live_i,
    input logic [IQ_SIZE-1:0] a_req_i,

    // Ports lent in this cycle
    input logic [NUM_QPORTS-1:0][1:0] alu_lent_i,
    input logic [NUM_QPORTS-1:0][1:0] loan_int_i,
    input logic [NUM_QPORTS-1:0][1:0] loan_fp_i,

    output logic [IQ_SIZE-1:0][2:0] need_a_o,
    output logic [IQ_SIZE-1:0][2:0] need_b_o,
    output logic [IQ_SIZE-1:0]      fit_a_o,
    output logic [IQ_SIZE-1:0]      fit_b_o,

    // Estimates for the next cycle's loans
    output logic [NUM_QPORTS-1:0][1:0] dem_int_o,
    output logic [NUM_QPORTS-1:0][1:0] dem_fp_o,
    output logic [NUM_QPORTS-1:0][1:0] busy_o,

    // An ALU uop requests but needs a port lent away
    output logic [NUM_QPORTS-1:0] wait_o
);

  localparam int unsigned NumSrc = 3;
  localparam int unsigned CntW = 2;

  typedef logic [CntW-1:0] cnt_t;

  // Sources of each part; a store reads source 1 for its address and source
  // 2 for its data, an ALU uop reads sources 1 and 2
  function automatic logic [NumSrc-1:0] part_srcs(logic is_store, logic is_fp, logic is_b);
    if (is_store) begin
      return is_b ? 3'b010 : 3'b001;
    end else if (is_b) begin
      return 3'b000;
    end else if (is_fp) begin
      return 3'b111;
    end
    return 3'b011;
  endfunction

  function automatic cnt_t count(logic [NumSrc-1:0] bits);
    return cnt_t'(bits[0]) + cnt_t'(bits[1]) + cnt_t'(bits[2]);
  endfunction

  // Needs of this cycle, and the counts of the next, in which a source whose
  // second bypass cycle is now needs a port again
  logic [IQ_SIZE-1:0][NumSrc-1:0] next_a;
  logic [IQ_SIZE-1:0][NumSrc-1:0] next_b;
  cnt_t [IQ_SIZE-1:0]             int_a;
  cnt_t [IQ_SIZE-1:0]             fp_a;
  cnt_t [IQ_SIZE-1:0]             int_b;
  cnt_t [IQ_SIZE-1:0]             fp_b;
  cnt_t [IQ_SIZE-1:0]             next_int_a;
  cnt_t [IQ_SIZE-1:0]             next_fp_a;
  cnt_t [IQ_SIZE-1:0]             next_int_b;
  cnt_t [IQ_SIZE-1:0]             next_fp_b;

  always_comb begin
    for (int i = 0; i < IQ_SIZE; i++) begin
      logic [NumSrc-1:0] now;
      logic [NumSrc-1:0] later;
      logic [NumSrc-1:0] srcs_a;
      logic [NumSrc-1:0] srcs_b;
      now           = src_valid_i[i] & ~byp1_i[i] & ~byp2_i[i];
      later         = src_valid_i[i] & ~byp1_i[i];
      srcs_a        = part_srcs(is_store_i[i], is_fp_i[i], 1'b0);
      srcs_b        = part_srcs(is_store_i[i], is_fp_i[i], 1'b1);
      need_a_o[i]   = now & srcs_a;
      need_b_o[i]   = now & srcs_b;
      next_a[i]     = later & srcs_a;
      next_b[i]     = later & srcs_b;

      int_a[i]      = count(need_a_o[i] & ~src_fp_i[i]);
      fp_a[i]       = count(need_a_o[i] & src_fp_i[i]);
      int_b[i]      = count(need_b_o[i] & ~src_fp_i[i]);
      fp_b[i]       = count(need_b_o[i] & src_fp_i[i]);
      next_int_a[i] = count(next_a[i] & ~src_fp_i[i]);
      next_fp_a[i]  = count(next_a[i] & src_fp_i[i]);
      next_int_b[i] = count(next_b[i] & ~src_fp_i[i]);
      next_fp_b[i]  = count(next_b[i] & src_fp_i[i]);
    end
  end

  // Fit to the lent ports. An ALU uop may not read a port lent away; a part
  // of a borrowing port needs no more ports than its port holds.
  always_comb begin
    for (int i = 0; i < IQ_SIZE; i++) begin
      logic [1:0] lent;
      cnt_t       loan_int;
      cnt_t       loan_fp;
      lent     = alu_lent_i[port_idx_i[i]];
      loan_int = loan_int_i[port_idx_i[i]];
      loan_fp  = loan_fp_i[port_idx_i[i]];
      if (is_alu_i[i]) begin
        fit_a_o[i] = (need_a_o[i][1:0] & lent) == '0;
        fit_b_o[i] = 1'b1;
      end else begin
        fit_a_o[i] = (int_a[i] <= loan_int) && (fp_a[i] <= loan_fp);
        fit_b_o[i] = (int_b[i] <= loan_int) && (fp_b[i] <= loan_fp);
      end
    end
  end

  // Largest need of each port's requesting parts, and the ALU ports read
  always_comb begin
    for (int p = 0; p < NUM_QPORTS; p++) begin
      logic [3:1] int_at_least;
      logic [3:1] fp_at_least;
      int_at_least = '0;
      fp_at_least  = '0;
      busy_o[p]    = '0;
      wait_o[p]    = 1'b0;
      for (int i = 0; i < IQ_SIZE; i++) begin
        if (int'(port_idx_i[i]) == p) begin
          for (int k = 1; k <= 3; k++) begin
            int_at_least[k] = int_at_least[k] ||
                (a_live_i[i] && (next_int_a[i] >= cnt_t'(k))) ||
                (b_live_i[i] && (next_int_b[i] >= cnt_t'(k)));
            fp_at_least[k] = fp_at_least[k] ||
                (a_live_i[i] && (next_fp_a[i] >= cnt_t'(k))) ||
                (b_live_i[i] && (next_fp_b[i] >= cnt_t'(k)));
          end
          if (a_live_i[i] && is_alu_i[i]) begin
            busy_o[p] = busy_o[p] | next_a[i][1:0];
          end
          if (a_req_i[i] && is_alu_i[i] && !fit_a_o[i]) begin
            wait_o[p] = 1'b1;
          end
        end
      end
      dem_int_o[p] = int_at_least[3] ? 2'd3 : int_at_least[2] ? 2'd2 : {1'b0, int_at_least[1]};
      dem_fp_o[p]  = fp_at_least[3] ? 2'd3 : fp_at_least[2] ? 2'd2 : {1'b0, fp_at_least[1]};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar i = 0; i < IQ_SIZE; i++) begin : g_need_chk
    // The ALU wait bound takes at most two integer ports per borrowing port.
    // Check only live parts, because reset leaves the payload of an invalid
    // entry as it was.
    `RKS_ASSERT_INV(a_int_need_two,
                    is_alu_i[i] || ((!a_live_i[i] || (next_int_a[i] <= 2'd2)) &&
                                    (!b_live_i[i] || (next_int_b[i] <= 2'd2))))
  end
`endif

endmodule
