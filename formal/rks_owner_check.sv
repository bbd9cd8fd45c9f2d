// Register ownership checker

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_owner_check
  import rks_pkg::*;
#(
    parameter int unsigned QUEUE_W = $clog2(PREPICK_DEPTH + 1)
) (
    input logic                                           clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the fields that move a register between owners are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     [ NUM_PREG_INT-1:0]                   free_bitmap_i,
    input preg_t    [PREPICK_DEPTH-1:0]                   free_queue_i,
    input logic     [      QUEUE_W-1:0]                   free_count_i,
    input int_map_t [  NUM_THREADS-1:0]                   cmap_i,
    input int_map_t [  NUM_THREADS-1:0]                   spec_map_i,
    input logic     [     ROB_SIZE-1:0]                   entry_held_i,
    input logic     [     ROB_SIZE-1:0]                   entry_dst_i,
    input preg_t    [     ROB_SIZE-1:0]                   entry_preg_i,
    input logic     [ RENAME_WIDTH-1:0]                   ds_dst_i,
    input preg_t    [ RENAME_WIDTH-1:0]                   ds_preg_i,
    input logic     [     NUM_CKPT-1:0]                   ckpt_valid_i,
    input logic     [     NUM_CKPT-1:0][NUM_PREG_INT-1:0] ckpt_vec_i,
    input logic     [ RENAME_WIDTH-1:0]                   alloc_i,
    input preg_t    [ RENAME_WIDTH-1:0]                   alloc_preg_i,
    input rn_uop_t  [ RENAME_WIDTH-1:0]                   ds_uop_i,
    input commit_t  [ COMMIT_WIDTH-1:0]                   commit_i,
    input walk_t    [   WALK_WIDTH-1:0]                   walk_i,
    input restore_t                                       restore_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NUM_MAPPED = NUM_THREADS * NUM_AREG_INT;
  localparam int unsigned IDX_W = $clog2(NUM_MAPPED);

  // Owner of one register, as the moves seen at the ports leave it
  typedef enum logic [1:0] {
    OWN_FREE,
    OWN_COMMITTED,
    OWN_DS,
    OWN_ROB
  } own_kind_e;

  typedef struct packed {
    own_kind_e        kind;
    logic [IDX_W-1:0] idx;
  } owner_t;

  // Holders of one register: free positions, committed map entries, DS slots
  // and ROB entries
  localparam int unsigned FREE_POS = 1 + PREPICK_DEPTH;
  localparam int unsigned HOLD_W = NUM_MAPPED + RENAME_WIDTH + ROB_SIZE;

  owner_t [NUM_PREG_INT-1:0] owner_q;
  owner_t [NUM_PREG_INT-1:0] owner_d;

  // Follow every move in the order the units apply them: RN1 allocations, DS
  // writes, commits in slot order, walk frees and the restore
  always_comb begin
    owner_d = owner_q;
    for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
      if (ds_uop_i[s].valid && ds_uop_i[s].pdst.valid) begin
        owner_d[ds_uop_i[s].pdst.preg].kind = OWN_ROB;
        owner_d[ds_uop_i[s].pdst.preg].idx  = IDX_W'(ds_uop_i[s].robid);
      end
    end
    for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
      if (alloc_i[s]) begin
        owner_d[alloc_preg_i[s]].kind = OWN_DS;
        owner_d[alloc_preg_i[s]].idx  = IDX_W'(s);
      end
    end
    for (int unsigned c = 0; c < COMMIT_WIDTH; c++) begin
      if (commit_i[c].valid && commit_i[c].dst_valid && !commit_i[c].trap) begin
        owner_d[commit_i[c].preg_old].kind = OWN_FREE;
        owner_d[commit_i[c].preg_old].idx = '0;
        owner_d[commit_i[c].preg].kind = OWN_COMMITTED;
        owner_d[commit_i[c].preg].idx      =
            IDX_W'(int'(commit_i[c].tid) * NUM_AREG_INT + int'(commit_i[c].areg) - 1);
      end
    end
    for (int unsigned w = 0; w < WALK_WIDTH; w++) begin
      if (walk_i[w].valid) begin
        owner_d[walk_i[w].preg].kind = OWN_FREE;
        owner_d[walk_i[w].preg].idx  = '0;
      end
    end
    for (int unsigned r = 0; r < NUM_PREG_INT; r++) begin
      if (restore_i.valid && restore_i.int_free[r]) begin
        owner_d[r].kind = OWN_FREE;
        owner_d[r].idx  = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < NUM_PREG_INT; r++) begin
        if (r < NUM_MAPPED) begin
          owner_q[r].kind <= OWN_COMMITTED;
          owner_q[r].idx  <= IDX_W'(r);
        end else begin
          owner_q[r].kind <= OWN_FREE;
          owner_q[r].idx  <= '0;
        end
      end
    end else begin
      owner_q <= owner_d;
    end
  end

  for (genvar r = 0; r < NUM_PREG_INT; r++) begin : g_reg
    logic [       FREE_POS-1:0] free_at;
    logic [         HOLD_W-1:0] hold_at;
    logic [         HOLD_W-1:0] expect_at;
    logic [       ROB_SIZE-1:0] rob_at;
    logic [FREE_POS+HOLD_W-1:0] all_at;
    logic                       spec_mapped;
    logic                       ckpt_stray;

    // Find every structure that holds the register
    always_comb begin
      free_at     = '0;
      hold_at     = '0;
      spec_mapped = 1'b0;
      free_at[0]  = free_bitmap_i[r];
      for (int unsigned i = 0; i < PREPICK_DEPTH; i++) begin
        free_at[1+i] = (i < int'(free_count_i)) && (free_queue_i[i] == preg_t'(r));
      end
      for (int unsigned t = 0; t < NUM_THREADS; t++) begin
        for (int unsigned e = 0; e < NUM_AREG_INT; e++) begin
          hold_at[t*NUM_AREG_INT+e] = cmap_i[t][e] == preg_t'(r);
          spec_mapped = spec_mapped || (spec_map_i[t][e] == preg_t'(r));
        end
      end
      for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
        hold_at[NUM_MAPPED+s] = ds_dst_i[s] && (ds_preg_i[s] == preg_t'(r));
      end
      for (int unsigned i = 0; i < ROB_SIZE; i++) begin
        hold_at[NUM_MAPPED+RENAME_WIDTH+i] = entry_held_i[i] && entry_dst_i[i] &&
            (entry_preg_i[i] == preg_t'(r));
      end
    end

    assign rob_at = hold_at[HOLD_W-1:NUM_MAPPED+RENAME_WIDTH];
    assign all_at = {free_at, hold_at};

    // Place the tracked owner in the same layout
    always_comb begin
      expect_at = '0;
      case (owner_q[r].kind)
        OWN_COMMITTED: expect_at[owner_q[r].idx] = 1'b1;
        OWN_DS:        expect_at[NUM_MAPPED+int'(owner_q[r].idx)] = 1'b1;
        OWN_ROB:       expect_at[NUM_MAPPED+RENAME_WIDTH+int'(owner_q[r].idx)] = 1'b1;
        default:       expect_at = '0;
      endcase
    end

    // Look for a live checkpoint that holds a register outside the pipeline
    always_comb begin
      ckpt_stray = 1'b0;
      for (int unsigned k = 0; k < NUM_CKPT; k++) begin
        if (ckpt_valid_i[k] && ckpt_vec_i[k][r] && (hold_at[NUM_MAPPED+:RENAME_WIDTH+ROB_SIZE] == '0)) begin
          ckpt_stray = 1'b1;
        end
      end
    end

    // Lemmas
    `RKS_ASSERT_INV(a_free_once, (free_at & (free_at - 1'b1)) == '0)
    `RKS_ASSERT_INV(a_free_unmapped,
                    (free_at == '0) || (!spec_mapped && (hold_at[NUM_MAPPED-1:0] == '0)))
    `RKS_ASSERT_INV(a_rob_once, (rob_at & (rob_at - 1'b1)) == '0)
    `RKS_ASSERT_INV(a_ckpt_in_flight, !ckpt_stray)

    // Exactly one owner, and the owner the moves left
    `RKS_ASSERT_INV(a_owner_one, (all_at != '0) && ((all_at & (all_at - 1'b1)) == '0))
    `RKS_ASSERT_INV(a_owner_tracked,
                    ((owner_q[r].kind == OWN_FREE) == (free_at != '0)) && (hold_at == expect_at))
  end

endmodule
