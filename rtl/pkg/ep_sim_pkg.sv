package ep_sim_pkg;

`ifndef SYNTHESIS
  // assertions stay off until the core has been in reset once, because a
  // random power-up state is not a state the design must keep its rules in;
  // a key rather than a flag, so that a random start value cannot enable them,
  // set only after reset was low at two clock edges, because flops that start
  // random under a low reset keep their value until the first edge
  localparam int unsigned ResetHeldKey = 32'h5eed_0a1b;
  localparam int unsigned ResetSeenKey = 32'h5eed_0b1c;
  int unsigned reset_key;
`endif

endpackage
