// Pipelined 64 x 64 multiplier

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_exu_mul
  import rks_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  squash_t       squash_i,
    input  ldvec_t        ld_cancel_i,
    input  logic          valid_i,
    input  logic    [4:0] op_i,
    input  logic          word_i,
    input  tid_t          tid_i,
    input  robid_t        robid_i,
    input  pr_t           pdst_i,
    input  ldvec_t        ldvec_i,
    input  xlen_t         a_i,
    input  xlen_t         b_i,
    output logic          valid_o,
    output tid_t          tid_o,
    output robid_t        robid_o,
    output pr_t           pdst_o,
    output xlen_t         result_o
);

  localparam int unsigned DIGIT_W = 16;
  localparam int unsigned DIGITS = XLEN / DIGIT_W;
  localparam int unsigned PROD_W = 2 * XLEN;
  localparam int unsigned EVEN_ROWS = 3;
  localparam int unsigned ODD_ROWS = 4;
  localparam int unsigned ROWS = EVEN_ROWS + ODD_ROWS + 3;

  typedef logic [2*DIGIT_W-1:0] digit_prod_t;
  typedef logic [PROD_W-1:0] prod_row_t;

  typedef struct packed {
    prod_row_t sums;
    prod_row_t carries;
  } csa_t;

  typedef struct packed {
    logic   valid;
    tid_t   tid;
    robid_t robid;
    pr_t    pdst;
    ldvec_t ldvec;
  } stage_ctrl_t;

  // The row packing below places digit products by the parity of i + j
  if (DIGITS != 4) begin : g_bad_digits
    $error("rks_exu_mul: row packing assumes four 16-bit digits");
  end

  function automatic csa_t csa(prod_row_t x, prod_row_t y, prod_row_t z);
    csa_t r;
    r.sums = x ^ y ^ z;
    r.carries = ((x & y) | (x & z) | (y & z)) << 1;
    return r;
  endfunction

  function automatic logic killed(tid_t tid, robid_t robid, ldvec_t ldvec, squash_t sq,
                                  ldvec_t cancel);
    return squash_hit(sq, tid, robid) || ((ldvec & cancel) != '0);
  endfunction

  mul_op_e                              op;
  logic                                 a_signed;
  logic                                 b_signed;
  stage_ctrl_t                          ctrl1_d;
  stage_ctrl_t                          ctrl1_q;
  stage_ctrl_t                          ctrl2_d;
  stage_ctrl_t                          ctrl2_q;

  digit_prod_t [DIGITS-1:0][DIGITS-1:0] prod_d;
  digit_prod_t [DIGITS-1:0][DIGITS-1:0] prod_q;
  xlen_t                                corr_a_d;
  xlen_t                                corr_a_q;
  xlen_t                                corr_b_d;
  xlen_t                                corr_b_q;
  logic                                 high1_q;
  logic                                 word1_q;

  prod_row_t                            rows         [ROWS];
  prod_row_t                            level1       [   7];
  prod_row_t                            level2       [   5];
  prod_row_t                            level3       [   4];
  prod_row_t                            level4       [   3];
  csa_t                                 tree_out;
  logic        [    XLEN:0]             low_sum;
  xlen_t                                low_q;
  logic                                 low_carry_q;
  xlen_t                                high_sum_q;
  xlen_t                                high_carry_q;
  logic                                 high2_q;
  logic                                 word2_q;
  xlen_t                                high;

  assign op       = mul_op_e'(op_i);
  assign a_signed = (op == MUL_MULH) || (op == MUL_MULHSU);
  assign b_signed = op == MUL_MULH;

  // Stage 1: sixteen 16 x 16 digit products
  always_comb begin
    for (int unsigned i = 0; i < DIGITS; i++) begin
      for (int unsigned j = 0; j < DIGITS; j++) begin
        prod_d[i][j] = a_i[i*DIGIT_W+:DIGIT_W] * b_i[j*DIGIT_W+:DIGIT_W];
      end
    end
  end

  // Correct the unsigned product for negative signed operands. The tree
  // subtracts the other operand from the high half for each of them.
  assign corr_a_d = (a_signed && a_i[XLEN-1]) ? b_i : '0;
  assign corr_b_d = (b_signed && b_i[XLEN-1]) ? a_i : '0;

  assign ctrl1_d  = '{valid: valid_i, tid: tid_i, robid: robid_i, pdst: pdst_i, ldvec: ldvec_i};

  // Stage 2: carry-save tree and the low half add
  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      rows[r] = '0;
    end
    for (int unsigned i = 0; i < DIGITS; i++) begin
      for (int unsigned j = 0; j < DIGITS; j++) begin
        int unsigned k;
        int unsigned idx;
        k   = i + j;
        idx = (k >= DIGITS) ? i - (k - DIGITS + 1) : i;
        if (k % 2 == 0) begin
          rows[idx][k*DIGIT_W+:2*DIGIT_W] = prod_q[i][j];
        end else begin
          rows[EVEN_ROWS+idx][k*DIGIT_W+:2*DIGIT_W] = prod_q[i][j];
        end
      end
    end
    rows[ROWS-3] = {~corr_a_q, {XLEN{1'b0}}};
    rows[ROWS-2] = {~corr_b_q, {XLEN{1'b0}}};
    rows[ROWS-1] = prod_row_t'(2) << XLEN;
  end

  always_comb begin
    csa_t c;
    c         = csa(rows[0], rows[1], rows[2]);
    level1[0] = c.sums;
    level1[1] = c.carries;
    c         = csa(rows[3], rows[4], rows[5]);
    level1[2] = c.sums;
    level1[3] = c.carries;
    c         = csa(rows[6], rows[7], rows[8]);
    level1[4] = c.sums;
    level1[5] = c.carries;
    level1[6] = rows[9];

    c         = csa(level1[0], level1[1], level1[2]);
    level2[0] = c.sums;
    level2[1] = c.carries;
    c         = csa(level1[3], level1[4], level1[5]);
    level2[2] = c.sums;
    level2[3] = c.carries;
    level2[4] = level1[6];

    c         = csa(level2[0], level2[1], level2[2]);
    level3[0] = c.sums;
    level3[1] = c.carries;
    level3[2] = level2[3];
    level3[3] = level2[4];

    c         = csa(level3[0], level3[1], level3[2]);
    level4[0] = c.sums;
    level4[1] = c.carries;
    level4[2] = level3[3];

    tree_out  = csa(level4[0], level4[1], level4[2]);
  end

  assign low_sum = {1'b0, tree_out.sums[XLEN-1:0]} + {1'b0, tree_out.carries[XLEN-1:0]};

  always_comb begin
    ctrl2_d = ctrl1_q;
    ctrl2_d.valid = ctrl1_q.valid &&
        !killed(ctrl1_q.tid, ctrl1_q.robid, ctrl1_q.ldvec, squash_i, ld_cancel_i);
  end

  // Stage 3: high half add and result select
  assign high = high_sum_q + high_carry_q + XLEN'(low_carry_q);

  always_comb begin
    if (high2_q) begin
      result_o = high;
    end else if (word2_q) begin
      result_o = {{32{low_q[31]}}, low_q[31:0]};
    end else begin
      result_o = low_q;
    end
  end

  assign valid_o = ctrl2_q.valid && !killed(
      ctrl2_q.tid, ctrl2_q.robid, ctrl2_q.ldvec, squash_i, ld_cancel_i
  );
  assign tid_o = ctrl2_q.tid;
  assign robid_o = ctrl2_q.robid;
  assign pdst_o = ctrl2_q.pdst;

  // Stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl1_q <= '0;
      ctrl2_q <= '0;
    end else begin
      ctrl1_q <= ctrl1_d;
      ctrl2_q <= ctrl2_d;
    end
  end

  // Datapath, loaded only behind a valid uop
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      prod_q   <= prod_d;
      corr_a_q <= corr_a_d;
      corr_b_q <= corr_b_d;
      high1_q  <= op != MUL_MUL;
      word1_q  <= word_i;
    end
    if (ctrl1_q.valid) begin
      low_q        <= low_sum[XLEN-1:0];
      low_carry_q  <= low_sum[XLEN];
      high_sum_q   <= tree_out.sums[PROD_W-1:XLEN];
      high_carry_q <= tree_out.carries[PROD_W-1:XLEN];
      high2_q      <= high1_q;
      word2_q      <= word1_q;
    end
  end

  `RKS_ASSERT(MulOpKnown, valid_i |-> (op_i <= 5'(MUL_MULHU)))
  `RKS_ASSERT(MulWordIsMul, (valid_i && word_i) |-> (op == MUL_MUL))

endmodule
