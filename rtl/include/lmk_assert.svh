// Assertion macros shared by every module.
`ifndef LMK_ASSERT_SVH
`define LMK_ASSERT_SVH

`ifndef SYNTHESIS

// The disable takes the reset as sampled with the properties. The synchronized reset rises just
// after a clock edge, so its current value would enable that edge's attempt on state that was
// still held in reset. The first cycle out of reset is checked.
`define LMK_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!$sampled(rst_n)) (prop)) \
    else $error("assertion %m failed");

// Signal known outside reset
`define LMK_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!$sampled(rst_n)) (!$isunknown(sig))) \
    else $error("assertion %m failed: unknown value");

// Valid held with stable payload until ready
`define LMK_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!$sampled(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("assertion %m failed: handshake dropped or changed");

`define LMK_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!$sampled(rst_n)) (prop));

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
