`include "ep_assert.svh"

module ep_enc_sva
  import ep_common_pkg::*;
(
    input logic                 clk_i,
    input logic                 checked_i,
    input logic                 hold_i,
    input logic                 abort_i,
    input logic                 failsafe_trip_i,
    input logic                 due_i,
    input logic                 gap_open_i,
    input logic                 started_i,
    input logic                 tx_p_i,
    input logic                 tx_n_i,
    input logic                 tx_inh_i,
    input logic                 armed_i,
    input logic [FailsafeW-1:0] failsafe_limit_i,
    input logic [       GapW:0] gap_age_i,
    input logic [     GapW-1:0] gap_limit_i
);

  logic pins_known;
  assign pins_known = !$isunknown({tx_p_i, tx_n_i, tx_inh_i});

  // the pins are idle by reset, so these hold in reset too
  `EP_ASSERT(EncNeverBothHigh_A, !(tx_p_i && tx_n_i), clk_i, pins_known)
  `EP_ASSERT(EncIdleWhenInhibited_A, tx_inh_i |-> !tx_p_i && !tx_n_i, clk_i, pins_known)

  // every active cycle uses up one clock of the limit taken at the start
  property failsafe_bound_p;
    logic [FailsafeW:0] left;
    (started_i,
    left = (FailsafeW + 1)'(failsafe_limit_i)
    ) |-> (!tx_inh_i && (left != '0),
    left = left - 1'b1
    ) [* 1: $] ##1 tx_inh_i;
  endproperty

  `EP_ASSERT(EncFailsafeBound_A, failsafe_bound_p, clk_i, checked_i)
  `EP_ASSERT(EncStartFromIdle_A, started_i |-> $past(tx_inh_i) && !tx_inh_i, clk_i, checked_i)
  `EP_ASSERT(EncStartWhenArmed_A, started_i |-> $past(armed_i), clk_i, checked_i)
  `EP_ASSERT(EncStartNotEarly_A, started_i |-> $past(due_i), clk_i, checked_i)
  `EP_ASSERT(
      EncStartOnTime_A,
      armed_i && due_i && gap_open_i && tx_inh_i && !hold_i && !abort_i && !failsafe_trip_i |=> started_i,
      clk_i, checked_i)
  `EP_ASSERT(EncStartNotHeld_A, hold_i |=> !started_i, clk_i, checked_i)
  `EP_ASSERT(EncStartAfterGap_A,
             started_i |-> ((GapW + 2)'(gap_age_i) + 1'b1 >= (GapW + 2)'(gap_limit_i)), clk_i,
             checked_i)

  `EP_COVER(EncStart_C, started_i, clk_i, checked_i)
  `EP_COVER(EncTrip_C, !tx_inh_i ##1 tx_inh_i && !started_i, clk_i, checked_i)

endmodule
