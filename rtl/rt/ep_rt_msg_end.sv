`include "ep_assert.svh"

module ep_rt_msg_end
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    push_i,
    input  rt_end_t end_i,
    output logic    end_valid_o,
    output rt_end_t end_o,
    input  logic    end_ready_i
);

  // two places: the end of a superseded message and that of a command taken
  // with it in the same cycle can both wait on a slow log writer
  localparam int unsigned Depth = 2;

  rt_end_t [Depth-1:0] entry_q;
  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] valid_d;
  rt_end_t [Depth-1:0] entry_d;
  logic pop;

  assign pop = valid_q[0] && end_ready_i;

  always_comb begin
    valid_d = valid_q;
    entry_d = entry_q;
    if (pop) begin
      valid_d = {1'b0, valid_q[Depth-1:1]};
      entry_d[0] = entry_q[1];
    end
    if (push_i) begin
      if (!valid_d[0]) begin
        valid_d[0] = 1'b1;
        entry_d[0] = end_i;
      end else begin
        valid_d[1] = 1'b1;
        entry_d[1] = end_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      entry_q <= '0;
    end else begin
      valid_q <= valid_d;
      entry_q <= entry_d;
    end
  end

  assign end_valid_o = valid_q[0];
  assign end_o = entry_q[0];

`ifndef SYNTHESIS
  `EP_ASSERT(NoOverflow_A, push_i |-> !(&valid_q) || pop)
  `EP_ASSERT(Ordered_A, valid_q[1] |-> valid_q[0])
  `EP_ASSERT(EndHeld_A, end_valid_o && !end_ready_i |=> end_valid_o && $stable(end_o))
  `EP_ASSERT_KNOWN(ControlKnown_A, {push_i, end_valid_o, end_ready_i})
  `EP_ASSERT_KNOWN(EndKnown_A, end_valid_o ? end_o : '0)
  `EP_COVER(BothWaiting_C, &valid_q)
`endif

endmodule
