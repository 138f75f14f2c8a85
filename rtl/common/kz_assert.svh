// =============================================================================
// kz_assert.svh : concurrent assertion macros
// =============================================================================

`ifndef KZ_ASSERT_SVH
`define KZ_ASSERT_SVH

`ifndef SYNTHESIS
`ifndef KZ_NO_ASSERT

// Checked on every rising clock edge outside reset
`define KZ_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

`define KZ_ASSERT_NEVER(name, cond, clk, rst_n) \
  `KZ_ASSERT(name, !(cond), clk, rst_n)

`define KZ_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `KZ_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define KZ_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: %s", `"name`"); \
  end

`define KZ_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else
`define KZ_ASSERT(name, prop, clk, rst_n)
`define KZ_ASSERT_NEVER(name, cond, clk, rst_n)
`define KZ_ASSERT_KNOWN(name, sig, clk, rst_n)
`define KZ_ASSERT_INIT(name, cond)
`define KZ_COVER(name, prop, clk, rst_n)
`endif
`else
`define KZ_ASSERT(name, prop, clk, rst_n)
`define KZ_ASSERT_NEVER(name, cond, clk, rst_n)
`define KZ_ASSERT_KNOWN(name, sig, clk, rst_n)
`define KZ_ASSERT_INIT(name, cond)
`define KZ_COVER(name, prop, clk, rst_n)
`endif

`endif
