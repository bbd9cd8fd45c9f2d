// ROB entries and their read windows

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_rob_entries
  import rks_pkg::*;
  import rks_rob_pkg::*;
#(
    parameter int unsigned NUM_READ = NUM_THREADS + 1
) (
    input  logic                                               clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  squash_t                                            squash_i,
    input  robid_t                                             squash_mask_i,
    input  logic                                               alloc_valid_i,
    input  robid_t                                             alloc_tail_i,
    input  robid_t                                             alloc_mask_i,
    input  logic        [   GRP_CNT_W-1:0]                     alloc_count_i,
    // Only the DS fields kept in an entry are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  rn_uop_t     [RENAME_WIDTH-1:0]                     ds_uop_i,
    input  logic        [RENAME_WIDTH-1:0]                     ds_illegal_i,
    input  complete_t   [   NUM_PORTS-1:0]                     complete_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  refetch_t                                           refetch_i,
    input  logic        [    NUM_READ-1:0][ROB_BANKS-1:0]      read_bank_i,
    input  rob_rows_t   [    NUM_READ-1:0]                     read_row_i,
    output rob_info_t   [    NUM_READ-1:0][          3:0]      win_info_o,
    output rob_status_t [    NUM_READ-1:0][          3:0]      win_status_o,
    output logic        [    NUM_READ-1:0][          3:0][4:0] win_fflags_o,
    output robid_t      [    NUM_READ-1:0][          3:0]      win_idx_o
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned ROW_W = ROB_ROW_W;
  localparam int unsigned FFLAGS_ENTRIES = HAS_FP ? ROB_SIZE : 1;

  rob_info_t                      info_q   [      ROB_SIZE];
  rob_status_t                    status_q [      ROB_SIZE];
  rob_status_t                    status_d [      ROB_SIZE];
  logic        [             4:0] fflags_q [FFLAGS_ENTRIES];
  logic        [             4:0] fflags_d [FFLAGS_ENTRIES];

  // Entry payload at DS
  rob_info_t   [RENAME_WIDTH-1:0] ds_info;
  logic        [RENAME_WIDTH-1:0] ds_exc;
  exc_cause_e  [RENAME_WIDTH-1:0] ds_cause;

  // Front-end exception first, then the FP illegal-instruction check
  always_comb begin
    for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
      ds_exc[s]   = ds_uop_i[s].exc_valid || ds_illegal_i[s];
      ds_cause[s] = ds_uop_i[s].exc_valid ? ds_uop_i[s].exc_cause : EXC_ILLEGAL_INSN;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
      logic system;
      system               = ds_uop_i[s].uclass == UC_SYSTEM;
      ds_info[s]           = '0;
      ds_info[s].pc        = ds_uop_i[s].pc;
      ds_info[s].rvc       = ds_uop_i[s].rvc;
      ds_info[s].insn      = ds_uop_i[s].insn;
      ds_info[s].load      = (ds_uop_i[s].uclass == UC_LOAD) || (ds_uop_i[s].uclass == UC_AMO);
      ds_info[s].store     = ds_uop_i[s].uclass == UC_STORE;
      ds_info[s].serialize = ds_uop_i[s].serialize;
      ds_info[s].fence     = system && (ds_uop_i[s].op == 5'(SYS_FENCE));
      ds_info[s].fence_i   = system && (ds_uop_i[s].op == 5'(SYS_FENCE_I));
      ds_info[s].mret      = system && (ds_uop_i[s].op == 5'(SYS_MRET));
      ds_info[s].dst_valid = ds_uop_i[s].pdst.valid;
      ds_info[s].rclass    = ds_uop_i[s].pdst.rclass;
      ds_info[s].areg      = ds_uop_i[s].adst.idx;
      ds_info[s].preg      = ds_uop_i[s].pdst.preg;
      ds_info[s].preg_old  = ds_uop_i[s].pdst_old;
    end
  end

  always_comb begin
    robid_t rn1_tail;
    robid_t rn1_mask;
    rn1_tail = alloc_tail_i;
    rn1_mask = alloc_mask_i;
    for (int unsigned i = 0; i < ROB_SIZE; i++) begin
      robid_t idx;
      idx                        = robid_t'(i);
      status_d[i]                = status_q[i];
      fflags_d[i%FFLAGS_ENTRIES] = fflags_q[i%FFLAGS_ENTRIES];

      // Clear entries taken at RN1, which the old occupant's status must not
      // retire before the DS write
      if (alloc_valid_i && ((idx & ~rn1_mask) == (rn1_tail & ~rn1_mask)) && (rob_age(
              idx, rn1_tail, rn1_mask
          ) < robid_t'(alloc_count_i))) begin
        status_d[i] = '0;
      end

      // Mark entries of the squashed range inside the thread's partition
      if (((idx & ~squash_mask_i) == (squash_i.stop & ~squash_mask_i)) && squash_hit(
              squash_i, squash_i.tid, idx
          )) begin
        status_d[i].killed = 1'b1;
      end

      // Record completions and refetch marks of live uops
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (complete_i[p].valid && (complete_i[p].robid == idx) && !squash_hit(
                squash_i, complete_i[p].tid, complete_i[p].robid
            )) begin
          status_d[i].done  = 1'b1;
          status_d[i].exc   = complete_i[p].exc_valid;
          status_d[i].cause = complete_i[p].exc_cause;
          if (HAS_FP) begin
            fflags_d[i%FFLAGS_ENTRIES] = complete_i[p].fflags;
          end
        end
      end
      if (refetch_i.valid && (refetch_i.robid == idx) && !squash_hit(
              squash_i, refetch_i.tid, refetch_i.robid
          )) begin
        status_d[i].refetch = 1'b1;
      end

      // Write new entries at DS, marked killed when squashed in the same cycle
      for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
        if (ds_uop_i[s].valid && (ds_uop_i[s].robid == idx)) begin
          status_d[i].written        = 1'b1;
          status_d[i].done           = ds_exc[s] || (ds_uop_i[s].uclass == UC_NOP);
          status_d[i].killed         = squash_hit(squash_i, ds_uop_i[s].tid, ds_uop_i[s].robid);
          status_d[i].exc            = ds_exc[s];
          status_d[i].cause          = ds_cause[s];
          status_d[i].refetch        = 1'b0;
          fflags_d[i%FFLAGS_ENTRIES] = '0;
        end
      end
    end
  end

  // Payload needs no reset because the ROB count qualifies every read
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < RENAME_WIDTH; s++) begin
      if (ds_uop_i[s].valid) begin
        info_q[ds_uop_i[s].robid] <= ds_info[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < ROB_SIZE; i++) begin
        status_q[i] <= '0;
      end
      for (int unsigned i = 0; i < FFLAGS_ENTRIES; i++) begin
        fflags_q[i] <= '0;
      end
    end else begin
      status_q <= status_d;
      fflags_q <= fflags_d;
    end
  end

  // Four-entry read windows
  rob_info_t   [NUM_READ-1:0][BANKS-1:0]      bank_info;
  rob_status_t [NUM_READ-1:0][BANKS-1:0]      bank_status;
  logic        [NUM_READ-1:0][BANKS-1:0][4:0] bank_fflags;
  robid_t      [NUM_READ-1:0][BANKS-1:0]      bank_idx;

  // Read each bank with one row mux, the row coming ready-made
  for (genvar r = 0; r < NUM_READ; r++) begin : g_read
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic [ROW_W-1:0] row;
      assign row               = read_row_i[r][b];
      assign bank_idx[r][b]    = {row, 2'(b)};
      assign bank_info[r][b]   = info_q[{row, 2'(b)}];
      assign bank_status[r][b] = status_q[{row, 2'(b)}];
      if (HAS_FP) begin : g_fflags
        assign bank_fflags[r][b] = fflags_q[{row, 2'(b)}];
      end else begin : g_no_fflags
        assign bank_fflags[r][b] = '0;
      end
    end

    // Rotate the banks into window order with the one-hot first bank
    rob_info_t   [BANKS-1:0]      read_info;
    rob_status_t [BANKS-1:0]      read_status;
    logic        [BANKS-1:0][4:0] read_fflags;
    robid_t      [BANKS-1:0]      read_idx;

    always_comb begin
      for (int unsigned k = 0; k < BANKS; k++) begin
        read_info[k]   = '0;
        read_status[k] = '0;
        read_fflags[k] = '0;
        read_idx[k]    = '0;
        for (int unsigned b = 0; b < BANKS; b++) begin
          if (read_bank_i[r][b]) begin
            read_info[k]   = rob_info_t'(read_info[k] | bank_info[r][(b+k)%BANKS]);
            read_status[k] = rob_status_t'(read_status[k] | bank_status[r][(b+k)%BANKS]);
            read_fflags[k] = read_fflags[k] | bank_fflags[r][(b+k)%BANKS];
            read_idx[k]    = read_idx[k] | bank_idx[r][(b+k)%BANKS];
          end
        end
      end
    end

    assign win_info_o[r]   = read_info;
    assign win_status_o[r] = read_status;
    assign win_fflags_o[r] = read_fflags;
    assign win_idx_o[r]    = read_idx;
  end

  // Check that every read names exactly one first bank
  for (genvar r = 0; r < NUM_READ; r++) begin : g_assert_read
    `RKS_ASSERT_INV(a_read_bank_onehot,
                    (read_bank_i[r] != '0) && ((read_bank_i[r] & (read_bank_i[r] - 1'b1)) == '0))
  end

  // Check that one DS group writes distinct entries
  for (genvar s = 1; s < RENAME_WIDTH; s++) begin : g_assert_ds
    `RKS_ASSERT_INV(
        a_ds_distinct,
        !ds_uop_i[s].valid || !ds_uop_i[s-1].valid || (ds_uop_i[s].robid != ds_uop_i[s-1].robid))
  end

endmodule
