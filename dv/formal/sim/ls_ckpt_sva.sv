`include "ep_assert.svh"

module ls_ckpt_sva
  import ep_lockstep_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   taken_i,
    input phase_e phase_i,
    input logic   halt_req_i,
    input logic   parity_error_i,
    input logic   drain_start_i,
    input logic   event_valid_i,
    input event_t event_i,
    input logic   drain_checked_ok_i,
    input logic   ckpt_bound_ok_i,
    input logic   rollback_bound_ok_i
);

  logic commit_event;
  logic rollback_event;

  assign commit_event = event_valid_i && (event_i.kind == EVENT_CHECKPOINT);
  assign rollback_event = event_valid_i && (event_i.kind == EVENT_ROLLBACK);

  // halt request from the checkpoint start to its commit, released there
  `EP_ASSERT(LsCkptHaltHeld_A,
             taken_i |-> halt_req_i until (commit_event || rollback_event || (phase_i == PHASE_DISABLED)))
  `EP_ASSERT(LsCkptRelease_A, commit_event |-> !halt_req_i)

  // a drain only after the comparison wait and a clean parity check
  `EP_ASSERT(LsCkptDrainChecked_A, drain_start_i |-> !$past(parity_error_i) && drain_checked_ok_i)

  // one rollback event for every rollback start
  `EP_ASSERT(LsRollbackEvent_A,
             rollback_event == ((phase_i == PHASE_RB_QUIESCE) && ($past(phase_i) != PHASE_RB_QUIESCE)))

  // budgets
  `EP_ASSERT(LsCkptBound_A, ckpt_bound_ok_i)
  `EP_ASSERT(LsRollbackBound_A, rollback_bound_ok_i)

endmodule
