module ep_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic meta_q;
  // the internal reset is also read by the disable clause of every assertion
  /* verilator lint_off SYNCASYNCNET */
  logic sync_q;
  /* verilator lint_on SYNCASYNCNET */

  // both edges of the internal reset follow a clock edge, so the message ram
  // pins never move inside the macro's setup and hold window when rst_ni falls
  always_ff @(posedge clk_i) begin
    meta_q <= rst_ni;
    sync_q <= meta_q;
  end

  assign rst_no = sync_q;

endmodule
