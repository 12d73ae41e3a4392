// =============================================================================
// dtq_assert.svh : assertion macros used in every module
// =============================================================================

`ifndef DTQ_ASSERT_SVH
`define DTQ_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent assertion on clk_i, disabled in reset
`define DTQ_ASSERT(NAME, PROP) \
  NAME : assert property (@(posedge clk_i) disable iff (!rst_ni) (PROP)) \
    else $error("assertion %m failed");

// Concurrent assertion on an explicit clock and reset
`define DTQ_ASSERT_CLK(NAME, CLK, RSTN, PROP) \
  NAME : assert property (@(posedge CLK) disable iff (!RSTN) (PROP)) \
    else $error("assertion %m failed");

// Valid held and payload stable until ready
`define DTQ_ASSERT_HANDSHAKE(NAME, VALID, READY, DATA) \
  NAME : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((VALID) && !(READY)) |=> ((VALID) && $stable(DATA))) \
    else $error("handshake %m broken");

// Signal never unknown out of reset
`define DTQ_ASSERT_KNOWN(NAME, SIG) \
  NAME : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(SIG)) \
    else $error("unknown value %m");

// Cover point
`define DTQ_COVER(NAME, PROP) \
  NAME : cover property (@(posedge clk_i) disable iff (!rst_ni) (PROP));

`else

`define DTQ_ASSERT(NAME, PROP)
`define DTQ_ASSERT_CLK(NAME, CLK, RSTN, PROP)
`define DTQ_ASSERT_HANDSHAKE(NAME, VALID, READY, DATA)
`define DTQ_ASSERT_KNOWN(NAME, SIG)
`define DTQ_COVER(NAME, PROP)

`endif

`endif
