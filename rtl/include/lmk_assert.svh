// Assertion macros shared by every module.
`ifndef LMK_ASSERT_SVH
`define LMK_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent property, disabled in reset and on the edge that releases it. The released reset
// rises on a clock edge, where the flops still see it low, so that edge is not checked.
`define LMK_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) ($past(rst_n) |-> (prop))) \
    else $error("assertion %m failed");

// Signal known outside reset
`define LMK_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (!$isunknown(sig))) \
    else $error("assertion %m failed: unknown value");

// Valid held with stable payload until ready
`define LMK_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) \
    ($past(rst_n) && (valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("assertion %m failed: handshake dropped or changed");

`define LMK_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define LMK_ASSERT(name, prop, clk, rst_n)
`define LMK_ASSERT_KNOWN(name, sig, clk, rst_n)
`define LMK_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define LMK_COVER(name, prop, clk, rst_n)

`endif

// Immediate form of a property for the formal flow, which takes one clocked expression only
`ifdef FORMAL
`define LMK_PROVE(name, expr, clk, rst_n) \
  always_ff @(posedge clk) begin \
    if (rst_n) name: assert (expr); \
  end
`else
`define LMK_PROVE(name, expr, clk, rst_n)
`endif

`endif
