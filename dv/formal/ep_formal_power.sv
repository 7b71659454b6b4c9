module ep_formal_power #(
    parameter int unsigned ResetClocks = 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic powered_o
);

`ifdef FORMAL

  // rst_ni is held low for the first clocks after power-up
  logic [$clog2(ResetClocks + 1)-1:0] clocks_q = '0;

  always_ff @(posedge clk_i) begin
    if (!powered_o) begin
      clocks_q <= clocks_q + 1'b1;
    end
  end

  assign powered_o = (clocks_q == ($clog2(ResetClocks + 1))'(ResetClocks));

  always_comb begin
    if (!powered_o) begin
      assume (!rst_ni);
    end
  end

`else

  // the testbench holds rst_ni low from the first clock
  assign powered_o = 1'b1;

  logic unused;
  assign unused = clk_i ^ rst_ni;

`endif

endmodule
