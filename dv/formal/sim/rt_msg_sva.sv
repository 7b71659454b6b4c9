`include "ep_assert.svh"

module rt_msg_sva
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
#(
    parameter int unsigned AgeW = 17,
    parameter int unsigned EndBound = 1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [NumBuses-1:0] supersede_i,
    input logic [NumBuses-1:0] tx_p_i,
    input logic [NumBuses-1:0] tx_n_i,
    input logic [NumBuses-1:0] tx_inh_i,
    input logic [NumBuses-1:0] shutdown_i,
    input logic                cmd_valid_i,
    input logic                record_i,
    input logic                dropped_i,
    input logic                record_ok_i,
    input logic                open_i,
    input logic [    AgeW-1:0] age_i
);

  logic [NumBuses-1:0] idle;
  assign idle = tx_inh_i & ~tx_p_i & ~tx_n_i;

  // transmitters
  `EP_ASSERT(RtOneBus_A, tx_inh_i[0] || tx_inh_i[1])
  for (genvar bus = 0; bus < NumBuses; bus++) begin : g_bus
    `EP_ASSERT(RtNotShutDown_A, !tx_inh_i[bus] |-> !shutdown_i[bus])
  end
  `EP_ASSERT(RtSupersedeStops_A, (|supersede_i) |=> (idle == '1) [* 2])

  // one end for every validated command, by record or by the drop of a
  // broadcast receive, and none for a command already ended
  `EP_ASSERT(RtRecordOwed_A, record_ok_i)
  `EP_ASSERT(RtEndedBeforeNext_A, cmd_valid_i |=> !cmd_valid_i until (record_i || dropped_i))
  `EP_ASSERT(RtEndOnce_A,
             (record_i || dropped_i) && !cmd_valid_i |=> !record_i && !dropped_i until cmd_valid_i)
  `EP_ASSERT(RtEndBound_A, open_i |-> age_i <= AgeW'(EndBound))

endmodule
