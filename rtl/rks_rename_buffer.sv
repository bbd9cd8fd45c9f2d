// Per-thread rename buffer

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_rename_buffer
  import rks_pkg::*;
#(
    parameter int unsigned THREAD = 0
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic     [    RENAME_WIDTH-1:0]      dec_valid_i,
    input  dec_uop_t [    RENAME_WIDTH-1:0]      dec_uop_i,
    input  logic                                 drop_i,
    input  logic                                 take_i,
    input  logic     [       GRP_CNT_W-1:0]      take_count_i,
    output areg_t    [    RENAME_WIDTH-1:0][2:0] head_src_o,
    output areg_t    [    RENAME_WIDTH-1:0]      head_dst_o,
    output dec_uop_t [        RB_DEPTH-1:0]      entry_uop_o,
    output logic     [$clog2(RB_DEPTH)-1:0]      head_o,
    output rb_need_t [    RENAME_WIDTH-1:0]      head_need_o,
    output logic     [        RB_CNT_W-1:0]      count_o,
    output logic     [        RB_CNT_W-1:0]      credit_o
);

  localparam int unsigned SeqLen = RB_DEPTH + RENAME_WIDTH;
  localparam int unsigned SeqW = $clog2(SeqLen + 1);
  localparam int unsigned PtrW = $clog2(RB_DEPTH);

  // Resource needs of one uop; the whole uop is passed for readability
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rb_need_t uop_need(dec_uop_t uop);
    rb_need_t need;
    need = '0;
    need.valid = 1'b1;
    need.int_dst = uop.dst.valid && (uop.dst.rclass == RC_INT) && (uop.dst.idx != '0);
    need.fp_dst = HAS_FP && uop.dst.valid && (uop.dst.rclass == RC_FP);
    unique case (uop.uclass)
      UC_BRANCH, UC_JAL, UC_JALR, UC_CSR, UC_SYSTEM: need.steer = STEER_ALU0;
      UC_MUL, UC_DIV:                                need.steer = STEER_ALU2;
      UC_ALU:                                        need.steer = STEER_ANY;
      UC_LOAD, UC_STORE, UC_AMO:                     need.steer = STEER_MEM;
      UC_FP_FMA:                                     need.steer = STEER_FP0;
      UC_FP_MISC, UC_FP_DIV:                         need.steer = STEER_FP1;
      default:                                       need.steer = STEER_NONE;
    endcase
    need.load = (uop.uclass == UC_LOAD) || (uop.uclass == UC_AMO);
    need.store = uop.uclass == UC_STORE;
    need.ckpt = uop.ckpt_req;
    need.serialize = uop.serialize;
    return need;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  dec_uop_t [    RB_DEPTH-1:0]                entry_uop_q;
  dec_uop_t [    RB_DEPTH-1:0]                entry_uop_d;
  rb_need_t [    RB_DEPTH-1:0]                entry_need_q;
  rb_need_t [    RB_DEPTH-1:0]                entry_need_d;
  logic     [        PtrW-1:0]                head_q;
  logic     [        PtrW-1:0]                head_d;
  logic     [        PtrW-1:0]                tail;
  logic     [    RB_CNT_W-1:0]                count_q;
  logic     [    RB_CNT_W-1:0]                count_d;
  logic     [    RB_CNT_W-1:0]                credit_q;
  logic     [    RB_CNT_W-1:0]                credit_d;
  logic     [RENAME_WIDTH-1:0]                head_valid_q;
  logic     [RENAME_WIDTH-1:0]                head_valid_d;

  logic     [RENAME_WIDTH-1:0]                mine;
  logic     [RENAME_WIDTH-1:0][GRP_CNT_W-1:0] rank;
  logic     [   GRP_CNT_W-1:0]                written;
  logic     [   GRP_CNT_W-1:0]                shift;
  rb_need_t [      SeqLen-1:0]                seq_need;

  // Rank slots of this thread
  always_comb begin
    written = '0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      mine[s] = dec_valid_i[s] && (dec_uop_i[s].tid == tid_t'(THREAD));
      rank[s] = written;
      written = written + GRP_CNT_W'(mine[s]);
    end
  end

  // Write new uops behind the held ones. The uop payload stays in place and is
  // read through the head pointer, so the late pick only moves the pointer.
  assign tail = head_q + PtrW'(count_q);

  for (genvar i = 0; i < RB_DEPTH; i++) begin : g_entry
    always_comb begin
      entry_uop_d[i] = entry_uop_q[i];
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        if (mine[s] && (tail + PtrW'(rank[s]) == PtrW'(i))) begin
          entry_uop_d[i] = dec_uop_i[s];
        end
      end
    end
  end

  // Line up held needs followed by the new ones
  for (genvar j = 0; j < SeqLen; j++) begin : g_seq
    always_comb begin
      if (j < RB_DEPTH) begin
        seq_need[j] = entry_need_q[j%RB_DEPTH];
      end else begin
        seq_need[j] = '0;
      end
      if (SeqW'(j) >= SeqW'(count_q)) begin
        for (int s = 0; s < RENAME_WIDTH; s++) begin
          if (mine[s] && (SeqW'(count_q) + SeqW'(rank[s]) == SeqW'(j))) begin
            seq_need[j] = uop_need(dec_uop_i[s]);
          end
        end
      end
    end
  end

  // Shift the needs so that admission reads the head from flops
  assign shift = take_i ? take_count_i : '0;

  for (genvar i = 0; i < RB_DEPTH; i++) begin : g_need
    always_comb begin
      entry_need_d[i] = seq_need[i];
      for (int p = 1; p <= RENAME_WIDTH; p++) begin
        if (shift == GRP_CNT_W'(p)) begin
          entry_need_d[i] = seq_need[i+p];
        end
      end
    end
  end

  // Count entries and credits
  always_comb begin
    head_d = head_q + PtrW'(shift);
    if (drop_i) begin
      count_d  = '0;
      credit_d = count_q + RB_CNT_W'(written);
    end else begin
      count_d  = count_q - RB_CNT_W'(shift) + RB_CNT_W'(written);
      credit_d = RB_CNT_W'(shift);
    end
  end

  // Register the head slot valids, because count_q fans out too widely to
  // reach admission early in RN0
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      head_valid_d[k] = count_d > RB_CNT_W'(k);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      count_q      <= '0;
      credit_q     <= '0;
      head_valid_q <= '0;
    end else begin
      head_q       <= head_d;
      count_q      <= count_d;
      credit_q     <= credit_d;
      head_valid_q <= head_valid_d;
    end
  end

  // Payload flops need no reset because count_q qualifies them
  always_ff @(posedge clk_i) begin
    entry_uop_q  <= entry_uop_d;
    entry_need_q <= entry_need_d;
  end

  // Drive the head group
  for (genvar k = 0; k < RENAME_WIDTH; k++) begin : g_head
    always_comb begin
      head_src_o[k][0]     = entry_uop_q[head_q+PtrW'(k)].src1;
      head_src_o[k][1]     = entry_uop_q[head_q+PtrW'(k)].src2;
      head_src_o[k][2]     = entry_uop_q[head_q+PtrW'(k)].src3;
      head_dst_o[k]        = entry_uop_q[head_q+PtrW'(k)].dst;
      head_need_o[k]       = entry_need_q[k];
      head_need_o[k].valid = head_valid_q[k];
    end
  end

  assign entry_uop_o = entry_uop_q;
  assign head_o      = head_q;
  assign count_o     = count_q;
  assign credit_o    = credit_q;

  // Require a power-of-two depth for the wrapping head pointer
  if ((1 << PtrW) != RB_DEPTH) begin : g_depth_check
    $error("rename buffer depth must be a power of two");
  end

  // Check credits and picks
  `RKS_ASSERT_INV(a_rb_no_overflow, drop_i || ((32)'(count_q) + (32)'(written) <= RB_DEPTH))
  `RKS_ASSERT_INV(a_rb_take_le_count, !take_i || (RB_CNT_W'(take_count_i) <= count_q))
  `RKS_ASSERT_INV(a_rb_count_range, (32)'(count_q) <= RB_DEPTH)

  for (genvar k = 0; k < RENAME_WIDTH; k++) begin : g_chk_head
    `RKS_ASSERT_INV(a_rb_head_valid, head_valid_q[k] == (count_q > RB_CNT_W'(k)))
  end

endmodule
