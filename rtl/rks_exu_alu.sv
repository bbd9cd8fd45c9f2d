// Integer ALU

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_exu_alu
  import rks_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic  [4:0] op_i,
    input  logic        word_i,
    input  xlen_t       a_i,
    input  xlen_t       b_i,
    input  xlen_t       imm_i,
    input  xlen_t       pc_i,
    output xlen_t       result_o
);

  localparam int unsigned SHAMT_W = $clog2(XLEN);

  alu_op_e               op;
  logic    [SHAMT_W-1:0] shamt;
  xlen_t                 sum;
  xlen_t                 shift_right_in;
  xlen_t                 sll;
  xlen_t                 srl;
  xlen_t                 sra;
  logic                  lt;
  logic                  ltu;
  xlen_t                 result;

  assign op = alu_op_e'(op_i);

  // Share one adder for add and subtract
  assign sum = (op == ALU_SUB) ? (a_i - b_i) : (a_i + b_i);

  // Narrow the shift amount and the source for W forms
  assign shamt = word_i ? {1'b0, b_i[SHAMT_W-2:0]} : b_i[SHAMT_W-1:0];
  assign shift_right_in = word_i ? {{32{(op == ALU_SRA) & a_i[31]}}, a_i[31:0]} : a_i;
  assign sll = a_i << shamt;
  assign srl = shift_right_in >> shamt;
  assign sra = xlen_t'($signed(shift_right_in) >>> shamt);

  assign lt = $signed(a_i) < $signed(b_i);
  assign ltu = a_i < b_i;

  // Select the result
  always_comb begin
    unique case (op)
      ALU_ADD, ALU_SUB: result = sum;
      ALU_SLL:          result = sll;
      ALU_SLT:          result = {{(XLEN - 1) {1'b0}}, lt};
      ALU_SLTU:         result = {{(XLEN - 1) {1'b0}}, ltu};
      ALU_XOR:          result = a_i ^ b_i;
      ALU_SRL:          result = srl;
      ALU_SRA:          result = sra;
      ALU_OR:           result = a_i | b_i;
      ALU_AND:          result = a_i & b_i;
      ALU_LUI:          result = imm_i;
      ALU_AUIPC:        result = pc_i + imm_i;
      default:          result = '0;
    endcase
  end

  // Sign-extend W forms from bit 31
  assign result_o = word_i ? {{32{result[31]}}, result[31:0]} : result;

  `RKS_ASSERT(AluOpKnown, valid_i |-> (op_i <= 5'(ALU_AUIPC)))

endmodule
