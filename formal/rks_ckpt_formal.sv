// Checkpoint proof harness

`include "rks_defines.svh"

module rks_ckpt_formal
  import rks_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input ckpt_take_t                     take_i,
    input preg_alloc_t [RENAME_WIDTH-1:0] alloc_i,
    input br_res_t                        br_ex_i,
    input logic                           br_drop_i,
    input squash_t                        squash_i,
    input walk_t       [  WALK_WIDTH-1:0] walk_i
);

  tmask_t   avail;
  ckpt_id_t next_id;
  restore_t restore;

  // Register the resolution as ALU0 does, dropping it when a squash kills the
  // branch
  br_res_t  br_res_q = '0;

  always_ff @(posedge clk_i) begin
    br_res_q <= br_drop_i ? '0 : br_ex_i;
  end

  rks_ckpt u_ckpt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .avail_o       (avail),
      .next_id_o     (next_id),
      .take_i        (take_i),
      .alloc_i       (alloc_i),
      .br_ex_i       (br_ex_i),
      .br_res_i      (br_res_q),
      .squash_i      (squash_i),
      .walk_i        (walk_i),
      .restore_o     (restore),
      .restore_mask_o()
  );

  // Hold reset for the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Registers that allocations and walks may name. The walk task keeps them
  // to the first eight, so that the solver reaches the depth at which a walk
  // free first lowers a count.
`ifdef RKS_FORMAL_LOW_REGS
  localparam int unsigned REG_LIMIT = 8;
`else
  localparam int unsigned REG_LIMIT = NUM_PREG_INT;
`endif

  // Constrain the neighbors. The free list pops distinct integer registers
  // and the walk frees distinct ones. The checkpoint unit's own input checks
  // are turned into assumptions by the proof script.
  always_comb begin
    assume (rst_ni == started_q);
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (alloc_i[k].valid) begin
        assume (alloc_i[k].rclass == RC_INT);
        assume (int'(alloc_i[k].preg) < int'(REG_LIMIT));
        for (int j = 0; j < k; j++) begin
          assume (!alloc_i[j].valid || (alloc_i[j].preg != alloc_i[k].preg));
        end
      end
    end
    for (int w = 0; w < WALK_WIDTH; w++) begin
      if (walk_i[w].valid) begin
        assume (walk_i[w].rclass == RC_INT);
        assume (int'(walk_i[w].preg) < int'(REG_LIMIT));
        for (int j = 0; j < w; j++) begin
          assume (!walk_i[j].valid || (walk_i[j].preg != walk_i[w].preg));
        end
      end
    end
  end

  // Show that a restore of a nonempty vector and a walk free over a live
  // checkpoint are reachable
  always_comb begin
    if (started_q) begin
      cover (restore.valid && (restore.int_count != '0));
      cover (walk_i[0].valid && (next_id != '0));
      cover (take_i.valid && squash_i.valid && (squash_i.tid == take_i.tid) && (next_id != '0));
    end
  end

endmodule
