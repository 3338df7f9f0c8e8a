// =============================================================================
// wry_assert.svh : concurrent assertion macros
// =============================================================================

`ifndef WRY_ASSERT_SVH
`define WRY_ASSERT_SVH

// Assertions are compiled out for synthesis and for the equivalence and
// elaboration flows, which do not accept concurrent properties.
`ifndef SYNTHESIS

`define WRY_ASSERT(NAME, PROP) \
  NAME: assert property (@(posedge clk_i) disable iff (!rst_ni) (PROP)) \
    else $error("assertion %s failed", `"NAME`");

`define WRY_ASSERT_CLK(NAME, CLK, PROP) \
  NAME: assert property (@(posedge CLK) disable iff (!rst_ni) (PROP)) \
    else $error("assertion %s failed", `"NAME`");

`define WRY_ASSERT_KNOWN(NAME, SIG) \
  NAME: assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(SIG))) \
    else $error("assertion %s failed", `"NAME`");

`define WRY_ASSUME_STABLE(NAME, VALID, READY, DATA) \
  NAME: assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((VALID) && !(READY)) |=> ((VALID) && $stable(DATA))) \
    else $error("assertion %s failed", `"NAME`");

`define WRY_COVER(NAME, PROP) \
  NAME: cover property (@(posedge clk_i) disable iff (!rst_ni) (PROP));

`else

`define WRY_ASSERT(NAME, PROP)
`define WRY_ASSERT_CLK(NAME, CLK, PROP)
`define WRY_ASSERT_KNOWN(NAME, SIG)
`define WRY_ASSUME_STABLE(NAME, VALID, READY, DATA)
`define WRY_COVER(NAME, PROP)

`endif

`endif
