`include "ep_assert.svh"

module ls_compare_sva
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned Stagger = StaggerDefault
) (
    input logic      clk_i,
    input logic      rst_ni,
    input core_in_t  a_in_i,
    input core_in_t  b_in_i,
    input core_out_t a_out_i,
    input core_out_t b_out_i,
    input logic      enable_i,
    input mismatch_t mismatch_i,
    input logic      checked_i
);

  // clocks since reset, up to the stagger
  int unsigned filled_q;
  logic        aligned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= 0;
    end else if (filled_q < Stagger) begin
      filled_q <= filled_q + 1;
    end
  end

  assign aligned = filled_q >= Stagger;

  // replay
  `EP_ASSERT(LsReplayReset_A, !aligned |-> b_in_i == '0)
  `EP_ASSERT(LsReplayDelay_A, aligned |-> b_in_i == $past(a_in_i, Stagger))

  // the difference of core B from core A Stagger clocks earlier, and how it
  // is reported two clocks on
  core_out_t reported_below;
  group_e    reported_group;

  assign reported_below = (core_out_t'(1) << mismatch_i.bit_index) - core_out_t'(1);
  assign reported_group = (mismatch_i.bit_index < GroupDataFirst) ? GROUP_FETCH :
      (mismatch_i.bit_index < GroupStateFirst) ? GROUP_DATA :
      (mismatch_i.bit_index < GroupControlFirst) ? GROUP_STATE : GROUP_CONTROL;

  property report_p;
    core_out_t diff;
    (aligned, diff = $past(enable_i, Stagger) ? ($past(a_out_i, Stagger) ^ b_out_i) : '0) |->
        ##CompareLatency ((mismatch_i.valid && !mismatch_i.selftest) == (diff != '0));
  endproperty

  property first_bit_p;
    core_out_t diff;
    (aligned, diff = $past(enable_i, Stagger) ? ($past(a_out_i, Stagger) ^ b_out_i) : '0) |->
        ##CompareLatency ((diff == '0) ||
                          (diff[mismatch_i.bit_index] && ((diff & reported_below) == '0) &&
                           (mismatch_i.group == reported_group)));
  endproperty

  property checked_p;
    core_out_t diff;
    logic      enabled;
    (aligned, enabled = $past(enable_i, Stagger), diff = $past(a_out_i, Stagger) ^ b_out_i) |->
        ##CompareLatency (!checked_i || (enabled && (diff == '0)));
  endproperty

  `EP_ASSERT(LsCompareReport_A, report_p)
  `EP_ASSERT(LsCompareFirstBit_A, first_bit_p)
  `EP_ASSERT(LsCompareChecked_A, checked_p)

endmodule
