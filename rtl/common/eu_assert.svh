// =============================================================================
// eu_assert.svh : assertion and cover macros
// =============================================================================

`ifndef EU_ASSERT_SVH
`define EU_ASSERT_SVH

`ifndef SYNTHESIS

// =============================================================================
// Concurrent checks on clk_i and rst_ni
// =============================================================================

`define EU_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");

`define EU_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("%m: %s", `"name`");

`define EU_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// Valid/ready rule: a stalled transfer keeps valid and payload until accepted.
`define EU_ASSERT_STABLE_HS(name, valid, ready, payload) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: %s", `"name`");

// =============================================================================
// Explicit clock and reset
// =============================================================================

`define EU_ASSERT_CLK(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

// =============================================================================
// Parameter checks
// =============================================================================

`define EU_ASSERT_INIT(name, expr) \
  initial begin : name \
    assert (expr) \
    else $fatal(1, "%m: %s", `"name`"); \
  end

`else

`define EU_ASSERT(name, prop)
`define EU_ASSERT_KNOWN(name, sig)
`define EU_COVER(name, prop)
`define EU_ASSERT_STABLE_HS(name, valid, ready, payload)
`define EU_ASSERT_CLK(name, prop, clk, rst_n)
`define EU_ASSERT_INIT(name, expr)

`endif

`endif
