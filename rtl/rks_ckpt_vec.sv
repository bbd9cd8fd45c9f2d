// Checkpoint allocated-since vectors of one register class

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_ckpt_vec
  import rks_pkg::*;
#(
    parameter int unsigned NUM_REGS = NUM_PREG_INT
) (
    input  logic                                clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic     [            NUM_CKPT-1:0] live_i,
    input  tid_t     [            NUM_CKPT-1:0] owner_i,
    input  logic     [            NUM_CKPT-1:0] keep_i,
    input  logic                                take_valid_i,
    input  ckpt_id_t                            take_id_i,
    input  logic     [$clog2(RENAME_WIDTH)-1:0] take_slot_i,
    input  logic     [        RENAME_WIDTH-1:0] alloc_valid_i,
    input  tid_t                                alloc_tid_i,
    input  preg_t    [        RENAME_WIDTH-1:0] alloc_preg_i,
    input  logic     [          WALK_WIDTH-1:0] walk_valid_i,
    input  tid_t                                walk_tid_i,
    input  preg_t    [          WALK_WIDTH-1:0] walk_preg_i,
    input  logic                                read_valid_i,
    input  ckpt_id_t                            read_id_i,
    input  logic                                restore_valid_i,
    input  tid_t                                restore_tid_i,
    // Only checked against the checkpoint read in the previous cycle
    /* verilator lint_off UNUSEDSIGNAL */
    input  ckpt_id_t                            restore_id_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [            NUM_REGS-1:0] restore_vec_o,
    output logic     [          PREG_CNT_W-1:0] restore_count_o
);

  localparam int unsigned WALK_CNT_W = $clog2(WALK_WIDTH + 1);
  localparam int unsigned LOW_W = 4;
  localparam int unsigned HIGH_W = PREG_W - LOW_W;

  typedef logic [NUM_REGS-1:0] vec_t;
  typedef logic [PREG_CNT_W-1:0] cnt_t;

  // Decode a register number through two predecoded halves, so that every
  // decoder shares its first level instead of comparing the full number per bit
  function automatic vec_t decode(preg_t preg);
    logic [ (1<<LOW_W)-1:0] low;
    logic [(1<<HIGH_W)-1:0] high;
    vec_t                   onehot;
    low = '0;
    high = '0;
    low[preg[LOW_W-1:0]] = 1'b1;
    high[preg[PREG_W-1:LOW_W]] = 1'b1;
    for (int i = 0; i < NUM_REGS; i++) begin
      onehot[i] = high[i>>LOW_W] && low[i%(1<<LOW_W)];
    end
    return onehot;
  endfunction

  vec_t [NUM_CKPT-1:0] vec_q, vec_d;
  cnt_t [NUM_CKPT-1:0] count_q, count_d;

  vec_t                  alloc_all;
  vec_t                  alloc_young;
  cnt_t                  alloc_all_count;
  cnt_t                  alloc_young_count;
  vec_t                  walk_vec;
  logic [WALK_CNT_W-1:0] walk_count;

  // Decode this cycle's allocations, all of one thread
  always_comb begin
    alloc_all         = '0;
    alloc_young       = '0;
    alloc_all_count   = '0;
    alloc_young_count = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (alloc_valid_i[k]) begin
        alloc_all       = alloc_all | decode(alloc_preg_i[k]);
        alloc_all_count = alloc_all_count + cnt_t'(1);
        if (k > int'(take_slot_i)) begin
          alloc_young       = alloc_young | decode(alloc_preg_i[k]);
          alloc_young_count = alloc_young_count + cnt_t'(1);
        end
      end
    end
  end

  // Decode this cycle's walk frees, all of one thread
  always_comb begin
    walk_vec   = '0;
    walk_count = '0;
    for (int w = 0; w < WALK_WIDTH; w++) begin
      if (walk_valid_i[w]) begin
        walk_vec   = walk_vec | decode(walk_preg_i[w]);
        walk_count = walk_count + WALK_CNT_W'(1);
      end
    end
  end

  // Read the checkpoint of the branch in EX one cycle ahead of its restore.
  // The next state is read, so that this cycle's allocations, walk frees and
  // restores are included. The copy is used only under a restore, which
  // always follows a read, so it is not reset.
  vec_t     restore_vec_q;
  cnt_t     restore_count_q;
  ckpt_id_t read_id_q;

  always_ff @(posedge clk_i) begin
    if (read_valid_i) begin
      restore_vec_q   <= vec_d[read_id_i];
      restore_count_q <= count_d[read_id_i];
      read_id_q       <= read_id_i;
    end
  end

  assign restore_vec_o   = restore_vec_q;
  assign restore_count_o = restore_count_q;

  // Update every checkpoint. A walk free of the owner clears a bit that is
  // set in each of its live checkpoints, because the walk only frees
  // registers younger than all of them, so the count drops by the number of
  // the owner's walk frees. A restore clears its whole vector from the owner's
  // other checkpoints, each of which holds that vector.
  always_comb begin
    for (int i = 0; i < NUM_CKPT; i++) begin
      vec_d[i]   = vec_q[i];
      count_d[i] = count_q[i];
      if (take_valid_i && (take_id_i == ckpt_id_t'(i))) begin
        vec_d[i]   = alloc_young;
        count_d[i] = alloc_young_count;
      end else if (live_i[i]) begin
        if (walk_tid_i == owner_i[i]) begin
          vec_d[i]   = vec_d[i] & ~walk_vec;
          count_d[i] = count_d[i] - cnt_t'(walk_count);
        end
        if (restore_valid_i && (restore_tid_i == owner_i[i])) begin
          vec_d[i]   = vec_d[i] & ~restore_vec_o;
          count_d[i] = count_d[i] - restore_count_o;
        end
        if (alloc_tid_i == owner_i[i]) begin
          vec_d[i]   = vec_d[i] | alloc_all;
          count_d[i] = count_d[i] + alloc_all_count;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_q   <= '0;
      count_q <= '0;
    end else begin
      vec_q   <= vec_d;
      count_q <= count_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_CKPT-1:0] walk_miss;
  logic [NUM_CKPT-1:0] restore_not_held;
  logic [NUM_CKPT-1:0] alloc_held;

  always_comb begin
    for (int i = 0; i < NUM_CKPT; i++) begin
      walk_miss[i] = live_i[i] && (walk_tid_i == owner_i[i]) && ((walk_vec & ~vec_q[i]) != '0);
      restore_not_held[i] = keep_i[i] && restore_valid_i && (restore_tid_i == owner_i[i]) &&
                            ((restore_vec_o & ~vec_q[i]) != '0);
      alloc_held[i] = live_i[i] && (alloc_tid_i == owner_i[i]) && ((alloc_all & vec_q[i]) != '0);
    end
  end

  for (genvar i = 0; i < NUM_CKPT; i++) begin : g_chk
    `RKS_ASSERT_INV(a_count_is_population, !live_i[i] || ($countones(vec_q[i]) == int'(count_q[i])))
  end

  `RKS_ASSERT_INV(a_restore_read, !restore_valid_i || (read_id_q == restore_id_i))
  `RKS_ASSERT_INV(a_walk_frees_held, walk_miss == '0)
  `RKS_ASSERT_INV(a_restore_held_by_older, restore_not_held == '0)
  `RKS_ASSERT_INV(a_alloc_not_held, alloc_held == '0)
`endif

endmodule
