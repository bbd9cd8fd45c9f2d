// Iterative radix-2 divider

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_exu_div
  import rks_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  squash_t       squash_i,
    input  logic          start_i,
    input  logic    [4:0] op_i,
    input  logic          word_i,
    input  tid_t          tid_i,
    input  robid_t        robid_i,
    input  pr_t           pdst_i,
    input  xlen_t         a_i,
    input  xlen_t         b_i,
    output logic          busy_o,
    output logic          valid_o,
    output tid_t          tid_o,
    output robid_t        robid_o,
    output pr_t           pdst_o,
    output xlen_t         result_o
);

  // One cycle in EX, XLEN iterations, then a cycle for the sign fix
  localparam int unsigned ITERATIONS = XLEN;
  localparam int unsigned LAST_COUNT = DIV_LATENCY - 2;
  localparam int unsigned COUNT_W = $clog2(LAST_COUNT + 1);

  if (DIV_LATENCY < ITERATIONS + 2) begin : g_bad_latency
    $error("rks_exu_div: DIV_LATENCY is too short for the iterations");
  end

  div_op_e               op;
  logic                  is_signed;
  logic                  want_rem;
  xlen_t                 dividend;
  xlen_t                 divisor;
  logic                  dividend_neg;
  logic                  divisor_neg;
  logic                  divisor_zero;

  logic                  active_q;
  logic                  alive_q;
  logic                  first_q;
  logic    [COUNT_W-1:0] count_q;
  logic                  last;
  tid_t                  tid_q;
  robid_t                robid_q;
  pr_t                   pdst_q;
  logic                  want_rem_q;
  logic                  word_q;
  logic                  quot_neg_q;
  logic                  rem_neg_q;
  logic                  dividend_neg_q;
  logic                  divisor_neg_q;
  xlen_t                 quot_q;
  xlen_t                 rem_q;
  xlen_t                 divisor_q;

  xlen_t                 quot_in;
  logic    [     XLEN:0] trial;
  xlen_t                 magnitude;
  logic                  negate;
  xlen_t                 signed_result;

  assign op        = div_op_e'(op_i);
  assign is_signed = (op == DIV_DIV) || (op == DIV_REM);
  assign want_rem  = (op == DIV_REM) || (op == DIV_REMU);

  // Extend W-form operands from bit 31
  always_comb begin
    dividend = a_i;
    divisor  = b_i;
    if (word_i) begin
      dividend = {{32{is_signed & a_i[31]}}, a_i[31:0]};
      divisor  = {{32{is_signed & b_i[31]}}, b_i[31:0]};
    end
  end

  assign dividend_neg  = is_signed && dividend[XLEN-1];
  assign divisor_neg   = is_signed && divisor[XLEN-1];
  assign divisor_zero  = divisor == '0;

  // Take the dividend's magnitude in the first iteration, so that no carry
  // chain follows the operand bypass in EX
  assign quot_in       = (first_q && dividend_neg_q) ? (~quot_q + XLEN'(1)) : quot_q;

  // Shift one quotient bit in per cycle. divisor_q holds the divisor when it is
  // negative and its complement otherwise, so adding it with the carry-in
  // subtracts the magnitude.
  assign trial         = {rem_q, quot_in[XLEN-1]} + {1'b1, divisor_q} + (XLEN + 1)'(!divisor_neg_q);

  assign last          = active_q && (count_q == COUNT_W'(LAST_COUNT));
  assign busy_o        = active_q && !last;

  // Restore the signs in the last cycle. Divide by zero leaves the quotient
  // all ones. Signed overflow needs no special path, because the magnitudes
  // are unsigned.
  assign magnitude     = want_rem_q ? rem_q : quot_q;
  assign negate        = want_rem_q ? rem_neg_q : quot_neg_q;
  assign signed_result = negate ? (~magnitude + XLEN'(1)) : magnitude;
  assign result_o      = word_q ? {{32{signed_result[31]}}, signed_result[31:0]} : signed_result;

  // rks_exu applies the squash of the last cycle to the WB flop
  assign valid_o       = last && alive_q;
  assign tid_o         = tid_q;
  assign robid_o       = robid_q;
  assign pdst_o        = pdst_q;

  // Sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      alive_q  <= 1'b0;
      first_q  <= 1'b0;
      count_q  <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      alive_q  <= !squash_hit(squash_i, tid_i, robid_i);
      first_q  <= 1'b1;
      count_q  <= '0;
    end else if (active_q) begin
      active_q <= !last;
      alive_q  <= alive_q && !last && !squash_hit(squash_i, tid_q, robid_q);
      first_q  <= 1'b0;
      count_q  <= count_q + COUNT_W'(1);
    end
  end

  // Operands and iteration
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      tid_q          <= tid_i;
      robid_q        <= robid_i;
      pdst_q         <= pdst_i;
      want_rem_q     <= want_rem;
      word_q         <= word_i;
      quot_neg_q     <= (dividend_neg ^ divisor_neg) && !divisor_zero;
      rem_neg_q      <= dividend_neg;
      dividend_neg_q <= dividend_neg;
      divisor_neg_q  <= divisor_neg;
      quot_q         <= dividend;
      divisor_q      <= divisor_neg ? divisor : ~divisor;
      rem_q          <= '0;
    end else if (active_q && (count_q < COUNT_W'(ITERATIONS))) begin
      if (trial[XLEN]) begin
        rem_q  <= {rem_q[XLEN-2:0], quot_in[XLEN-1]};
        quot_q <= {quot_in[XLEN-2:0], 1'b0};
      end else begin
        rem_q  <= trial[XLEN-1:0];
        quot_q <= {quot_in[XLEN-2:0], 1'b1};
      end
    end
  end

  `RKS_ASSERT(DivStartWhenIdle, start_i |-> !busy_o)
  `RKS_ASSERT(DivOpKnown, start_i |-> (op_i <= 5'(DIV_REMU)))

endmodule
