// Per-thread speculative register maps

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_rename_map
  import rks_pkg::*;
#(
    parameter int unsigned THREAD = 0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // FP fields are unused in builds without FP
    /* verilator lint_off UNUSEDSIGNAL */
    input  map_copy_t                    copy_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the maps of a restore are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  restore_t                     restore_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  walk_t     [  WALK_WIDTH-1:0] walk_i,
    input  logic                         rn1_view_i,
    input  logic                         rn1_write_i,
    input  logic      [RENAME_WIDTH-1:0] rn1_int_dst_i,
    // Unused in builds without FP
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [RENAME_WIDTH-1:0] rn1_fp_dst_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  areg_idx_t [RENAME_WIDTH-1:0] rn1_areg_i,
    input  preg_t     [RENAME_WIDTH-1:0] rn1_preg_i,
    output int_map_t                     int_map_o,
    output fp_map_t                      fp_map_o,
    output int_map_t                     int_view_o,
    output fp_map_t                      fp_view_o
);

  logic copy_hit;
  logic restore_hit;

  assign copy_hit    = copy_i.valid && (copy_i.tid == tid_t'(THREAD));
  assign restore_hit = restore_i.valid && (restore_i.tid == tid_t'(THREAD));

  // Integer map, entry e holds x(e+1)
  int_map_t                    int_q;
  int_map_t                    int_d;
  int_map_t                    int_rn1;
  logic     [NUM_AREG_INT-1:0] int_rn1_hit;

  for (genvar e = 0; e < NUM_AREG_INT; e++) begin : g_int
    // Find the youngest RN1 writer
    always_comb begin
      int_rn1_hit[e] = 1'b0;
      int_rn1[e]     = int_q[e];
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        if (rn1_int_dst_i[k] && (rn1_areg_i[k] == areg_idx_t'(e + 1))) begin
          int_rn1_hit[e] = 1'b1;
          int_rn1[e]     = rn1_preg_i[k];
        end
      end
    end

    assign int_view_o[e] = rn1_view_i ? int_rn1[e] : int_q[e];

    // Apply writers, highest priority last
    always_comb begin
      int_d[e] = int_q[e];
      if (rn1_write_i && int_rn1_hit[e]) begin
        int_d[e] = int_rn1[e];
      end
      for (int k = 0; k < WALK_WIDTH; k++) begin
        if (walk_i[k].valid && (walk_i[k].tid == tid_t'(THREAD)) && walk_i[k].map_write &&
            (walk_i[k].rclass == RC_INT) && (walk_i[k].areg == areg_idx_t'(e + 1))) begin
          int_d[e] = walk_i[k].preg_old;
        end
      end
      if (restore_hit) begin
        int_d[e] = restore_i.int_map[e];
      end
      if (copy_hit) begin
        int_d[e] = copy_i.int_map[e];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        int_q[e] <= preg_t'(THREAD * NUM_AREG_INT + e);
      end else begin
        int_q[e] <= int_d[e];
      end
    end
  end

  assign int_map_o = int_q;

  // FP map, full build only
  if (HAS_FP) begin : g_fp
    fp_map_t                   fp_q;
    fp_map_t                   fp_d;
    fp_map_t                   fp_rn1;
    logic    [NUM_AREG_FP-1:0] fp_rn1_hit;

    for (genvar e = 0; e < NUM_AREG_FP; e++) begin : g_entry
      always_comb begin
        fp_rn1_hit[e] = 1'b0;
        fp_rn1[e]     = fp_q[e];
        for (int k = 0; k < RENAME_WIDTH; k++) begin
          if (rn1_fp_dst_i[k] && (rn1_areg_i[k] == areg_idx_t'(e))) begin
            fp_rn1_hit[e] = 1'b1;
            fp_rn1[e]     = rn1_preg_i[k];
          end
        end
      end

      assign fp_view_o[e] = rn1_view_i ? fp_rn1[e] : fp_q[e];

      always_comb begin
        fp_d[e] = fp_q[e];
        if (rn1_write_i && fp_rn1_hit[e]) begin
          fp_d[e] = fp_rn1[e];
        end
        for (int k = 0; k < WALK_WIDTH; k++) begin
          if (walk_i[k].valid && (walk_i[k].tid == tid_t'(THREAD)) && walk_i[k].map_write &&
              (walk_i[k].rclass == RC_FP) && (walk_i[k].areg == areg_idx_t'(e))) begin
            fp_d[e] = walk_i[k].preg_old;
          end
        end
        if (restore_hit) begin
          fp_d[e] = restore_i.fp_map[e];
        end
        if (copy_hit) begin
          fp_d[e] = copy_i.fp_map[e];
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          fp_q[e] <= preg_t'(THREAD * NUM_AREG_FP + e);
        end else begin
          fp_q[e] <= fp_d[e];
        end
      end
    end

    assign fp_map_o = fp_q;
  end else begin : g_no_fp
    assign fp_map_o  = '0;
    assign fp_view_o = '0;
  end

  // Check that RN1 writes stay inside the renamed registers
  for (genvar k = 0; k < RENAME_WIDTH; k++) begin : g_chk
    `RKS_ASSERT_INV(a_map_no_x0, !(rn1_write_i && rn1_int_dst_i[k]) || (rn1_areg_i[k] != '0))
    if (NUM_AREG_INT < 31) begin : g_range
      `RKS_ASSERT_INV(a_map_int_in_range,
                      !(rn1_write_i && rn1_int_dst_i[k]) || ((32)'(rn1_areg_i[k]) <= NUM_AREG_INT))
    end
  end

endmodule
