// Assertion macros

`ifndef QD_ASSERT_SVH
`define QD_ASSERT_SVH

// Synthesis and formal builds define QD_NO_ASSERT or SYNTHESIS to drop the
// concurrent forms, which Yosys cannot read.
`ifdef SYNTHESIS
`define QD_NO_ASSERT
`endif

`ifndef QD_NO_ASSERT

// Property holds on every clock outside reset
`define QD_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Property holds once the inputs are known
`define QD_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"sig`");

// Antecedent implies consequent in the same clock
`define QD_ASSERT_IMPL(name, ante, cons, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (ante) |-> (cons)) \
    else $error("%m: assertion %s failed", `"name`");

// Antecedent implies consequent on the next clock
`define QD_ASSERT_NEXT(name, ante, cons, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (ante) |=> (cons)) \
    else $error("%m: assertion %s failed", `"name`");

// Cover point
`define QD_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Immediate check inside a procedural block
`define QD_ASSERT_I(name, expr) \
  name: assert (expr) else $error("%m: assertion %s failed", `"name`");

`else

`define QD_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define QD_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define QD_ASSERT_IMPL(name, ante, cons, clk = clk_i, rst_n = rst_ni)
`define QD_ASSERT_NEXT(name, ante, cons, clk = clk_i, rst_n = rst_ni)
`define QD_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define QD_ASSERT_I(name, expr)

`endif

`endif
