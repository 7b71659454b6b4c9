package ep_sim_pkg;

`ifndef SYNTHESIS
  // no longer read by the design or listed in ep_bc.f; kept only while the
  // decoder unit testbench still writes it
  localparam int unsigned ResetHeldKey = 32'h5eed_0a1b;
  localparam int unsigned ResetSeenKey = 32'h5eed_0b1c;
  int unsigned reset_key;
`endif

endpackage
