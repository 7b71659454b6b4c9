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

`ifndef SYNTHESIS
  always_ff @(posedge clk_i) begin
    if (sync_q == 1'b0) begin
      if (ep_sim_pkg::reset_key == ep_sim_pkg::ResetHeldKey) begin
        ep_sim_pkg::reset_key <= ep_sim_pkg::ResetSeenKey;
      end else if (ep_sim_pkg::reset_key != ep_sim_pkg::ResetSeenKey) begin
        ep_sim_pkg::reset_key <= ep_sim_pkg::ResetHeldKey;
      end
    end
  end
`endif

endmodule
