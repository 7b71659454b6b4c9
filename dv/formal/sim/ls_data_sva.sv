`include "ep_assert.svh"

module ls_data_sva
  import ep_lockstep_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   sys_req_i,
    input logic                   sys_we_i,
    input logic                   sys_gnt_i,
    input logic                   sys_err_i,
    input logic                   drain_i,
    input logic                   drain_start_i,
    input logic                   drain_done_i,
    input logic [StoreCountW-1:0] buffered_i,
    input logic                   watched_write_ok_i,
    input logic                   watched_drained_ok_i,
    input logic                   answer_i,
    input data_t                  answer_data_i,
    input logic                   core_rvalid_i,
    input data_t                  core_rdata_i,
    input logic                   core_err_i,
    input logic                   device_gnt_i,
    input logic                   halt_req_i,
    input logic                   checked_i,
    input logic                   mismatch_i,
    input logic                   grant_checked_ok_i,
    input logic                   grant_empty_ok_i,
    input logic                   issue_ok_i
);

  logic write;
  assign write = sys_req_i && sys_we_i && sys_gnt_i;

  // drain: writes only in a drain, as many as the buffer held, each entry
  // in its place
  property drain_count_p;
    logic [StoreCountW-1:0] left;
    (drain_start_i, left = buffered_i) |=>
        (!drain_done_i && (!write || (left != '0)), left = left - StoreCountW'(write)) [* 0: $] ##1
        (drain_done_i && (left == '0));
  endproperty

  `EP_ASSERT(LsWriteInDrain_A, sys_req_i && sys_we_i |-> drain_i)
  `EP_ASSERT(LsDrainCount_A, drain_count_p)
  `EP_ASSERT(LsDrainWatchedWrite_A, watched_write_ok_i)
  `EP_ASSERT(LsDrainWatchedOnce_A, watched_drained_ok_i)

  // forwarding: the watched load's response in the clock after the system's
  property forward_p;
    data_t expected;
    logic  err;
    (answer_i, expected = answer_data_i, err = sys_err_i) |=>
        core_rvalid_i && (core_rdata_i == expected) && (core_err_i == err);
  endproperty

  `EP_ASSERT(LsForwardYoungest_A, forward_p)

  // device loads
  `EP_ASSERT(LsDeviceChecked_A, device_gnt_i |-> checked_i && !mismatch_i && grant_checked_ok_i)
  `EP_ASSERT(LsDeviceEmpty_A, device_gnt_i |-> grant_empty_ok_i)
  `EP_ASSERT(LsDeviceNotHalted_A, device_gnt_i |-> !halt_req_i)
  `EP_ASSERT(LsDeviceIssue_A, issue_ok_i)

endmodule
