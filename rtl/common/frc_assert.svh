// ============================================================================
// frc_assert.svh : assertion and cover macros
// ============================================================================

`ifndef FRC_ASSERT_SVH
`define FRC_ASSERT_SVH

// Assertions are compiled only in simulation. Synthesis and the elaboration
// check define SYNTHESIS, so no property reaches a netlist.
`ifndef SYNTHESIS
`define FRC_ASSERT_ON
`endif

`ifdef FRC_ASSERT_ON

// ----------------------------------------------------------------------------
// Explicit clock and reset
// ----------------------------------------------------------------------------
`define FRC_ASSERT_CLK(NAME, PROP, CLK, RST_N) \
  NAME: assert property (@(posedge CLK) disable iff (!(RST_N)) (PROP)) \
    else $error("%m: assertion %s failed", `"NAME`");

`define FRC_ASSUME_CLK(NAME, PROP, CLK, RST_N) \
  NAME: assume property (@(posedge CLK) disable iff (!(RST_N)) (PROP)) \
    else $error("%m: assumption %s failed", `"NAME`");

`define FRC_COVER_CLK(NAME, PROP, CLK, RST_N) \
  NAME: cover property (@(posedge CLK) disable iff (!(RST_N)) (PROP));

// ----------------------------------------------------------------------------
// Default clk_i and rst_ni
// ----------------------------------------------------------------------------
`define FRC_ASSERT(NAME, PROP) `FRC_ASSERT_CLK(NAME, PROP, clk_i, rst_ni)
`define FRC_ASSUME(NAME, PROP) `FRC_ASSUME_CLK(NAME, PROP, clk_i, rst_ni)
`define FRC_COVER(NAME, PROP) `FRC_COVER_CLK(NAME, PROP, clk_i, rst_ni)

// ----------------------------------------------------------------------------
// Common handshake and value checks
// ----------------------------------------------------------------------------
// A valid that is not yet accepted holds itself and its payload.
`define FRC_ASSERT_STABLE(NAME, VALID, READY, DATA) \
  `FRC_ASSERT(NAME, (VALID) && !(READY) |=> (VALID) && $stable(DATA))

`define FRC_ASSERT_STABLE_CLK(NAME, VALID, READY, DATA, CLK, RST_N) \
  `FRC_ASSERT_CLK(NAME, (VALID) && !(READY) |=> (VALID) && $stable(DATA), CLK, RST_N)

`define FRC_ASSERT_KNOWN(NAME, SIG) `FRC_ASSERT(NAME, !$isunknown(SIG))

`define FRC_ASSERT_KNOWN_CLK(NAME, SIG, CLK, RST_N) \
  `FRC_ASSERT_CLK(NAME, !$isunknown(SIG), CLK, RST_N)

// Immediate check for the final block of a testbench or an elaboration-time
// parameter rule.
`define FRC_ASSERT_INIT(NAME, EXPR) \
  initial begin : NAME \
    assert (EXPR) else $fatal(1, "%m: parameter check %s failed", `"NAME`"); \
  end

`else

`define FRC_ASSERT_CLK(NAME, PROP, CLK, RST_N)
`define FRC_ASSUME_CLK(NAME, PROP, CLK, RST_N)
`define FRC_COVER_CLK(NAME, PROP, CLK, RST_N)
`define FRC_ASSERT(NAME, PROP)
`define FRC_ASSUME(NAME, PROP)
`define FRC_COVER(NAME, PROP)
`define FRC_ASSERT_STABLE(NAME, VALID, READY, DATA)
`define FRC_ASSERT_STABLE_CLK(NAME, VALID, READY, DATA, CLK, RST_N)
`define FRC_ASSERT_KNOWN(NAME, SIG)
`define FRC_ASSERT_KNOWN_CLK(NAME, SIG, CLK, RST_N)
`define FRC_ASSERT_INIT(NAME, EXPR)

`endif

`endif
