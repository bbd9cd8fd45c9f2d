// Branch and jump resolution

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_exu_branch
  import rks_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    // RR stage
    input  xlen_t             rr_pc_i,
    input  logic       [31:0] rr_imm_i,
    input  logic              rr_rvc_i,
    input  xlen_t             rr_pred_npc_i,
    // EX stage
    input  logic              valid_i,
    input  uop_class_e        uclass_i,
    input  logic       [ 4:0] op_i,
    input  xlen_t             a_i,
    input  xlen_t             b_i,
    input  xlen_t             imm_i,
    input  xlen_t             pred_npc_i,
    output xlen_t             link_o,
    output xlen_t             npc_o,
    output logic              mispredict_o
);

  // True when x + y == k, found without a carry chain: every bit of
  // x ^ y ^ k must equal the carry that bit i - 1 would produce if the sum
  // matched k below it
  function automatic logic sum_equals(xlen_t x, xlen_t y, xlen_t k);
    xlen_t carries;
    carries = ((x & y) | ((x ^ y) & ~k)) << 1;
    return (x ^ y ^ k) == carries;
  endfunction

  br_op_e op;
  xlen_t  rr_imm;
  xlen_t  rr_step;
  xlen_t  target_q;
  xlen_t  link_q;
  logic   target_wrong_q;
  logic   link_wrong_q;
  xlen_t  jalr_sum;
  xlen_t  jalr_target;
  xlen_t  jalr_expected;
  logic   jalr_wrong;
  logic   equal;
  logic   less;
  logic   less_unsigned;
  logic   taken;

  assign op = br_op_e'(op_i);

  // Form the taken target, the fall-through and their compares in RR. The
  // EX stage register of rks_prf carries the same uop in the next cycle.
  assign rr_imm = {{(XLEN - 32) {rr_imm_i[31]}}, rr_imm_i};
  assign rr_step = rr_rvc_i ? XLEN'(2) : XLEN'(4);

  always_ff @(posedge clk_i) begin
    target_q       <= rr_pc_i + rr_imm;
    link_q         <= rr_pc_i + rr_step;
    target_wrong_q <= !sum_equals(rr_pc_i, rr_imm, rr_pred_npc_i);
    link_wrong_q   <= !sum_equals(rr_pc_i, rr_step, rr_pred_npc_i);
  end

  // Compare the JALR sum with the prediction without adding first. Bit 0 of
  // the sum is dropped, so the expected value takes it from the sum itself.
  assign jalr_sum      = a_i + imm_i;
  assign jalr_target   = jalr_sum & ~XLEN'(1);
  assign jalr_expected = {pred_npc_i[XLEN-1:1], a_i[0] ^ imm_i[0]};
  assign jalr_wrong    = !sum_equals(a_i, imm_i, jalr_expected) || pred_npc_i[0];

  // Evaluate the condition
  assign equal         = a_i == b_i;
  assign less          = $signed(a_i) < $signed(b_i);
  assign less_unsigned = a_i < b_i;

  always_comb begin
    unique case (op)
      BR_EQ:   taken = equal;
      BR_NE:   taken = !equal;
      BR_LT:   taken = less;
      BR_GE:   taken = !less;
      BR_LTU:  taken = less_unsigned;
      BR_GEU:  taken = !less_unsigned;
      default: taken = 1'b0;
    endcase
  end

  // Pick the next PC. The condition is the last select of the mispredict bit.
  assign link_o = link_q;

  always_comb begin
    unique case (uclass_i)
      UC_JAL: begin
        npc_o        = target_q;
        mispredict_o = target_wrong_q;
      end
      UC_JALR: begin
        npc_o        = jalr_target;
        mispredict_o = jalr_wrong;
      end
      default: begin
        npc_o        = taken ? target_q : link_q;
        mispredict_o = taken ? target_wrong_q : link_wrong_q;
      end
    endcase
  end

  `RKS_ASSERT(
      BranchOpKnown,
      (valid_i && uclass_i == UC_BRANCH) |-> (op inside {BR_EQ, BR_NE, BR_LT, BR_GE, BR_LTU, BR_GEU}))
  `RKS_ASSERT_INV(JalrCompare,
                  !valid_i || (uclass_i != UC_JALR) || (jalr_wrong == (jalr_target != pred_npc_i)))

endmodule
