`include "ep_assert.svh"

module ep_arb_sva #(
    parameter int unsigned NumReq = 6
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NumReq-1:0] req_i,
    input logic [NumReq-1:0] gnt_i,
    input logic [NumReq-1:0] write_i,
    input logic [NumReq-1:0] rvalid_i,
    input logic              data_due_i,
    input logic              data_match_i
);

  localparam int unsigned Host = NumReq - 1;

  logic host_waits;
  logic block_waits;

  assign host_waits  = req_i[Host] && !gnt_i[Host];
  assign block_waits = (|req_i[Host-1:0]) && !(|gnt_i[Host-1:0]);

  // exclusive ownership
  `EP_ASSERT(ArbOneGrant_A, $onehot0(gnt_i))
  `EP_ASSERT(ArbGrantToRequester_A, (gnt_i & ~req_i) == '0)

  // progress within a bound
  `EP_ASSERT(ArbNoIdle_A, |req_i |-> |gnt_i)
  `EP_ASSERT(ArbHostWait_A, host_waits [* 2] |=> !host_waits)
  `EP_ASSERT(ArbBlockWait_A, block_waits [* 2] |=> !block_waits)

  // each read answered once, to its own requester, two cycles on
  for (genvar i = 0; i < NumReq; i++) begin : g_return
    `EP_ASSERT(ArbReadReturn_A, gnt_i[i] && !write_i[i] |=> ##1 rvalid_i[i])
    `EP_ASSERT(ArbReadReturnAsked_A, rvalid_i[i] |-> $past(gnt_i[i] && !write_i[i], 2))
  end

  `EP_ASSERT(ArbReadData_A, data_due_i |-> data_match_i)

endmodule
