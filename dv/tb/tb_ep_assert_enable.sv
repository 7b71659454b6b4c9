module tb_ep_assert_enable (
    input logic clk,
    input logic rst_n
);

  // the design starts from a random state, so every assertion below the
  // testbench top stays off until the first reset has reached every flop;
  // the switch is made once, so that nothing here runs on later clocks
  initial begin
    $assertoff;
    repeat (3) @(posedge clk iff !rst_n);
    $asserton;
  end

endmodule
