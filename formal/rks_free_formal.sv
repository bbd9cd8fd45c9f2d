// Free list proof harness

`include "rks_defines.svh"

module rks_free_formal
  import rks_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input tmask_t                         active_i,
    input pick_t                          pick_i,
    input logic        [   GRP_CNT_W-1:0] int_pop_i,
    input preg_alloc_t [RENAME_WIDTH-1:0] alloc_i,
    input tid_t                           rn1_tid_i,
    input squash_t                        squash_i,
    input commit_t     [COMMIT_WIDTH-1:0] commit_i,
    input walk_t       [  WALK_WIDTH-1:0] walk_i,
    input restore_t                       restore_i
);

  preg_t [RENAME_WIDTH-1:0]                 int_head;
  preg_t [RENAME_WIDTH-1:0]                 fp_head;
  logic  [ NUM_THREADS-1:0][ GRP_CNT_W-1:0] int_limit;
  logic  [ NUM_THREADS-1:0][ GRP_CNT_W-1:0] fp_limit;
  logic  [ NUM_THREADS-1:0][ GRP_CNT_W-1:0] int_limit_unpromised;
  logic  [ NUM_THREADS-1:0][ GRP_CNT_W-1:0] fp_limit_unpromised;
  logic  [  PREG_CNT_W-1:0]                 int_free;
  logic  [  PREG_CNT_W-1:0]                 fp_free;
  logic  [ NUM_THREADS-1:0][PREG_CNT_W-1:0] int_occ;
  logic  [ NUM_THREADS-1:0][PREG_CNT_W-1:0] fp_occ;

  rks_free u_free (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .active_i              (active_i),
      .pick_i                (pick_i),
      .int_pop_i             (int_pop_i),
      .fp_pop_i              ('0),
      .alloc_i               (alloc_i),
      .rn1_tid_i             (rn1_tid_i),
      .squash_i              (squash_i),
      .int_head_o            (int_head),
      .fp_head_o             (fp_head),
      .int_limit_o           (int_limit),
      .fp_limit_o            (fp_limit),
      .int_limit_unpromised_o(int_limit_unpromised),
      .fp_limit_unpromised_o (fp_limit_unpromised),
      .commit_i              (commit_i),
      .walk_i                (walk_i),
      .restore_i             (restore_i),
      .int_free_o            (int_free),
      .fp_free_o             (fp_free),
      .int_occ_o             (int_occ),
      .fp_occ_o              (fp_occ)
  );

  // Hold reset for the first cycle only
  logic started_q = 1'b0;
  tid_t pick_tid_q;

  always_ff @(posedge clk_i) begin
    started_q  <= 1'b1;
    pick_tid_q <= pick_i.tid;
  end

  // Constrain the neighbors. The free list's own input checks (pops only of
  // promised heads, frees only of registers that are not free, restore counts
  // equal to the vector) are turned into assumptions by the proof script.
  always_comb begin
    assume (rst_ni == started_q);
    assume (active_i != '0);
    assume (rn1_tid_i == pick_tid_q);
    if (pick_i.valid) begin
      assume (active_i[pick_i.tid]);
      // Take the limit without the last promise while the RN1 group is
      // squashed, as rks_disp does
      if (squash_i.valid && (squash_i.tid == rn1_tid_i) && (pick_i.tid != squash_i.tid)) begin
        assume (pick_i.int_regs <= int_limit_unpromised[pick_i.tid]);
      end else begin
        assume (pick_i.int_regs <= int_limit[pick_i.tid]);
      end
      assume (pick_i.fp_regs == '0);
    end
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (alloc_i[k].valid) begin
        assume (alloc_i[k].rclass == RC_INT);
        assume (alloc_i[k].tid == pick_tid_q);
      end
    end
  end

  // Show that frees, restores and a full group are reachable
  always_comb begin
    if (started_q) begin
      cover (restore_i.valid && (restore_i.int_count != '0));
      cover (commit_i[0].valid && commit_i[0].dst_valid && !commit_i[0].trap);
      cover (walk_i[0].valid);
      cover (int_pop_i == GRP_CNT_W'(RENAME_WIDTH));
      cover ((int_pop_i != '0) && squash_i.valid && (squash_i.tid == rn1_tid_i));
      cover (pick_i.valid && (pick_i.int_regs > int_limit[pick_i.tid]));
    end
  end

endmodule
