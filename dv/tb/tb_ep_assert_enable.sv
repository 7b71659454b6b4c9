module tb_ep_assert_enable (
    input logic clk,
    input logic rst_n
);

  // the design starts from a random state, so every assertion below the
  // testbench top stays off until the first reset has reached every flop
  int unsigned reset_edges;

  initial begin
    reset_edges = 0;
    $assertoff;
  end

  always @(posedge clk) begin
    if (!rst_n && (reset_edges < 3)) begin
      reset_edges <= reset_edges + 1;
    end
    if (!rst_n && (reset_edges == 2)) begin
      $asserton;
    end
  end

endmodule
