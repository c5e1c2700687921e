// Assertion macros shared by every unit.
`ifndef TK_ASSERT_SVH
`define TK_ASSERT_SVH

`ifndef SYNTHESIS
`ifndef TK_NO_ASSERT

// Property holds on every clock outside reset
`define TK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Signal never unknown outside reset
`define TK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"sig`");

// Held valid keeps its payload until ready
`define TK_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> $stable(payload)) \
    else $error("%m: %s changed while stalled", `"payload`");

// Held valid stays asserted until ready
`define TK_ASSERT_HOLD(name, valid, ready, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> (valid)) \
    else $error("%m: %s dropped before ready", `"valid`");

// Cover point
`define TK_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else
`define TK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define TK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define TK_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define TK_ASSERT_HOLD(name, valid, ready, clk = clk_i, rst_n = rst_ni)
`define TK_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif
`else
`define TK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define TK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define TK_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define TK_ASSERT_HOLD(name, valid, ready, clk = clk_i, rst_n = rst_ni)
`define TK_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
