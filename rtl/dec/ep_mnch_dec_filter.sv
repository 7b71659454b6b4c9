`include "ep_assert.svh"

module ep_mnch_dec_filter #(
    parameter int unsigned Samples = 4
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       rx_p_i,
    input  logic       rx_n_i,
    output logic [1:0] line_next_o,
    output logic [1:0] line_o,
    output logic       change_o
);

  // both lines high is never a bus level, so it marks an unknown line after reset
  localparam logic [1:0] UnknownLine = 2'b11;

  logic [1:0] sample;
  logic [Samples-2:0][1:0] history_q;
  logic [1:0] line_q;
  logic [1:0] line_d;
  logic change_q;
  logic agree;

  // synchronizers
  ep_sync_2ff u_sync_p (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (rx_p_i),
      .q_o   (sample[1])
  );

  ep_sync_2ff u_sync_n (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (rx_n_i),
      .q_o   (sample[0])
  );

  // a new level is taken once Samples consecutive samples agree on it
  always_comb begin
    agree = 1'b1;
    for (int index = 0; index < Samples - 1; index++) begin
      if (history_q[index] != sample) begin
        agree = 1'b0;
      end
    end
  end

  assign line_d = agree ? sample : line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= {(Samples - 1) {UnknownLine}};
      line_q <= UnknownLine;
      change_q <= 1'b0;
    end else begin
      history_q <= {history_q[Samples-3:0], sample};
      line_q <= line_d;
      change_q <= (line_d != line_q);
    end
  end

  assign line_next_o = line_d;
  assign line_o = line_q;
  assign change_o = change_q;

`ifndef SYNTHESIS
  logic checked;
  assign checked = (rst_ni === 1'b1);

  `EP_ASSERT(SettledAfterChange_A, change_o |-> line_next_o == line_o, clk_i, checked)
  `EP_ASSERT(ChangeMatchesLine_A, change_o == (line_o != $past(line_o)), clk_i, checked)
  `EP_ASSERT_KNOWN(LineKnown_A, {line_next_o, line_o, change_o}, clk_i, checked)
`endif

endmodule
