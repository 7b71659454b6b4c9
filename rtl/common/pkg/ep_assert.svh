`ifndef EP_ASSERT_SVH
`define EP_ASSERT_SVH

// concurrent assertions, left out of synthesis; a testbench that starts the
// design from a random state keeps them off until its first reset
`ifndef SYNTHESIS
`define EP_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (prop)) \
    else $error("assertion %m failed");
`define EP_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (rst_n !== 1'b1) (prop)) \
    else $error("assumption %m failed");
`define EP_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (rst_n !== 1'b1) (prop));
`define EP_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(sig)) \
    else $error("assertion %m failed: unknown value");
`else
`define EP_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define EP_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define EP_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define EP_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

`endif
