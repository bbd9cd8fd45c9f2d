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
    output ldvec_t        ldvec_o,
    output xlen_t         result_o
);

  localparam int unsigned DIGIT_W = 16;
  localparam int unsigned DIGITS = XLEN / DIGIT_W;
  localparam int unsigned PROD_W = 2 * XLEN;
  localparam int unsigned EVEN_ROWS = 3;
  localparam int unsigned ODD_ROWS = 4;
  localparam int unsigned PAIR_ROWS = EVEN_ROWS + ODD_ROWS;
  localparam int unsigned ROWS = 2 * PAIR_ROWS + 3;

  typedef logic [2*DIGIT_W-1:0] digit_prod_t;
  typedef logic [PROD_W-1:0] prod_row_t;
  typedef prod_row_t tree_rows_t[ROWS];

  typedef struct packed {
    prod_row_t sums;
    prod_row_t carries;
  } csa_t;

  // Digit product in carry-save form. Both halves fit the product width,
  // because they are not negative and add up to the product exactly.
  typedef struct packed {
    digit_prod_t sums;
    digit_prod_t carries;
  } digit_pair_t;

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

  // Reduce count rows to two with levels of 3:2 compressors
  function automatic csa_t reduce(tree_rows_t rows_in, int unsigned count_in);
    tree_rows_t  rows;
    tree_rows_t  next;
    int unsigned count;
    int unsigned groups;
    csa_t        c;
    rows  = rows_in;
    count = count_in;
    for (int unsigned level = 0; level < ROWS; level++) begin
      if (count > 2) begin
        groups = 0;
        for (int unsigned g = 1; g <= ROWS; g++) begin
          if (3 * g <= count) begin
            groups = g;
          end
        end
        for (int unsigned r = 0; r < ROWS; r++) begin
          next[r] = '0;
        end
        for (int unsigned g = 0; 3 * g + 2 < ROWS; g++) begin
          if (g < groups) begin
            c           = csa(rows[3*g], rows[3*g+1], rows[3*g+2]);
            next[2*g]   = c.sums;
            next[2*g+1] = c.carries;
          end
        end
        for (int unsigned r = 0; r < ROWS; r++) begin
          if (r >= 3 * groups && r < count) begin
            next[r-groups] = rows[r];
          end
        end
        rows  = next;
        count = count - groups;
      end
    end
    c.sums    = rows[0];
    c.carries = rows[1];
    return c;
  endfunction

  // 16 x 16 digit product without its final add
  function automatic digit_pair_t digit_product(logic [DIGIT_W-1:0] x, logic [DIGIT_W-1:0] y);
    tree_rows_t  rows;
    csa_t        c;
    digit_pair_t r;
    for (int unsigned i = 0; i < ROWS; i++) begin
      rows[i] = '0;
    end
    for (int unsigned i = 0; i < DIGIT_W; i++) begin
      rows[i] = {{(PROD_W - DIGIT_W) {1'b0}}, y[i] ? x : '0} << i;
    end
    c         = reduce(rows, DIGIT_W);
    r.sums    = c.sums[2*DIGIT_W-1:0];
    r.carries = c.carries[2*DIGIT_W-1:0];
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

  digit_pair_t [DIGITS-1:0][DIGITS-1:0] prod_d;
  digit_pair_t [DIGITS-1:0][DIGITS-1:0] prod_q;
  xlen_t                                corr_a_d;
  xlen_t                                corr_a_q;
  xlen_t                                corr_b_d;
  xlen_t                                corr_b_q;
  logic                                 high1_q;
  logic                                 word1_q;

  tree_rows_t                           rows;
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

  // Stage 1: sixteen 16 x 16 digit products, each kept as two rows so that no
  // carry chain follows the operand bypass. One assignment per product keeps
  // each tree within the front end's loop-unroll limit.
  for (genvar i = 0; i < DIGITS; i++) begin : g_digit_a
    for (genvar j = 0; j < DIGITS; j++) begin : g_digit_b
      assign prod_d[i][j] = digit_product(a_i[i*DIGIT_W+:DIGIT_W], b_i[j*DIGIT_W+:DIGIT_W]);
    end
  end

  // Correct the unsigned product for negative signed operands. The tree
  // subtracts the other operand from the high half for each of them.
  assign corr_a_d = (a_signed && a_i[XLEN-1]) ? b_i : '0;
  assign corr_b_d = (b_signed && b_i[XLEN-1]) ? a_i : '0;

  // Drop killed uops from each stage's next state only
  always_comb begin
    ctrl1_d       = '{valid: valid_i, tid: tid_i, robid: robid_i, pdst: pdst_i, ldvec: ldvec_i};
    ctrl1_d.valid = valid_i && !killed(tid_i, robid_i, ldvec_i, squash_i, ld_cancel_i);
  end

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
        if (k % 2 != 0) begin
          idx = EVEN_ROWS + idx;
        end
        rows[idx][k*DIGIT_W+:2*DIGIT_W]           = prod_q[i][j].sums;
        rows[PAIR_ROWS+idx][k*DIGIT_W+:2*DIGIT_W] = prod_q[i][j].carries;
      end
    end
    rows[ROWS-3] = {~corr_a_q, {XLEN{1'b0}}};
    rows[ROWS-2] = {~corr_b_q, {XLEN{1'b0}}};
    rows[ROWS-1] = prod_row_t'(2) << XLEN;
    tree_out     = reduce(rows, ROWS);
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

  // rks_exu applies the last stage's kill to the WB flop
  assign valid_o = ctrl2_q.valid;
  assign ldvec_o = ctrl2_q.ldvec;
  assign tid_o   = ctrl2_q.tid;
  assign robid_o = ctrl2_q.robid;
  assign pdst_o  = ctrl2_q.pdst;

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
