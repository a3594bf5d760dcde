// Assertion macros

`ifndef JY_ASSERT_SVH
`define JY_ASSERT_SVH

`ifndef SYNTHESIS
`define JY_ASSERT_ON
`endif

`ifdef JY_ASSERT_ON

// Concurrent assertion on clk_i, disabled in reset
`define JY_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion %m failed");

// Concurrent assertion with its own clock and reset
`define JY_ASSERT_CLK(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed");

// Valid held with stable payload until ready
`define JY_ASSERT_HANDSHAKE(name, valid, ready, payload) \
  name``_hold : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid) && !(ready)) |=> (valid)) else $error("assertion %m failed"); \
  name``_stable : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid) && !(ready)) |=> $stable(payload)) else $error("assertion %m failed");

// Valid held with stable payload until ready, while enabled.
// Ports that face a neighbour reset by rst_ni directly use this form, since the neighbour may
// drop valid before the block's own reset asserts.
`define JY_ASSERT_HANDSHAKE_EN(name, valid, ready, payload, enable) \
  name``_hold : assert property (@(posedge clk_i) disable iff (!rst_ni || !(enable)) \
    ((valid) && !(ready)) |=> ((valid) || !(enable))) else $error("assertion %m failed"); \
  name``_stable : assert property (@(posedge clk_i) disable iff (!rst_ni || !(enable)) \
    ((valid) && !(ready)) |=> ($stable(payload) || !(enable))) else $error("assertion %m failed");

// Signal never unknown out of reset
`define JY_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("assertion %m failed");

`define JY_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`else

`define JY_ASSERT(name, prop)
`define JY_ASSERT_CLK(name, prop, clk, rst_n)
`define JY_ASSERT_HANDSHAKE(name, valid, ready, payload)
`define JY_ASSERT_HANDSHAKE_EN(name, valid, ready, payload, enable)
`define JY_ASSERT_KNOWN(name, sig)
`define JY_COVER(name, prop)

`endif

`endif
