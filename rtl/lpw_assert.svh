// Assertion macros shared by every module.
`ifndef LPW_ASSERT_SVH
`define LPW_ASSERT_SVH

// Every macro has an _AT form with an explicit clock and active-low reset.
// The plain forms use clk_i and rst_ni of the enclosing module.

`ifdef FORMAL

// FORMAL
// Yosys takes only single-expression clocked properties, so implications are
// written as a plain disjunction and the next-cycle form keeps its antecedent
// in a helper register that reset clears.
`define LPW_ASSERT_AT(name, expr, clk, rst_n) \
  name: assert property (@(posedge clk) !(rst_n) || (expr));
`define LPW_ASSERT_IMPL_AT(name, antecedent, consequent, clk, rst_n) \
  name: assert property (@(posedge clk) !(rst_n) || !(antecedent) || (consequent));
`define LPW_ASSERT_NEXT_AT(name, antecedent, consequent, clk, rst_n) \
  logic name``_armed_q; \
  always_ff @(posedge clk or negedge rst_n) \
    if (!(rst_n)) name``_armed_q <= 1'b0; else name``_armed_q <= (antecedent); \
  name: assert property (@(posedge clk) !(rst_n) || !name``_armed_q || (consequent));
// Formal models have no X, so the check is left out
`define LPW_ASSERT_KNOWN_AT(name, sig, clk, rst_n)
`define LPW_ASSUME_AT(name, expr, clk, rst_n) \
  name: assume property (@(posedge clk) !(rst_n) || (expr));
`define LPW_COVER_AT(name, expr, clk, rst_n) \
  name: cover property (@(posedge clk) (rst_n) && (expr));

`elsif SYNTHESIS

// SYNTHESIS
`define LPW_ASSERT_AT(name, expr, clk, rst_n)
`define LPW_ASSERT_IMPL_AT(name, antecedent, consequent, clk, rst_n)
`define LPW_ASSERT_NEXT_AT(name, antecedent, consequent, clk, rst_n)
`define LPW_ASSERT_KNOWN_AT(name, sig, clk, rst_n)
`define LPW_ASSUME_AT(name, expr, clk, rst_n)
`define LPW_COVER_AT(name, expr, clk, rst_n)

`else

// SIMULATION
`define LPW_ASSERT_AT(name, expr, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (expr)) \
  else $error(`"assertion name failed`");
`define LPW_ASSERT_IMPL_AT(name, antecedent, consequent, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (antecedent) |-> (consequent)) \
  else $error(`"assertion name failed`");
`define LPW_ASSERT_NEXT_AT(name, antecedent, consequent, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (antecedent) |=> (consequent)) \
  else $error(`"assertion name failed`");
// Only four-state simulators can fire this check
`define LPW_ASSERT_KNOWN_AT(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
  else $error(`"assertion name failed (unknown value)`");
`define LPW_ASSUME_AT(name, expr, clk, rst_n) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (expr)) \
  else $error(`"assumption name failed`");
`define LPW_COVER_AT(name, expr, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (expr));

`endif

// DEFAULT CLOCK AND RESET
`define LPW_ASSERT(name, expr) `LPW_ASSERT_AT(name, expr, clk_i, rst_ni)
`define LPW_ASSERT_IMPL(name, antecedent, consequent) \
  `LPW_ASSERT_IMPL_AT(name, antecedent, consequent, clk_i, rst_ni)
`define LPW_ASSERT_NEXT(name, antecedent, consequent) \
  `LPW_ASSERT_NEXT_AT(name, antecedent, consequent, clk_i, rst_ni)
`define LPW_ASSERT_KNOWN(name, sig) `LPW_ASSERT_KNOWN_AT(name, sig, clk_i, rst_ni)
`define LPW_ASSUME(name, expr) `LPW_ASSUME_AT(name, expr, clk_i, rst_ni)
`define LPW_COVER(name, expr) `LPW_COVER_AT(name, expr, clk_i, rst_ni)

// Elaboration-time check on parameters, legal in every flow
`define LPW_ASSERT_STATIC(name, expr) \
  if (!(expr)) begin : name \
    $error(`"parameter check name failed`"); \
  end

`endif
