// Rakvere-SMT assertion macros

`ifndef RKS_ASSERT_SVH
`define RKS_ASSERT_SVH

// Every macro samples on clk_i and is disabled while rst_ni is low.
// RKS_ASSERT takes any property, including implications and sequences.
// RKS_ASSERT_INV takes one Boolean expression, which SymbiYosys also proves
// when the formal harness defines RKS_SBY.

// read_slang defines SYNTHESIS by default, so the formal branch is tested
// first.
`ifdef RKS_SBY

`define RKS_ASSERT(name, prop)
`define RKS_ASSERT_INV(name, expr) \
  always_ff @(posedge clk_i) begin \
    if (rst_ni) begin \
      name: assert (expr); \
    end \
  end
`define RKS_COVER(name, prop)

`elsif SYNTHESIS

`define RKS_ASSERT(name, prop)
`define RKS_ASSERT_INV(name, expr)
`define RKS_COVER(name, prop)

`else

`define RKS_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");
`define RKS_ASSERT_INV(name, expr) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: assertion %s failed", `"name`");
`define RKS_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`endif

`endif
