`include "ep_assert.svh"

module ep_mnch_dec_filter #(
    parameter int unsigned SignalSamples = 4,
    parameter int unsigned GapSamples = 16,
    localparam int unsigned LagW = $clog2(GapSamples)
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            rx_p_i,
    input  logic            rx_n_i,
    output logic [     1:0] line_next_o,
    output logic [     1:0] line_o,
    output logic            change_o,
    output logic [LagW-1:0] lag_o,
    output logic            sample_level_o
);

  localparam int unsigned RunW = $clog2(GapSamples + 1);
  localparam int unsigned GapW = $clog2(GapSamples);

  // both lines high is never a bus level, so it marks an unknown line after reset
  localparam logic [1:0] UnknownLine = 2'b11;

  logic [1:0] sample;
  logic [1:0] previous_q;
  logic [RunW-1:0] run_q;
  logic [RunW-1:0] run_now;
  logic [GapW-1:0] gap_run_q;
  logic [GapW-1:0] gap_run_d;
  logic [GapW-1:0] gap_q;
  logic [GapW-1:0] gap_now;
  logic [1:0] line_q;
  logic [1:0] line_d;
  logic [LagW-1:0] lag_q;
  logic [LagW-1:0] lag_d;
  logic change_q;
  logic same;
  logic sample_signal;
  logic previous_signal;
  logic accept;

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

  // a bus level is taken after SignalSamples equal samples; idle and invalid
  // need GapSamples, so the dead band of a slow zero crossing is bridged
  assign same = (sample == previous_q);
  assign sample_signal = ^sample;
  assign previous_signal = ^previous_q;
  assign run_now = (!same) ? RunW'(1) : (run_q == RunW'(GapSamples)) ? run_q : run_q + RunW'(1);
  assign accept = (run_now >= (sample_signal ? RunW'(SignalSamples) : RunW'(GapSamples)));
  assign line_d = accept ? sample : line_q;

  // length of the bridged stretch before the current bus level
  assign gap_run_d = sample_signal ? '0 : (gap_run_q == '1) ? gap_run_q : gap_run_q + GapW'(1);
  assign gap_now = (same || !sample_signal) ? gap_q : previous_signal ? '0 : gap_run_q;

  // how far the event behind a change lies before the change itself: half the
  // bridged stretch for a crossing, the longer qualification for idle
  assign lag_d = (^line_d) ? LagW'(gap_now >> 1) : LagW'(GapSamples - SignalSamples);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_q <= UnknownLine;
      run_q <= '0;
      gap_run_q <= '0;
      gap_q <= '0;
      line_q <= UnknownLine;
      lag_q <= '0;
      change_q <= 1'b0;
    end else begin
      previous_q <= sample;
      run_q <= run_now;
      gap_run_q <= gap_run_d;
      gap_q <= gap_now;
      line_q <= line_d;
      lag_q <= lag_d;
      change_q <= (line_d != line_q);
    end
  end

  assign line_next_o = line_d;
  assign line_o = line_q;
  assign change_o = change_q;
  assign lag_o = lag_q;
  assign sample_level_o = sample_signal;

`ifndef SYNTHESIS
  logic checked;
  assign checked = (rst_ni === 1'b1);

  `EP_ASSERT(SettledAfterChange_A, change_o |-> line_next_o == line_o, clk_i, checked)
  `EP_ASSERT(ChangeMatchesLine_A, change_o == (line_o != $past(line_o)), clk_i, checked)
  `EP_ASSERT(CrossingLagBridged_A, change_o && (^line_o) |-> lag_o < LagW'(GapSamples / 2), clk_i,
             checked)
  `EP_ASSERT_KNOWN(LineKnown_A, {line_next_o, line_o, change_o, lag_o, sample_level_o}, clk_i,
                   checked)
`endif

endmodule
