// Branch and jump resolution

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_exu_branch
  import rks_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  uop_class_e       uclass_i,
    input  logic       [4:0] op_i,
    input  xlen_t            a_i,
    input  xlen_t            b_i,
    input  xlen_t            imm_i,
    input  xlen_t            pc_i,
    input  logic             rvc_i,
    input  xlen_t            pred_npc_i,
    output xlen_t            link_o,
    output xlen_t            npc_o,
    output logic             mispredict_o
);

  br_op_e op;
  xlen_t  pc_target;
  xlen_t  jalr_sum;
  xlen_t  jalr_target;
  logic   equal;
  logic   less;
  logic   less_unsigned;
  logic   taken;

  assign op            = br_op_e'(op_i);

  // Form both candidate targets from flops ahead of the compare
  assign link_o        = pc_i + (rvc_i ? XLEN'(2) : XLEN'(4));
  assign pc_target     = pc_i + imm_i;
  assign jalr_sum      = a_i + imm_i;
  assign jalr_target   = jalr_sum & ~XLEN'(1);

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

  // Pick the next PC. The late condition only selects between two compares
  // that start from flops, to keep it off the equality path.
  always_comb begin
    unique case (uclass_i)
      UC_JAL: begin
        npc_o        = pc_target;
        mispredict_o = pc_target != pred_npc_i;
      end
      UC_JALR: begin
        npc_o        = jalr_target;
        mispredict_o = jalr_target != pred_npc_i;
      end
      default: begin
        npc_o        = taken ? pc_target : link_o;
        mispredict_o = taken ? (pc_target != pred_npc_i) : (link_o != pred_npc_i);
      end
    endcase
  end

  `RKS_ASSERT(
      BranchOpKnown,
      (valid_i && uclass_i == UC_BRANCH) |-> (op inside {BR_EQ, BR_NE, BR_LT, BR_GE, BR_LTU, BR_GEU}))

endmodule
